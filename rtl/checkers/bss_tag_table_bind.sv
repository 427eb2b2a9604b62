// Binds the tag-table checker into bss_tag_table.
bind bss_tag_table bss_tag_table_checker #(
    .NUM_MACROS(NumMacros)
) u_bss_tag_table_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .init_done_q    (init_done_q),
    .lookup_valid_c2(lookup_valid_c2),
    .lookup_hit     (lookup_hit),
    .access_hit     (access_hit),
    .access_valid   (rgs_cls_tag_access.valid)
);
