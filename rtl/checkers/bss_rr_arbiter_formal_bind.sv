// Binds the formal arbiter checker into every bss_rr_arbiter.
bind bss_rr_arbiter bss_rr_arbiter_formal_checker #(
    .NUM(NUM)
) u_bss_rr_arbiter_formal_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (request),
    .advance    (advance),
    .grant      (grant),
    .grant_valid(grant_valid)
);
