// Binds the classify checker into bss_classify.
bind bss_classify bss_classify_checker u_bss_classify_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .line_valid_c1        (ing_cls_line_c1.valid),
    .line_index_c1        (ing_cls_line_c1.index),
    .line_epoch_c1        (ing_cls_line_c1.epoch),
    .rcf_cls_shadow_locked(rcf_cls_shadow_locked),
    .rcf_cls_active_bank  (rcf_cls_active_bank),
    .rcf_cls_shrink       (rcf_cls_shrink),
    .stash_c4             (decision_c4.stash),
    .epoch_c4             (decision_c4.epoch),
    .partition_c4         (decision_c4.partition),
    .cls_trk_decision_c5  (cls_trk_decision_c5),
    .fallback_valid       (cls_rgs_fallback.valid),
    .sideband_valid       (cls_evt_sideband.valid),
    .sideband_cause       (cls_evt_sideband.cause),
    .reserved_valid       (cls_evt_reserved.valid),
    .reserved_cause       (cls_evt_reserved.cause)
);
