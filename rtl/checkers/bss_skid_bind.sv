// Binds the skid buffer checker into every bss_skid.
bind bss_skid bss_skid_checker #(
    .WIDTH(WIDTH)
) u_bss_skid_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);
