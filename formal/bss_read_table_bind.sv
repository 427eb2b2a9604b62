// Binds the formal read table checker into the table of the proof, with last beats of held IDs assumed.
bind bss_read_table bss_read_table_formal_checker #(
    .ENTRIES    (ENTRIES),
    .ID_W       (ID_W),
    .ASSUME_ENDS(1'b1)
) u_bss_read_table_formal_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .free_valid      (free_valid),
    .free_index      (free_index),
    .free_next       (free_next),
    .alloc_valid     (alloc_valid),
    .alloc_id        (alloc_id),
    .alloc_head      (alloc_head),
    .new_head        (new_head),
    .end_valid       (end_valid),
    .end_id          (end_id),
    .ended_valid     (ended_valid),
    .ended_index     (ended_index),
    .ended_next_valid(ended_next_valid),
    .ended_next_index(ended_next_index)
);
