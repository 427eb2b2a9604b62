// Binds the hint guard checker into bss_hint_guard.
bind bss_hint_guard bss_hint_guard_checker u_bss_hint_guard_checker (
    .clk              (clk),
    .rst_n            (rst_unit_n),
    .line_valid_c1    (ing_hgd_line_c1.valid),
    .line_addr_c1     (ing_hgd_line_c1.line_addr),
    .rgt_hgd_watch    (rgt_hgd_watch),
    .rgt_hgd_range    (rgt_hgd_range),
    .mm_hgd_slot_busy (mm_hgd_slot_busy),
    .mm_hgd_slot_range(mm_hgd_slot_range),
    .hgd_cls_match_c2 (hgd_cls_match_c2)
);
