// Formal harness for bss_slice_port with a free slice and a tracker that keeps its limits.
module bss_slice_port_harness
  import bss_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       trk_sp_pick_valid_c7,
    input pick_t                      trk_sp_pick_c7,
    input buffer_word_t               dbuf_sp_word_c7,
    input logic                       slice_req_ready,
    input logic                       slice_rsp_valid,
    input logic         [INDEX_W-1:0] slice_rsp_tag,
    input logic                       slice_rsp_nack
);

  localparam int CountWidth = 8;

  logic sp_trk_ready;
  slice_req_t slice_req;
  logic slice_req_valid;
  index_event_t sp_trk_ack;
  index_event_t sp_trk_nack;
  err_event_t sp_evt_error;
  logic started_q = 1'b0;

  // RESET AT THE START
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // TRACKER RULES
  // A pick follows a cycle with ready high, and the tracker holds at most
  // SLICE_OUTSTANDING picks per port until their responses are resolved.
  logic ready_q;
  logic [CountWidth-1:0] held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      held_q  <= '0;
    end else begin
      ready_q <= sp_trk_ready;
      held_q  <= held_q + CountWidth'(trk_sp_pick_valid_c7)
          - CountWidth'(sp_trk_ack.valid) - CountWidth'(sp_trk_nack.valid);
    end
  end

  always_comb begin
    if (trk_sp_pick_valid_c7) begin
      assume (ready_q && int'(held_q) < SLICE_OUTSTANDING);
    end
  end

  // REACHED SCENARIOS
  // Covered in their own task, to show what the bounded proof reaches.
  formal_cover_nack_with_full_port :
  cover property (@(posedge clk) disable iff (!rst_n)
      sp_trk_nack.valid && u_dut.occupancy == 3'd4 && u_dut.outstanding_count > 1);

  formal_cover_restart_acked :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_dut.response_taken && u_dut.oldest.restart && !slice_rsp_nack);

  formal_cover_restart_nacked :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_dut.response_taken && u_dut.oldest.restart && slice_rsp_nack);

  bss_slice_port #(
      .SLICE(0)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .trk_sp_pick_valid_c7(trk_sp_pick_valid_c7),
      .trk_sp_pick_c7      (trk_sp_pick_c7),
      .dbuf_sp_word_c7     (dbuf_sp_word_c7),
      .sp_trk_ready        (sp_trk_ready),
      .slice_req_valid     (slice_req_valid),
      .slice_req_ready     (slice_req_ready),
      .slice_req_tag       (slice_req.tag),
      .slice_req_line_addr (slice_req.line_addr),
      .slice_req_data      (slice_req.data),
      .slice_req_strobe    (slice_req.strobe),
      .slice_req_partition (slice_req.partition),
      .slice_req_way_mask  (slice_req.way_mask),
      .slice_req_restart   (slice_req.restart),
      .slice_rsp_valid     (slice_rsp_valid),
      .slice_rsp_tag       (slice_rsp_tag),
      .slice_rsp_nack      (slice_rsp_nack),
      .sp_trk_ack          (sp_trk_ack),
      .sp_trk_nack         (sp_trk_nack),
      .sp_evt_error        (sp_evt_error)
  );

endmodule
