// Binds the single-port RAM checker into every bss_ram_1rw.
bind bss_ram_1rw bss_ram_1rw_checker #(
    .ADDR_WIDTH    (ADDR_WIDTH),
    .DATA_WIDTH    (DATA_WIDTH),
    .NUM_REQUESTERS(NUM_REQUESTERS)
) u_bss_ram_1rw_checker (
    .clk       (clk),
    .request   (request),
    .enable    (enable),
    .write     (write),
    .address   (address),
    .write_data(write_data)
);
