// Binds the formal ingress arbiter checker into bss_ingress_arb.
bind bss_ingress_arb bss_ingress_arb_formal_checker u_bss_ingress_arb_formal_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .rcf_ing_active_bank    (rcf_ing_active_bank),
    .ing_arb_beat_valid     (ing_arb_beat_valid),
    .ing_arb_beat           (ing_arb_beat),
    .ing_arb_word           (ing_arb_word),
    .arb_ing_hold_empty     (arb_ing_hold_empty),
    .trk_ing_free_valid     (trk_ing_free_valid),
    .trk_ing_free_index     (trk_ing_free_index),
    .ing_all_take_valid_c0  (ing_all_take_valid_c0),
    .ing_all_take_index_c0  (ing_all_take_index_c0),
    .ing_trk_accept_valid   (ing_trk_accept_valid),
    .ing_all_line_c1        (ing_all_line_c1),
    .ing_dbuf_write_valid_c1(ing_dbuf_write_valid_c1),
    .ing_dbuf_write_index_c1(ing_dbuf_write_index_c1),
    .ing_dbuf_write_word_c1 (ing_dbuf_write_word_c1),
    .ing_rgt_held_valid     (ing_rgt_held_valid),
    .ing_rgt_held_line_addr (ing_rgt_held_line_addr),
    .ing_rgt_take_held      (ing_rgt_take_held),
    .ing_cls_next_epoch     (ing_cls_next_epoch)
);
