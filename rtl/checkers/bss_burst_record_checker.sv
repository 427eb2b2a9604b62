// Allocation, completion and B order assertions for bss_burst_record.
module bss_burst_record_checker
  import bss_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           alloc_valid,
    input logic          [  AXI_ID_W-1:0] alloc_awid,
    input logic          [ AXI_LEN_W-1:0] alloc_awlen,
    input logic                           free_valid,
    input logic          [  RECORD_W-1:0] free_index,
    input retire_event_t [           1:0] trk_ing_retire,
    input logic                           s_axi_bvalid,
    input logic                           s_axi_bready,
    input logic          [  AXI_ID_W-1:0] s_axi_bid,
    input logic          [AXI_RESP_W-1:0] s_axi_bresp,
    input logic          [  RECORD_W-1:0] b_record
);

  // SHADOW RECORDS
  // Kept apart from the design's own state, so a wrong count or link in the
  // design cannot hide here.
  logic [NUM_RECORDS-1:0] pending_q;
  logic [NUM_RECORDS-1:0][AXI_ID_W-1:0] awid_q;
  logic [NUM_RECORDS-1:0][BEAT_COUNT_W-1:0] expected_q;
  logic [NUM_RECORDS-1:0][BEAT_COUNT_W-1:0] retired_q;
  logic [NUM_RECORDS-1:0][31:0] order_q;
  axi_resp_e [NUM_RECORDS-1:0] resp_q;
  logic [31:0] next_order_q;

  logic [NUM_RECORDS-1:0][1:0] hits;
  axi_resp_e [NUM_RECORDS-1:0] resp_merged;
  logic b_handshake;
  logic overwrite;
  logic retire_unknown;
  logic retire_excess;
  logic b_incomplete;
  logic b_wrong_payload;
  logic b_out_of_order;
  logic armed_q;
  logic b_stalled_q;
  logic [AXI_ID_W+AXI_RESP_W+RECORD_W-1:0] b_payload_q;

  assign b_handshake = s_axi_bvalid && s_axi_bready;

  always_comb begin
    overwrite = alloc_valid && (!free_valid || pending_q[free_index]);
    retire_unknown = 1'b0;
    retire_excess = 1'b0;
    for (int r = 0; r < NUM_RECORDS; r++) begin
      hits[r] = '0;
      resp_merged[r] = resp_q[r];
      for (int e = 0; e < 2; e++) begin
        if (trk_ing_retire[e].valid && trk_ing_retire[e].record == RECORD_W'($unsigned(r))) begin
          hits[r] = hits[r] + 1'b1;
          resp_merged[r] = worse_resp(resp_merged[r], trk_ing_retire[e].resp);
          retire_unknown |= !pending_q[r];
        end
      end
      retire_excess |= pending_q[r]
          && ({1'b0, retired_q[r]} + (BEAT_COUNT_W + 1)'(hits[r]) > {1'b0, expected_q[r]});
    end

    b_incomplete = s_axi_bvalid
        && (!pending_q[b_record] || retired_q[b_record] != expected_q[b_record]);
    b_wrong_payload = s_axi_bvalid
        && (s_axi_bid != awid_q[b_record] || s_axi_bresp != AXI_RESP_W'(resp_q[b_record]));
    b_out_of_order = 1'b0;
    for (int r = 0; r < NUM_RECORDS; r++) begin
      b_out_of_order |= s_axi_bvalid && pending_q[r] && awid_q[r] == awid_q[b_record]
          && order_q[r] < order_q[b_record];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      next_order_q <= '0;
    end else begin
      if (b_handshake) begin
        pending_q[b_record] <= 1'b0;
      end
      if (alloc_valid) begin
        pending_q[free_index] <= 1'b1;
        next_order_q <= next_order_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_RECORDS; r++) begin
      retired_q[r] <= retired_q[r] + BEAT_COUNT_W'(hits[r]);
      resp_q[r] <= resp_merged[r];
    end
    if (alloc_valid) begin
      awid_q[free_index] <= alloc_awid;
      expected_q[free_index] <= BEAT_COUNT_W'(alloc_awlen) + 1'b1;
      retired_q[free_index] <= '0;
      resp_q[free_index] <= RESP_OKAY;
      order_q[free_index] <= next_order_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else begin
      armed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    b_stalled_q <= s_axi_bvalid && !s_axi_bready;
    b_payload_q <= {s_axi_bid, s_axi_bresp, b_record};
  end

  // ALLOCATION
  record_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n) !overwrite)
  else $error("record %0d allocated while still pending", free_index);

  // RETIREMENT
  retire_to_pending_record :
  assert property (@(posedge clk) disable iff (!rst_n) !retire_unknown)
  else $error("retirement names a record that is not pending");

  retire_within_count :
  assert property (@(posedge clk) disable iff (!rst_n) !retire_excess)
  else $error("more retirements than lines in a burst");

  // B RESPONSES
  b_only_when_complete :
  assert property (@(posedge clk) disable iff (!rst_n) !b_incomplete)
  else $error("B for record %0d before every line retired", b_record);

  b_payload_matches :
  assert property (@(posedge clk) disable iff (!rst_n) !b_wrong_payload)
  else $error("B ID or response differs from record %0d", b_record);

  b_in_id_order :
  assert property (@(posedge clk) disable iff (!rst_n) !b_out_of_order)
  else $error("B for record %0d overtakes an older burst of ID %0d", b_record, s_axi_bid);

  b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q && b_stalled_q |-> s_axi_bvalid && {s_axi_bid, s_axi_bresp, b_record} == b_payload_q)
  else $error("B changed while waiting for BREADY");

endmodule
