[tasks]
prove
cover
progress
traffic
nack_commit

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 22
cover: vcd off
progress: mode bmc
progress: depth 22
progress: vcd off
traffic: mode bmc
traffic: depth 46
traffic: vcd off
nack_commit: mode bmc
nack_commit: depth 25
nack_commit: vcd off

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D RESPONSE_BOUND=0 -D LAND_BOUND=255 --top bss_write_tracker_harness -G ENTRIES=4 -G SLICES=2 -G SLICE_LIMIT=2 -G MEM_LIMIT=2 bss_pkg.sv bss_reset_stage.sv bss_find_first.sv bss_rr_arbiter.sv bss_ram_1r1w.sv bss_hazard_cam.sv bss_tracker_links.sv bss_tracker_redirect.sv bss_tracker_retire.sv bss_egress_sched.sv bss_write_tracker.sv bss_reconfig.sv bss_write_tracker_formal_checker.sv bss_write_tracker_bind.sv bss_write_tracker_harness.sv
cover: read_slang -D RESPONSE_BOUND=0 -D LAND_BOUND=255 --top bss_write_tracker_harness -G ENTRIES=4 -G SLICES=2 -G SLICE_LIMIT=2 -G MEM_LIMIT=2 bss_pkg.sv bss_reset_stage.sv bss_find_first.sv bss_rr_arbiter.sv bss_ram_1r1w.sv bss_hazard_cam.sv bss_tracker_links.sv bss_tracker_redirect.sv bss_tracker_retire.sv bss_egress_sched.sv bss_write_tracker.sv bss_reconfig.sv bss_write_tracker_formal_checker.sv bss_write_tracker_bind.sv bss_write_tracker_harness.sv
progress: read_slang -D RESPONSE_BOUND=1 -D LAND_BOUND=13 --top bss_write_tracker_harness -G ENTRIES=4 -G SLICES=2 -G SLICE_LIMIT=2 -G MEM_LIMIT=2 -G PROGRESS=1 -G RESPONSE_BOUND=1 -G TAKE_CYCLES=4 bss_pkg.sv bss_reset_stage.sv bss_find_first.sv bss_rr_arbiter.sv bss_ram_1r1w.sv bss_hazard_cam.sv bss_tracker_links.sv bss_tracker_redirect.sv bss_tracker_retire.sv bss_egress_sched.sv bss_write_tracker.sv bss_reconfig.sv bss_write_tracker_formal_checker.sv bss_write_tracker_bind.sv bss_write_tracker_harness.sv
nack_commit: read_slang -D RESPONSE_BOUND=1 -D LAND_BOUND=17 --top bss_write_tracker_harness -G ENTRIES=4 -G SLICES=2 -G SLICE_LIMIT=2 -G MEM_LIMIT=2 -G PROGRESS=1 -G PROGRESS_EVENTS=1 -G RESPONSE_BOUND=1 -G TAKE_CYCLES=3 bss_pkg.sv bss_reset_stage.sv bss_find_first.sv bss_rr_arbiter.sv bss_ram_1r1w.sv bss_hazard_cam.sv bss_tracker_links.sv bss_tracker_redirect.sv bss_tracker_retire.sv bss_egress_sched.sv bss_write_tracker.sv bss_reconfig.sv bss_write_tracker_formal_checker.sv bss_write_tracker_bind.sv bss_write_tracker_harness.sv
traffic: read_slang -D RESPONSE_BOUND=1 -D LAND_BOUND=34 --top bss_write_tracker_harness -G ENTRIES=4 -G SLICES=2 -G SLICE_LIMIT=2 -G MEM_LIMIT=2 -G PROGRESS=1 -G RESPONSE_BOUND=1 bss_pkg.sv bss_reset_stage.sv bss_find_first.sv bss_rr_arbiter.sv bss_ram_1r1w.sv bss_hazard_cam.sv bss_tracker_links.sv bss_tracker_redirect.sv bss_tracker_retire.sv bss_egress_sched.sv bss_write_tracker.sv bss_reconfig.sv bss_write_tracker_formal_checker.sv bss_write_tracker_bind.sv bss_write_tracker_harness.sv
prep -top bss_write_tracker_harness
progress: select -set kept */*formal_land_within_bound */*formal_progress_every_cycle
progress: chformal -assert -remove t:$check @kept %d
traffic: select -set kept */*formal_land_within_bound */*formal_progress_every_cycle
traffic: chformal -assert -remove t:$check @kept %d
nack_commit: select -set kept */*formal_land_within_bound */*formal_progress_every_cycle
nack_commit: chformal -assert -remove t:$check @kept %d

[files]
../rtl/bss_pkg.sv
../rtl/bss_reset_stage.sv
../rtl/bss_find_first.sv
../rtl/bss_rr_arbiter.sv
../rtl/bss_ram_1r1w.sv
../rtl/bss_hazard_cam.sv
../rtl/bss_tracker_links.sv
../rtl/bss_tracker_redirect.sv
../rtl/bss_tracker_retire.sv
../rtl/bss_egress_sched.sv
../rtl/bss_write_tracker.sv
../rtl/bss_reconfig.sv
../rtl/checkers/bss_write_tracker_formal_checker.sv
bss_write_tracker_bind.sv
bss_write_tracker_harness.sv
