// Binds the formal FIFO checker into every bss_fifo.
bind bss_fifo bss_fifo_formal_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_bss_fifo_formal_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (in_valid),
    .in_ready     (in_ready),
    .in_data      (in_data),
    .out_valid    (out_valid),
    .out_ready    (out_ready),
    .out_data     (out_data),
    .count        (count),
    .write_pointer(write_pointer_q),
    .read_pointer (read_pointer_q)
);
