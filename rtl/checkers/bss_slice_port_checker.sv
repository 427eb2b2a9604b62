// Handshake, ordering and NACK pause assertions for bss_slice_port.
module bss_slice_port_checker
  import bss_pkg::*;
#(
    parameter int SLICE = 0
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   trk_sp_pick_valid_c7,
    input logic                                   sp_trk_ready,
    input logic                                   slice_req_valid,
    input logic                                   slice_req_ready,
    input logic         [            INDEX_W-1:0] slice_req_tag,
    input logic         [        LINE_ADDR_W-1:0] slice_req_line_addr,
    input logic         [             DATA_W-1:0] slice_req_data,
    input logic         [             STRB_W-1:0] slice_req_strobe,
    input logic         [        PARTITION_W-1:0] slice_req_partition,
    input logic         [              WAY_W-1:0] slice_req_way_mask,
    input logic                                   slice_req_restart,
    input logic                                   slice_rsp_valid,
    input index_event_t                           sp_trk_ack,
    input index_event_t                           sp_trk_nack,
    input err_event_t                             sp_evt_error,
    input logic                                   pause_q,
    input logic         [                    2:0] occupancy,
    input logic         [SLICE_OUTSTANDING_W-1:0] outstanding_count
);

  localparam int PointerWidth = $clog2(SLICE_OUTSTANDING);
  localparam logic [2:0] Capacity = 3'd4;
  localparam logic [SLICE_OUTSTANDING_W-1:0] OutstandingLimit = SLICE_OUTSTANDING_W'(SLICE_OUTSTANDING);
  localparam logic [SLICE_W-1:0] SliceNumber = SLICE_W'(SLICE);

  slice_req_t slice_req;
  logic send;
  logic resolved;
  logic [INDEX_W-1:0] resolved_index;
  logic armed_q;
  logic stalled_q;
  slice_req_t request_q;
  logic ready_q;
  logic nack_event_q;
  logic restart_owed_q;
  logic drained_q;
  logic drained_now;

  assign slice_req = {
    slice_req_tag,
    slice_req_line_addr,
    slice_req_data,
    slice_req_strobe,
    slice_req_partition,
    slice_req_way_mask,
    slice_req_restart
  };
  assign send = slice_req_valid && slice_req_ready;
  assign resolved = sp_trk_ack.valid || sp_trk_nack.valid;
  assign resolved_index = sp_trk_ack.valid ? sp_trk_ack.index : sp_trk_nack.index;

  // PREVIOUS CYCLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      ready_q <= 1'b0;
      nack_event_q <= 1'b0;
    end else begin
      armed_q <= 1'b1;
      ready_q <= sp_trk_ready;
      nack_event_q <= sp_trk_nack.valid;
    end
  end

  always_ff @(posedge clk) begin
    stalled_q <= slice_req_valid && !slice_req_ready;
    request_q <= slice_req;
  end

  // SENT TAGS IN ORDER
  logic [SLICE_OUTSTANDING-1:0][INDEX_W-1:0] sent_tags_q;
  logic [PointerWidth-1:0] sent_write_q;
  logic [PointerWidth-1:0] sent_read_q;
  logic [SLICE_OUTSTANDING_W-1:0] sent_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_write_q <= '0;
      sent_read_q  <= '0;
      sent_count_q <= '0;
    end else begin
      if (send) begin
        sent_write_q <= sent_write_q + 1'b1;
      end
      if (resolved) begin
        sent_read_q <= sent_read_q + 1'b1;
      end
      sent_count_q <= sent_count_q + SLICE_OUTSTANDING_W'(send) - SLICE_OUTSTANDING_W'(resolved);
    end
  end

  always_ff @(posedge clk) begin
    if (send) begin
      sent_tags_q[sent_write_q] <= slice_req.tag;
    end
  end

  // RESTART BOOKKEEPING
  // The port has drained once, after a NACK, nothing is queued, sent or on
  // its way from the tracker. Only the first request after that may restart.
  assign drained_now = (restart_owed_q || sp_trk_nack.valid) && occupancy == '0
      && outstanding_count == '0 && !trk_sp_pick_valid_c7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_owed_q <= 1'b0;
      drained_q <= 1'b0;
    end else begin
      if (sp_trk_nack.valid || (send && slice_req.restart)) begin
        restart_owed_q <= sp_trk_nack.valid;
      end
      if (drained_now || (send && slice_req.restart)) begin
        drained_q <= drained_now && !(send && slice_req.restart);
      end
    end
  end

  // REQUEST CHANNEL
  request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q && stalled_q |-> slice_req_valid && slice_req == request_q)
  else $error("slice %0d request changed while stalled", SLICE);

  pick_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q && trk_sp_pick_valid_c7 |-> ready_q)
  else $error("slice %0d pick delivered without ready", SLICE);

  queue_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_sp_pick_valid_c7 |-> occupancy < Capacity)
  else $error("slice %0d pick arrived with %0d requests queued", SLICE, $sampled(occupancy));

  // OUTSTANDING REQUESTS
  outstanding_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n)
      send |-> outstanding_count < OutstandingLimit)
  else $error("slice %0d sent a request with %0d outstanding", SLICE, $sampled(outstanding_count));

  outstanding_never_underflows :
  assert property (@(posedge clk) disable iff (!rst_n) resolved |-> sent_count_q != '0)
  else $error("slice %0d resolved a response with nothing sent", SLICE);

  responses_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      resolved |-> resolved_index == sent_tags_q[sent_read_q])
  else $error("slice %0d resolved tag %0d out of order", SLICE, $sampled(resolved_index));

  one_resolution :
  assert property (@(posedge clk) disable iff (!rst_n) !(sp_trk_ack.valid && sp_trk_nack.valid))
  else $error("slice %0d reported ACK and NACK together", SLICE);

  // NACK PAUSE
  ready_low_in_pause :
  assert property (@(posedge clk) disable iff (!rst_n) pause_q |-> !sp_trk_ready)
  else $error("slice %0d ready during a NACK pause", SLICE);

  ready_low_after_nack :
  assert property (@(posedge clk) disable iff (!rst_n)
      sp_trk_nack.valid || nack_event_q |-> !sp_trk_ready)
  else $error("slice %0d ready within two cycles of a NACK event", SLICE);

  restart_only_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      slice_req_valid && slice_req.restart |-> drained_q && outstanding_count == '0)
  else $error("slice %0d restart request before the port drained", SLICE);

  restart_first_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      slice_req_valid && drained_q |-> slice_req.restart)
  else $error("slice %0d first request after a NACK pause lacks restart", SLICE);

  // ERROR EVENTS
  error_cause_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      sp_evt_error.valid |-> sp_evt_error.cause inside {ERR_SLICE_RSP_IDLE, ERR_SLICE_RSP_TAG,
                                                       ERR_SLICE_ACK_IN_WINDOW}
      && sp_evt_error.source[3:0] == SliceNumber && sp_evt_error.line_addr == '0
      && sp_evt_error.tag == '0 && sp_evt_error.port == '0 && sp_evt_error.scope == '0
      && !sp_evt_error.scoped && !sp_evt_error.read)
  else $error("slice %0d error event malformed", SLICE);

  // KNOWN CONTROLS
  controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {trk_sp_pick_valid_c7, sp_trk_ready, slice_req_valid, slice_req_ready, slice_rsp_valid}
  ))
  else $error("slice %0d handshake signal is unknown", SLICE);

  request_known :
  assert property (@(posedge clk) disable iff (!rst_n) slice_req_valid |-> !$isunknown(
      {slice_req.tag, slice_req.restart}
  ))
  else $error("slice %0d request tag or restart is unknown", SLICE);

endmodule
