// Request queue, response tracking and NACK pause of one LLC slice port.
module bss_slice_port
  import bss_pkg::*;
#(
    parameter int SLICE = 0
) (
    input logic clk,
    input logic rst_n,

    // PICKS FROM THE TRACKER
    input  logic         trk_sp_pick_valid_c7,
    // AWPROT and AWCACHE of the pick are for the memory port only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  pick_t        trk_sp_pick_c7,
    /* verilator lint_on UNUSEDSIGNAL */
    input  buffer_word_t dbuf_sp_word_c7,
    output logic         sp_trk_ready,

    // SLICE REQUEST
    output logic                   slice_req_valid,
    input  logic                   slice_req_ready,
    output logic [    INDEX_W-1:0] slice_req_tag,
    output logic [LINE_ADDR_W-1:0] slice_req_line_addr,
    output logic [     DATA_W-1:0] slice_req_data,
    output logic [     STRB_W-1:0] slice_req_strobe,
    output logic [PARTITION_W-1:0] slice_req_partition,
    output logic [      WAY_W-1:0] slice_req_way_mask,
    output logic                   slice_req_restart,

    // SLICE RESPONSE
    input logic               slice_rsp_valid,
    input logic [INDEX_W-1:0] slice_rsp_tag,
    input logic               slice_rsp_nack,

    // RESOLVED RESPONSES AND ERRORS
    output index_event_t sp_trk_ack,
    output index_event_t sp_trk_nack,
    output err_event_t   sp_evt_error
);

  // UNIT RESET
  logic rst_unit_n;

  bss_reset_stage u_reset_stage (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_unit_n(rst_unit_n)
  );

  localparam int QueueDepth = 3;  // behind the output register, four in all
  localparam int QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int RequestWidth = $bits(slice_req_t);
  localparam logic [2:0] ReadyLimit = 3'd2;

  typedef struct packed {
    logic [INDEX_W-1:0] tag;
    logic               restart;
  } sent_t;

  // PICK INTAKE
  slice_req_t pick_request_c7;
  logic restart_owed_q;
  logic pause_q;

  always_comb begin
    pick_request_c7.tag = trk_sp_pick_c7.tag;
    pick_request_c7.line_addr = trk_sp_pick_c7.line_addr;
    pick_request_c7.data = dbuf_sp_word_c7.data;
    pick_request_c7.strobe = dbuf_sp_word_c7.strobe;
    pick_request_c7.partition = trk_sp_pick_c7.partition;
    pick_request_c7.way_mask = trk_sp_pick_c7.way_mask;
    pick_request_c7.restart = restart_owed_q && !pause_q;
  end

  // REQUEST QUEUE
  logic request_valid_q;
  // The tag and restart bits of request_q are driven from their reset copies.
  /* verilator lint_off UNUSEDSIGNAL */
  slice_req_t request_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic request_load;
  logic request_send;
  logic queue_push;
  logic queue_pop;
  logic queue_valid;
  slice_req_t queue_request;
  logic [QueueCountWidth-1:0] queue_count;
  logic [2:0] occupancy;
  logic [2:0] occupancy_next;

  assign request_send = request_valid_q && slice_req_ready;
  assign request_load = !request_valid_q || slice_req_ready;
  assign queue_pop = request_load && queue_valid;
  assign queue_push = trk_sp_pick_valid_c7 && (queue_valid || !request_load);

  // The tracker never delivers a pick without room, so the queue's own
  // in_ready is not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  bss_fifo #(
      .WIDTH(RequestWidth),
      .DEPTH(QueueDepth)
  ) u_request_queue (
      .clk      (clk),
      .rst_n    (rst_unit_n),
      .in_valid (queue_push),
      .in_ready (),
      .in_data  (pick_request_c7),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_request),
      .count    (queue_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // OUTPUT REGISTER
  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      request_valid_q <= 1'b0;
    end else if (request_load) begin
      request_valid_q <= queue_valid || trk_sp_pick_valid_c7;
    end
  end

  always_ff @(posedge clk) begin
    if (request_load && (queue_valid || trk_sp_pick_valid_c7)) begin
      request_q <= queue_valid ? queue_request : pick_request_c7;
    end
  end

  // Tag and restart are also kept in reset flops, so that these request
  // control outputs are known from reset on and not only from the first pick.
  logic [INDEX_W-1:0] request_tag_q;
  logic request_restart_q;

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      request_tag_q <= '0;
      request_restart_q <= 1'b0;
    end else if (request_load && (queue_valid || trk_sp_pick_valid_c7)) begin
      request_tag_q <= queue_valid ? queue_request.tag : pick_request_c7.tag;
      request_restart_q <= queue_valid ? queue_request.restart : pick_request_c7.restart;
    end
  end

  assign slice_req_valid = request_valid_q;
  assign slice_req_tag = request_tag_q;
  assign slice_req_line_addr = request_q.line_addr;
  assign slice_req_data = request_q.data;
  assign slice_req_strobe = request_q.strobe;
  assign slice_req_partition = request_q.partition;
  assign slice_req_way_mask = request_q.way_mask;
  assign slice_req_restart = request_restart_q;

  // READY TO THE TRACKER
  assign occupancy = 3'(queue_count) + 3'(request_valid_q);
  assign occupancy_next = occupancy + 3'(trk_sp_pick_valid_c7) - 3'(request_send);

  // OUTSTANDING REQUESTS
  sent_t sent_request;
  sent_t oldest;
  logic outstanding_valid;
  // Only the bound checker reads the count.
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *) logic [SLICE_OUTSTANDING_W-1:0] outstanding_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic response_taken;

  assign sent_request.tag = request_tag_q;
  assign sent_request.restart = request_restart_q;

  // The tracker holds at most SLICE_OUTSTANDING picks per port from pick to
  // response, so this FIFO cannot fill while a request is being sent.
  /* verilator lint_off PINCONNECTEMPTY */
  bss_fifo #(
      .WIDTH($bits(sent_t)),
      .DEPTH(SLICE_OUTSTANDING)
  ) u_outstanding (
      .clk      (clk),
      .rst_n    (rst_unit_n),
      .in_valid (request_send),
      .in_ready (),
      .in_data  (sent_request),
      .out_valid(outstanding_valid),
      .out_ready(response_taken),
      .out_data (oldest),
      .count    (outstanding_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // RESPONSE RESOLUTION
  logic response_idle;
  logic response_nack;
  logic tag_mismatch;
  logic window_q;
  logic window_active;
  logic ack_in_window;

  assign response_taken = slice_rsp_valid && outstanding_valid;
  assign response_idle  = slice_rsp_valid && !outstanding_valid;
  assign response_nack  = response_taken && slice_rsp_nack;
  assign tag_mismatch   = response_taken && (slice_rsp_tag != oldest.tag);

  // A restart request closes the slice's go-back-N window before its own
  // response is judged, so the restart itself may be ACKed.
  assign window_active  = window_q && !oldest.restart;
  assign ack_in_window  = response_taken && !slice_rsp_nack && window_active;

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      window_q <= 1'b0;
    end else if (response_taken) begin
      window_q <= slice_rsp_nack || window_active;
    end
  end

  // EVENTS TO THE TRACKER
  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      sp_trk_ack  <= '0;
      sp_trk_nack <= '0;
    end else begin
      sp_trk_ack.valid  <= response_taken && !slice_rsp_nack;
      sp_trk_nack.valid <= response_nack;
      if (response_taken) begin
        sp_trk_ack.index  <= oldest.tag;
        sp_trk_nack.index <= oldest.tag;
      end
    end
  end

  // PROTOCOL ERRORS
  err_cause_e error_cause;

  always_comb begin
    if (response_idle) begin
      error_cause = ERR_SLICE_RSP_IDLE;
    end else if (tag_mismatch) begin
      error_cause = ERR_SLICE_RSP_TAG;
    end else begin
      error_cause = ERR_SLICE_ACK_IN_WINDOW;
    end
  end

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      sp_evt_error <= '0;
    end else begin
      sp_evt_error.valid <= response_idle || tag_mismatch || ack_in_window;
      if (slice_rsp_valid) begin
        sp_evt_error.cause  <= error_cause;
        sp_evt_error.source <= {1'b0, slice_rsp_tag, 4'b0000, SLICE_W'(SLICE)};
      end
    end
  end

  // NACK PAUSE
  // Ready is low from the cycle after a NACK, so the only pick that can still
  // arrive comes in the cycle of the NACK event. Everything in the port was
  // therefore sent or picked before the NACK, and the pause ends once the
  // port is empty and the event has passed, which also lets the tracker apply
  // the NACK before its next pick.
  logic port_empty;
  logic pause_clear;

  assign port_empty  = !request_valid_q && !outstanding_valid;
  assign pause_clear = port_empty && !sp_trk_nack.valid;

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      pause_q <= 1'b0;
    end else if (response_nack || pause_clear) begin
      pause_q <= response_nack;
    end
  end

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      restart_owed_q <= 1'b0;
    end else if (response_nack || (trk_sp_pick_valid_c7 && !pause_q)) begin
      restart_owed_q <= response_nack;
    end
  end

  // REGISTERED READY
  // The ready is registered from the next pause and occupancy, so the
  // tracker's pick starts from a flop and still sees the value of the current
  // state. Every pick is taken, so only the pick and the send move the count.
  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      sp_trk_ready <= 1'b1;
    end else begin
      sp_trk_ready <= !response_nack && (pause_clear || !pause_q) && (occupancy_next <= ReadyLimit);
    end
  end

endmodule
