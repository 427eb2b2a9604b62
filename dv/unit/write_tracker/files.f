rtl/bss_pkg.sv
rtl/bss_reset_stage.sv
rtl/bss_rr_arbiter.sv
rtl/bss_find_first.sv
rtl/bss_ram_1r1w.sv
rtl/sim_models/fakeregfile_128x64.sv
rtl/bss_hazard_cam.sv
rtl/bss_egress_sched.sv
rtl/bss_tracker_links.sv
rtl/bss_tracker_redirect.sv
rtl/bss_tracker_retire.sv
rtl/bss_write_tracker.sv
rtl/checkers/bss_rr_arbiter_checker.sv
rtl/checkers/bss_rr_arbiter_bind.sv
rtl/checkers/bss_ram_1r1w_checker.sv
rtl/checkers/bss_ram_1r1w_bind.sv
rtl/checkers/bss_write_tracker_checker.sv
rtl/checkers/bss_write_tracker_bind.sv
rtl/checkers/bss_write_tracker_formal_checker.sv
rtl/checkers/bss_write_tracker_formal_bind.sv
