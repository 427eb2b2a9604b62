// Binds the TCAM checker into bss_rule_tcam.
bind bss_rule_tcam bss_rule_tcam_checker #(
    .NUM_GROUPS(NumGroups)
) u_bss_rule_tcam_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .lookup_valid_c1    (lookup_valid_c1),
    .lookup_epoch_c1    (lookup_epoch_c1),
    .lookup_valid_c2_q  (lookup_valid_c2_q),
    .hit_c2             (hit_c2),
    .first_one_hot      (first_one_hot),
    .match_c1           (match_c1),
    .rule_applies_c1    (rule_applies_c1),
    .lookup_read_c1     (lookup_read_c1),
    .kind_enable_c1     (kind_enable_c1),
    .rgs_cls_tcam_access(rgs_cls_tcam_access)
);
