rtl/bss_pkg.sv
rtl/bss_credit_tracker.sv
rtl/checkers/bss_credit_tracker_checker.sv
rtl/checkers/bss_credit_tracker_bind.sv
