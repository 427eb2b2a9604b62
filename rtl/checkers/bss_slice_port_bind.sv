// Binds the slice port checker into every bss_slice_port.
bind bss_slice_port bss_slice_port_checker #(
    .SLICE(SLICE)
) u_bss_slice_port_checker (
    .clk                 (clk),
    .rst_n               (rst_unit_n),
    .trk_sp_pick_valid_c7(trk_sp_pick_valid_c7),
    .sp_trk_ready        (sp_trk_ready),
    .slice_req_valid     (slice_req_valid),
    .slice_req_ready     (slice_req_ready),
    .slice_req_tag       (slice_req_tag),
    .slice_req_line_addr (slice_req_line_addr),
    .slice_req_data      (slice_req_data),
    .slice_req_strobe    (slice_req_strobe),
    .slice_req_partition (slice_req_partition),
    .slice_req_way_mask  (slice_req_way_mask),
    .slice_req_restart   (slice_req_restart),
    .slice_rsp_valid     (slice_rsp_valid),
    .sp_trk_ack          (sp_trk_ack),
    .sp_trk_nack         (sp_trk_nack),
    .sp_evt_error        (sp_evt_error),
    .pause_q             (pause_q),
    .occupancy           (occupancy),
    .outstanding_count   (outstanding_count)
);
