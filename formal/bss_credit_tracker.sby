[tasks]
first
middle
last

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
first: read_slang -D WATCH_SLICE=0 -D WATCH_PARTITION=0 --top bss_credit_tracker_harness bss_pkg.sv bss_credit_tracker.sv bss_credit_tracker_formal_checker.sv bss_credit_tracker_bind.sv bss_credit_tracker_harness.sv
middle: read_slang -D WATCH_SLICE=6 -D WATCH_PARTITION=19 --top bss_credit_tracker_harness bss_pkg.sv bss_credit_tracker.sv bss_credit_tracker_formal_checker.sv bss_credit_tracker_bind.sv bss_credit_tracker_harness.sv
last: read_slang -D WATCH_SLICE=15 -D WATCH_PARTITION=31 --top bss_credit_tracker_harness bss_pkg.sv bss_credit_tracker.sv bss_credit_tracker_formal_checker.sv bss_credit_tracker_bind.sv bss_credit_tracker_harness.sv
prep -top bss_credit_tracker_harness

[files]
../rtl/bss_pkg.sv
../rtl/bss_credit_tracker.sv
../rtl/checkers/bss_credit_tracker_formal_checker.sv
bss_credit_tracker_bind.sv
bss_credit_tracker_harness.sv
