// NACK pause, restart marking and response order of bss_slice_port, proved formally.
module bss_slice_port_formal_checker
  import bss_pkg::*;
#(
    parameter int SLICE = 0
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       trk_sp_pick_valid_c7,
    input logic                       sp_trk_ready,
    input logic                       slice_req_valid,
    input logic                       slice_req_ready,
    input logic         [INDEX_W-1:0] slice_req_tag,
    input logic                       slice_req_restart,
    input logic                       slice_rsp_valid,
    input logic                       slice_rsp_nack,
    input index_event_t               sp_trk_ack,
    input index_event_t               sp_trk_nack
);

  localparam int CountWidth = 8;
  localparam int PortCapacity = 4;  // request queue and output register
  localparam int QuietCycles = 3;

  logic pick;
  logic send;
  logic answer;
  logic nack;

  // REQUESTS IN THE PORT
  // Counts of picks not yet sent and of sent requests not yet answered, kept
  // from the port's pins alone.
  logic [CountWidth-1:0] unsent_q;
  logic [CountWidth-1:0] outstanding_q;
  logic [CountWidth-1:0] unsent_next;
  logic [CountWidth-1:0] outstanding_next;

  assign pick = trk_sp_pick_valid_c7;
  assign send = slice_req_valid && slice_req_ready;
  assign answer = slice_rsp_valid && outstanding_q != '0;
  assign nack = answer && slice_rsp_nack;
  assign unsent_next = unsent_q + CountWidth'(pick) - CountWidth'(send);
  assign outstanding_next = outstanding_q + CountWidth'(send) - CountWidth'(answer);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unsent_q <= '0;
      outstanding_q <= '0;
    end else begin
      unsent_q <= unsent_next;
      outstanding_q <= outstanding_next;
    end
  end

  // REQUESTS OWED BEFORE A RESTART
  // At a NACK, every request in the port is old, and so is a pick that
  // arrives in the next cycle, because the tracker chose it while ready was
  // still high. New requests wait until every old one has been answered.
  logic late_pick_q;
  logic restart_due_q;
  logic [CountWidth-1:0] owed_sends_q;
  logic [CountWidth-1:0] owed_answers_q;
  logic new_send;
  logic late_pick;

  assign late_pick = late_pick_q && pick;
  assign new_send  = send && owed_sends_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_pick_q <= 1'b0;
      restart_due_q <= 1'b0;
      owed_sends_q <= '0;
      owed_answers_q <= '0;
    end else begin
      late_pick_q <= nack;
      if (nack) begin
        restart_due_q  <= 1'b1;
        owed_sends_q   <= unsent_next;
        owed_answers_q <= unsent_next + outstanding_next;
      end else begin
        if (new_send) begin
          restart_due_q <= 1'b0;
        end
        owed_sends_q <= owed_sends_q + CountWidth'(late_pick)
            - CountWidth'(send && owed_sends_q != '0);
        owed_answers_q <= owed_answers_q + CountWidth'(late_pick)
            - CountWidth'(answer && owed_answers_q != '0);
      end
    end
  end

  formal_no_new_request_in_pause :
  assert property (@(posedge clk) disable iff (!rst_n)
      !slice_req_valid || owed_sends_q != '0 || owed_answers_q == '0)
  else $error("slice %0d new request before every earlier one was answered", SLICE);

  formal_restart_on_first_new :
  assert property (@(posedge clk) disable iff (!rst_n)
      !slice_req_valid || slice_req_restart == (owed_sends_q == '0 && restart_due_q))
  else $error("slice %0d restart is %0d on the wrong request", SLICE, slice_req_restart);

  // OCCUPANCY
  formal_queue_within_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) int'(unsent_q) <= PortCapacity)
  else $error("slice %0d holds %0d unsent requests", SLICE, unsent_q);

  formal_outstanding_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n) int'(outstanding_q) <= SLICE_OUTSTANDING)
  else $error("slice %0d has %0d requests outstanding", SLICE, outstanding_q);

  // RESPONSE ORDER
  // Shadow of the sent tags, oldest in entry 0.
  logic [SLICE_OUTSTANDING-1:0][INDEX_W-1:0] sent_q;
  logic [SLICE_OUTSTANDING-1:0][INDEX_W-1:0] sent_next;
  logic answer_q;
  logic nack_q;
  logic [INDEX_W-1:0] answer_tag_q;

  always_comb begin
    sent_next = answer ? sent_q >> INDEX_W : sent_q;
    for (int slot = 0; slot < SLICE_OUTSTANDING; slot++) begin
      if (send && CountWidth'(slot) == outstanding_q - CountWidth'(answer)) begin
        sent_next[slot] = slice_req_tag;
      end
    end
  end

  always_ff @(posedge clk) begin
    sent_q <= sent_next;
    answer_tag_q <= sent_q[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_q <= 1'b0;
      nack_q   <= 1'b0;
    end else begin
      answer_q <= answer;
      nack_q   <= nack;
    end
  end

  formal_resolved_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      sp_trk_ack.valid == (answer_q && !nack_q) && sp_trk_nack.valid == nack_q
      && (!sp_trk_ack.valid || sp_trk_ack.index == answer_tag_q)
      && (!sp_trk_nack.valid || sp_trk_nack.index == answer_tag_q))
  else $error("slice %0d resolved a response out of order", SLICE);

  // PROGRESS
  // Ready returns at most three cycles after the port has emptied.
  logic [1:0] quiet_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= '0;
    end else if (unsent_q != '0 || outstanding_q != '0 || pick) begin
      quiet_q <= '0;
    end else if (quiet_q != 2'(QuietCycles)) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  formal_ready_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) quiet_q != 2'(QuietCycles) || sp_trk_ready)
  else $error("slice %0d not ready three cycles after it emptied", SLICE);

endmodule
