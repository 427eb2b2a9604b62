-f rtl/bss.f
rtl/sim_models/fakeram7_128x64.sv
rtl/sim_models/fakeregfile_128x64.sv
rtl/checkers/bss_fifo_checker.sv
rtl/checkers/bss_fifo_bind.sv
rtl/checkers/bss_skid_checker.sv
rtl/checkers/bss_skid_bind.sv
rtl/checkers/bss_rr_arbiter_checker.sv
rtl/checkers/bss_rr_arbiter_bind.sv
rtl/checkers/bss_ram_1rw_checker.sv
rtl/checkers/bss_ram_1rw_bind.sv
rtl/checkers/bss_ram_1r1w_checker.sv
rtl/checkers/bss_ram_1r1w_bind.sv
rtl/checkers/bss_ingress_checker.sv
rtl/checkers/bss_ingress_bind.sv
rtl/checkers/bss_ingress_arb_shadow.sv
rtl/checkers/bss_ingress_arb_checker.sv
rtl/checkers/bss_ingress_arb_bind.sv
rtl/checkers/bss_burst_record_checker.sv
rtl/checkers/bss_burst_record_bind.sv
rtl/checkers/bss_read_gate_checker.sv
rtl/checkers/bss_read_gate_bind.sv
rtl/checkers/bss_rule_tcam_checker.sv
rtl/checkers/bss_rule_tcam_bind.sv
rtl/checkers/bss_scope_match_checker.sv
rtl/checkers/bss_scope_match_bind.sv
rtl/checkers/bss_window_match_checker.sv
rtl/checkers/bss_window_match_bind.sv
rtl/checkers/bss_hint_guard_checker.sv
rtl/checkers/bss_hint_guard_bind.sv
rtl/checkers/bss_tag_table_checker.sv
rtl/checkers/bss_tag_table_bind.sv
rtl/checkers/bss_ecc_decode_checker.sv
rtl/checkers/bss_ecc_decode_bind.sv
rtl/checkers/bss_credit_tracker_checker.sv
rtl/checkers/bss_credit_tracker_bind.sv
rtl/checkers/bss_bw_regulator_checker.sv
rtl/checkers/bss_bw_regulator_bind.sv
rtl/checkers/bss_classify_checker.sv
rtl/checkers/bss_classify_bind.sv
rtl/checkers/bss_write_tracker_checker.sv
rtl/checkers/bss_write_tracker_bind.sv
rtl/checkers/bss_reconfig_checker.sv
rtl/checkers/bss_reconfig_bind.sv
rtl/checkers/bss_sat_counter_checker.sv
rtl/checkers/bss_sat_counter_bind.sv
rtl/checkers/bss_regs_checker.sv
rtl/checkers/bss_regs_bind.sv
rtl/checkers/bss_event_log_checker.sv
rtl/checkers/bss_event_log_bind.sv
rtl/checkers/bss_data_buffer_checker.sv
rtl/checkers/bss_data_buffer_bind.sv
rtl/checkers/bss_slice_port_checker.sv
rtl/checkers/bss_slice_port_bind.sv
rtl/checkers/bss_mem_master_checker.sv
rtl/checkers/bss_mem_master_bind.sv
rtl/checkers/bss_read_table_formal_checker.sv
rtl/checkers/bss_read_table_formal_bind.sv
rtl/checkers/bss_fifo_formal_checker.sv
rtl/checkers/bss_fifo_formal_bind.sv
rtl/checkers/bss_rr_arbiter_formal_checker.sv
rtl/checkers/bss_rr_arbiter_formal_bind.sv
rtl/checkers/bss_credit_tracker_formal_checker.sv
rtl/checkers/bss_credit_tracker_formal_bind.sv
rtl/checkers/bss_event_log_formal_checker.sv
rtl/checkers/bss_event_log_formal_bind.sv
rtl/checkers/bss_slice_port_formal_checker.sv
rtl/checkers/bss_slice_port_formal_bind.sv
rtl/checkers/bss_burst_record_formal_checker.sv
rtl/checkers/bss_burst_record_formal_bind.sv
rtl/checkers/bss_write_tracker_formal_checker.sv
rtl/checkers/bss_write_tracker_formal_bind.sv
rtl/checkers/bss_bw_regulator_formal_checker.sv
rtl/checkers/bss_bw_regulator_formal_bind.sv
rtl/checkers/bss_ingress_arb_formal_checker.sv
rtl/checkers/bss_ingress_arb_formal_bind.sv
rtl/checkers/bss_scope_match_formal_checker.sv
rtl/checkers/bss_scope_match_formal_bind.sv
