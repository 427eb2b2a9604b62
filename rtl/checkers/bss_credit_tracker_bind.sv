// Binds the credit checker into bss_credit_tracker.
bind bss_credit_tracker bss_credit_tracker_checker u_bss_credit_tracker_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .check_slice_one_hot(check_slice_one_hot),
    .primary_one_hot    (primary_one_hot),
    .donor_one_hot      (donor_one_hot),
    .primary_available  (primary_available),
    .donor_available    (donor_available),
    .consume_valid      (consume_valid),
    .consume_donor      (consume_donor),
    .port_valid_q       (port_valid_q),
    .cls_evt_credit     (cls_evt_credit)
);
