`verilator_config

// Checkers sample rst_n in disable iff, which the linter counts as a
// synchronous use beside the asynchronous reset of the flops. Only the reset
// net itself is waived.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'*"

// The package holds constants for every unit, and a top that is only one unit
// or primitive uses a few of them.
lint_off -rule UNUSEDPARAM -file "*rtl/bss_pkg.sv"

// At the top the synchronized reset is the flop output of the reset
// synchronizer, and inside a unit the reset is the flop output of its reset
// stage, so the same checker use shows up on those flops.
lint_off -rule SYNCASYNCNET -file "*rtl/bss_reset_sync.sv" -match "*stage_second_q*"
lint_off -rule SYNCASYNCNET -file "*rtl/bss_reset_stage.sv" -match "*release_q*"

// The ingress ignores AWLOCK, because exclusive access is not supported, and
// WLAST, because the burst length ends a burst.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bss_ingress.sv" -match "*'s_axi_awlock'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bss_ingress.sv" -match "*'s_axi_wlast'*"
