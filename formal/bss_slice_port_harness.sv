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

  // INDUCTION INVARIANTS
  // The checker's counts and copy of the sent tags follow the port's queue,
  // output register and outstanding FIFO.
  localparam int OutstandingPointerW = $clog2(SLICE_OUTSTANDING);

  logic port_wrong;

  always_comb begin
    logic [OutstandingPointerW-1:0] read_pointer;
    logic [OutstandingPointerW-1:0] write_pointer;
    port_wrong = 1'b0;
    read_pointer = u_dut.u_outstanding.read_pointer_q;
    write_pointer = u_dut.u_outstanding.write_pointer_q;
    port_wrong |= u_dut.u_bss_slice_port_formal_checker.unsent_q != CountWidth'(u_dut.occupancy);
    port_wrong |= u_dut.u_bss_slice_port_formal_checker.outstanding_q
        != CountWidth'(u_dut.outstanding_count);
    port_wrong |= int'(held_q) > SLICE_OUTSTANDING;
    port_wrong |= held_q != u_dut.u_bss_slice_port_formal_checker.unsent_q
        + u_dut.u_bss_slice_port_formal_checker.outstanding_q
        + CountWidth'(u_dut.u_bss_slice_port_formal_checker.answer_q);
    port_wrong |= write_pointer
        != OutstandingPointerW'(read_pointer + OutstandingPointerW'(u_dut.outstanding_count));
    for (int slot = 0; slot < SLICE_OUTSTANDING; slot++) begin
      if (slot < int'(u_dut.outstanding_count)) begin
        port_wrong |= u_dut.u_bss_slice_port_formal_checker.sent_q[slot]
            != u_dut.u_outstanding.storage_q[OutstandingPointerW'(read_pointer
            + OutstandingPointerW'(slot))][INDEX_W:1];
      end
    end
  end

  // Every request left in the port during a pause is owed, the restart mark
  // only ever sits in the output register, and it is due exactly while the
  // port owes it or holds it.
  logic pause_wrong;

  always_comb begin
    logic [CountWidth-1:0] unsent;
    logic [CountWidth-1:0] outstanding;
    logic [CountWidth-1:0] owed_sends;
    logic [CountWidth-1:0] owed_answers;
    logic restart_held;
    unsent = u_dut.u_bss_slice_port_formal_checker.unsent_q;
    outstanding = u_dut.u_bss_slice_port_formal_checker.outstanding_q;
    owed_sends = u_dut.u_bss_slice_port_formal_checker.owed_sends_q;
    owed_answers = u_dut.u_bss_slice_port_formal_checker.owed_answers_q;
    restart_held = u_dut.request_valid_q && u_dut.request_restart_q;
    pause_wrong = 1'b0;
    if (u_dut.pause_q) begin
      pause_wrong |= owed_sends != unsent || owed_answers != unsent + outstanding;
      pause_wrong |= !u_dut.restart_owed_q || restart_held;
    end else begin
      pause_wrong |= owed_sends != '0 || owed_answers != '0;
      pause_wrong |= u_dut.u_bss_slice_port_formal_checker.late_pick_q;
      pause_wrong |= u_dut.restart_owed_q && (unsent != '0 || outstanding != '0);
    end
    pause_wrong |= u_dut.u_bss_slice_port_formal_checker.restart_due_q
        != (u_dut.restart_owed_q || restart_held);
    pause_wrong |= restart_held && outstanding != '0;
    pause_wrong |= int'(u_dut.u_request_queue.write_pointer_q)
        != (int'(u_dut.u_request_queue.read_pointer_q) + int'(u_dut.queue_count)) % 3;
    pause_wrong |= int'(u_dut.u_request_queue.read_pointer_q) > 2 || int'(u_dut.queue_count) > 3;
    for (int slot = 0; slot < 3; slot++) begin
      int position;
      position = (int'(u_dut.u_request_queue.read_pointer_q) + slot) % 3;
      pause_wrong |= slot < int'(u_dut.queue_count) && u_dut.u_request_queue.storage_q[position][0];
    end
  end

  formal_pause_invariant :
  assert property (@(posedge clk) disable iff (!rst_n) !pause_wrong);

  formal_port_invariant :
  assert property (@(posedge clk) disable iff (!rst_n) !port_wrong);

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
