// Binds the saturating counter checker into every bss_sat_counter.
bind bss_sat_counter bss_sat_counter_checker #(
    .WIDTH(WIDTH)
) u_bss_sat_counter_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .count_valid(count_valid),
    .clear      (clear),
    .count      (count),
    .full       (full_q)
);
