[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang --top bss_event_log_harness bss_pkg.sv bss_reset_stage.sv bss_fifo.sv bss_fifo_formal_checker.sv bss_fifo_formal_bind.sv bss_event_log.sv bss_event_log_formal_checker.sv bss_event_log_formal_bind.sv bss_event_log_harness.sv
prep -top bss_event_log_harness
chformal -remove */*u_bss_fifo_formal_checker.formal_* */*u_bss_fifo_formal_checker.formal_pointers_follow_count %d

[files]
../rtl/bss_pkg.sv
../rtl/bss_reset_stage.sv
../rtl/bss_fifo.sv
../rtl/bss_event_log.sv
../rtl/checkers/bss_fifo_formal_checker.sv
../rtl/checkers/bss_fifo_formal_bind.sv
../rtl/checkers/bss_event_log_formal_checker.sv
../rtl/checkers/bss_event_log_formal_bind.sv
bss_event_log_harness.sv
