// Binds the formal credit checker into bss_credit_tracker.
bind bss_credit_tracker bss_credit_tracker_formal_checker u_bss_credit_tracker_formal_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .check_slice_one_hot    (check_slice_one_hot),
    .primary_one_hot        (primary_one_hot),
    .primary_limit          (primary_limit),
    .donor_one_hot          (donor_one_hot),
    .donor_limit            (donor_limit),
    .consume_valid          (consume_valid),
    .consume_donor          (consume_donor),
    .slice_credit_valid     (slice_credit_valid),
    .slice_credit_partition (slice_credit_partition),
    .trk_cls_nack_credit    (trk_cls_nack_credit),
    .trk_cls_redirect_credit(trk_cls_redirect_credit),
    .cls_evt_credit         (cls_evt_credit),
    .used_q                 (used_q)
);
