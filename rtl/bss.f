rtl/bss_pkg.sv
rtl/bss_fifo.sv
rtl/bss_skid.sv
rtl/bss_rr_arbiter.sv
rtl/bss_find_first.sv
rtl/bss_reset_sync.sv
rtl/bss_reset_stage.sv
rtl/bss_ram_1rw.sv
rtl/bss_ram_1r1w.sv
rtl/bss_data_buffer.sv
rtl/bss_ingress.sv
rtl/bss_ingress_arb.sv
rtl/bss_burst_record.sv
rtl/bss_read_gate.sv
rtl/bss_rule_tcam.sv
rtl/bss_scope_match.sv
rtl/bss_window_match.sv
rtl/bss_hint_guard.sv
rtl/bss_ecc_encode.sv
rtl/bss_ecc_decode.sv
rtl/bss_tag_table.sv
rtl/bss_slice_select.sv
rtl/bss_credit_tracker.sv
rtl/bss_bw_bucket_next.sv
rtl/bss_bw_regulator.sv
rtl/bss_tag_index.sv
rtl/bss_scope_errors.sv
rtl/bss_classify_decide.sv
rtl/bss_classify.sv
rtl/bss_hazard_cam.sv
rtl/bss_tracker_links.sv
rtl/bss_tracker_redirect.sv
rtl/bss_tracker_retire.sv
rtl/bss_write_tracker.sv
rtl/bss_egress_sched.sv
rtl/bss_slice_port.sv
rtl/bss_read_table.sv
rtl/bss_mem_master.sv
rtl/bss_reconfig.sv
rtl/bss_sat_counter.sv
rtl/bss_regs_bank.sv
rtl/bss_regs_counters.sv
rtl/bss_regs_count_bank.sv
rtl/bss_regs_event_counts.sv
rtl/bss_regs.sv
rtl/bss_event_log.sv
rtl/bss_top.sv
