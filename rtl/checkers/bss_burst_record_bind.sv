// Binds the burst record checker into bss_burst_record.
bind bss_burst_record bss_burst_record_checker u_bss_burst_record_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .alloc_valid   (alloc_valid),
    .alloc_awid    (alloc_awid),
    .alloc_awlen   (alloc_awlen),
    .free_valid    (free_valid),
    .free_index    (free_index),
    .trk_ing_retire(trk_ing_retire),
    .s_axi_bvalid  (s_axi_bvalid),
    .s_axi_bready  (s_axi_bready),
    .s_axi_bid     (s_axi_bid),
    .s_axi_bresp   (s_axi_bresp),
    .b_record      (b_record)
);
