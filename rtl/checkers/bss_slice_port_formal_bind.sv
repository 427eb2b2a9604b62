// Binds the formal slice port checker into every bss_slice_port.
bind bss_slice_port bss_slice_port_formal_checker #(
    .SLICE(SLICE)
) u_bss_slice_port_formal_checker (
    .clk                 (clk),
    .rst_n               (rst_unit_n),
    .trk_sp_pick_valid_c7(trk_sp_pick_valid_c7),
    .sp_trk_ready        (sp_trk_ready),
    .slice_req_valid     (slice_req_valid),
    .slice_req_ready     (slice_req_ready),
    .slice_req_tag       (slice_req_tag),
    .slice_req_restart   (slice_req_restart),
    .slice_rsp_valid     (slice_rsp_valid),
    .slice_rsp_nack      (slice_rsp_nack),
    .sp_trk_ack          (sp_trk_ack),
    .sp_trk_nack         (sp_trk_nack)
);
