// Binds the reconfiguration checker into bss_reconfig.
bind bss_reconfig bss_reconfig_checker u_bss_reconfig_checker (
    .clk                   (clk),
    .rst_n                 (rst_unit_n),
    .rgs_rcf_commit        (rgs_rcf_commit),
    .trk_rcf_inflight_count(trk_rcf_inflight_count),
    .cls_rcf_read_inflight (cls_rcf_read_inflight),
    .rcf_all_active_bank   (rcf_all_active_bank),
    .rcf_all_shadow_locked (rcf_all_shadow_locked),
    .rcf_trk_commit        (rcf_trk_commit),
    .rcf_all_shrink        (rcf_all_shrink),
    .rcf_rgs_commit_done   (rcf_rgs_commit_done)
);
