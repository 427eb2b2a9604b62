// Binds the formal write tracker checker into every bss_write_tracker for simulation.
bind bss_write_tracker bss_write_tracker_formal_checker #(
    .ENTRIES       (ENTRIES),
    .SLICES        (SLICES),
    .RESPONSE_BOUND(128),
    // A line can wait for a chain of ENTRIES - 1 older lines, and each link
    // costs one answer, the unpark choice and the pipeline back to delivery.
    .LAND_BOUND    (ENTRIES * (128 + ENTRIES + 18))
) u_bss_write_tracker_formal_checker (
    .clk             (clk),
    .rst_n           (rst_unit_n),
    .accept_valid    (ing_trk_accept_valid),
    .free_valid      (trk_ing_free_valid),
    .free_index      (trk_ing_free_index),
    .line_c1         (ing_trk_line_c1),
    .retire          (trk_ing_retire),
    .decision_c5     (cls_trk_decision_c5),
    .active_bank     (rcf_trk_active_bank),
    .shadow_locked   (rcf_trk_shadow_locked),
    .shrink          (rcf_trk_shrink),
    .inflight_count  (trk_rcf_inflight_count),
    .sp_ready        (sp_trk_ready),
    .mm_ready        (mm_trk_ready),
    .sp_pick_valid_c7(trk_sp_pick_valid_c7),
    .mm_pick_valid_c7(trk_mm_pick_valid_c7),
    .pick_c7         (trk_all_pick_c7),
    .sp_ack          (sp_trk_ack),
    .sp_nack         (sp_trk_nack),
    .mm_b_valid      (mm_trk_b_valid),
    .mm_b_index      (mm_trk_b_index),
    .state           (state_q),
    .channel         (channel_q),
    .report          (report_vector),
    .redirect        (redirect_vector),
    .list_nonempty   (u_egress_sched.nonempty_q),
    .list_head       (u_egress_sched.head_q),
    .list_tail       (u_egress_sched.tail_q),
    .entry_next      (u_egress_sched.next_q)
);
