rtl/bss_pkg.sv
rtl/bss_reset_stage.sv
rtl/bss_hint_guard.sv
rtl/checkers/bss_hint_guard_checker.sv
rtl/checkers/bss_hint_guard_bind.sv
