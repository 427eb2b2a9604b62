// Binds the FIFO checker into every bss_fifo.
bind bss_fifo bss_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_bss_fifo_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
