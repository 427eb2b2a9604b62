// Binds the two-port RAM checker into every bss_ram_1r1w.
bind bss_ram_1r1w bss_ram_1r1w_checker #(
    .ADDR_WIDTH(ADDR_WIDTH),
    .DATA_WIDTH(DATA_WIDTH)
) u_bss_ram_1r1w_checker (
    .clk          (clk),
    .write_enable (write_enable),
    .write_address(write_address),
    .write_data   (write_data),
    .read_enable  (read_enable),
    .read_address (read_address)
);
