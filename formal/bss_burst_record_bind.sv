// Binds the formal burst record checker into bss_burst_record with one watched record.
bind bss_burst_record bss_burst_record_formal_checker #(
    .WATCH_ALL(1'b0),
    .RECORDS  (RECORDS),
    .MAX_WAIT (`MAX_WAIT)
) u_bss_burst_record_formal_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .alloc_valid   (alloc_valid),
    .alloc_awid    (alloc_awid),
    .alloc_awlen   (alloc_awlen),
    .free_index    (free_index),
    .trk_ing_retire(trk_ing_retire),
    .s_axi_bvalid  (s_axi_bvalid),
    .s_axi_bready  (s_axi_bready),
    .s_axi_bid     (s_axi_bid),
    .s_axi_bresp   (s_axi_bresp),
    .b_record      (b_record)
);
