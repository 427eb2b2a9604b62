// Binds the scope checker into bss_scope_match.
bind bss_scope_match bss_scope_match_checker u_bss_scope_match_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .scopes         (scopes),
    .lookup_valid_c1(lookup_valid_c1),
    .lookup_epoch_c1(lookup_epoch_c1),
    .lookup_rid_c1  (lookup_rid_c1),
    .lookup_pasid_c1(lookup_pasid_c1),
    .rule_class_c1  (rule_class_c1),
    .rule_scope_c1  (rule_scope_c1),
    .rule_applies_c1(rule_applies_c1),
    .scope_c2       (scope_c2),
    .first_one_hot  (first_one_hot)
);
