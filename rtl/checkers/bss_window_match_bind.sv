// Binds the window checker into bss_window_match.
bind bss_window_match bss_window_match_checker u_bss_window_match_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .lookup_valid_c1  (lookup_valid_c1),
    .lookup_read_c1   (lookup_read_c1),
    .kind_enable_c1   (kind_enable_c1),
    .inside_c1        (inside_c1),
    .lookup_valid_c2_q(lookup_valid_c2_q),
    .hit_c2           (hit_c2),
    .first_one_hot    (first_one_hot)
);
