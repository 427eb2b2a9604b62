// Binds the data buffer checker into bss_data_buffer.
bind bss_data_buffer bss_data_buffer_checker u_bss_data_buffer_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ing_dbuf_write_valid(ing_dbuf_write_valid),
    .ing_dbuf_write_index(ing_dbuf_write_index),
    .trk_dbuf_read_valid (trk_dbuf_read_valid),
    .trk_dbuf_read_index (trk_dbuf_read_index)
);
