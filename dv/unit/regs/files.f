rtl/bss_pkg.sv
rtl/bss_reset_stage.sv
rtl/bss_fifo.sv
rtl/bss_sat_counter.sv
rtl/bss_regs_bank.sv
rtl/bss_regs_counters.sv
rtl/bss_regs_count_bank.sv
rtl/bss_regs_event_counts.sv
rtl/bss_ecc_encode.sv
rtl/bss_regs.sv
rtl/bss_rule_tcam.sv
rtl/bss_event_log.sv
rtl/bss_reconfig.sv
rtl/checkers/bss_fifo_checker.sv
rtl/checkers/bss_fifo_bind.sv
rtl/checkers/bss_sat_counter_checker.sv
rtl/checkers/bss_sat_counter_bind.sv
rtl/checkers/bss_regs_checker.sv
rtl/checkers/bss_regs_bind.sv
rtl/checkers/bss_rule_tcam_checker.sv
rtl/checkers/bss_rule_tcam_bind.sv
rtl/checkers/bss_event_log_checker.sv
rtl/checkers/bss_event_log_bind.sv
rtl/checkers/bss_reconfig_checker.sv
rtl/checkers/bss_reconfig_bind.sv
