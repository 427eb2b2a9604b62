`verilator_config

// Checkers sample rst_n in disable iff, which the linter counts as a
// synchronous use beside the asynchronous reset of the flops. Only the reset
// net itself is waived.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'*"
