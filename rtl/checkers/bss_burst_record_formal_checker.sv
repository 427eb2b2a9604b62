// B responses of bss_burst_record against its allocations and retirements, proved formally.
module bss_burst_record_formal_checker
  import bss_pkg::*;
#(
    parameter bit WATCH_ALL = 1'b1,  // 0 checks one record, a free constant of the proof
    parameter int RECORDS = NUM_RECORDS,
    parameter int MAX_WAIT = RECORDS + 3
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           alloc_valid,
    input logic          [  AXI_ID_W-1:0] alloc_awid,
    input logic          [ AXI_LEN_W-1:0] alloc_awlen,
    input logic          [  RECORD_W-1:0] free_index,
    input retire_event_t [           1:0] trk_ing_retire,
    input logic                           s_axi_bvalid,
    input logic                           s_axi_bready,
    input logic          [  AXI_ID_W-1:0] s_axi_bid,
    input logic          [AXI_RESP_W-1:0] s_axi_bresp,
    input logic          [  RECORD_W-1:0] b_record
);

  localparam int Lanes = WATCH_ALL ? RECORDS : 1;
  localparam int WaitW = $clog2(MAX_WAIT + 2);

  logic b_handshake;
  logic [RECORDS-1:0] b_done;  // record whose B is accepted this cycle
  logic [RECORDS-1:0] same_id;  // pending records of the allocated ID

  // PENDING RECORDS
  // Kept from the pins alone, for the order of every lane.
  logic [RECORDS-1:0] pending_q;
  logic [RECORDS-1:0][AXI_ID_W-1:0] awid_q;

  assign b_handshake = s_axi_bvalid && s_axi_bready;

  always_comb begin
    for (int r = 0; r < RECORDS; r++) begin
      b_done[r]  = b_handshake && b_record == RECORD_W'($unsigned(r));
      same_id[r] = pending_q[r] && !b_done[r] && awid_q[r] == alloc_awid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q & ~b_done;
      if (alloc_valid) begin
        pending_q[free_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      awid_q[free_index] <= alloc_awid;
    end
  end

  // WATCHED RECORDS
  // Simulation watches every record. The proof watches one, held in a flop
  // that is never reset or loaded, so the prover picks it once.
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    logic [RECORD_W-1:0] watch;
    logic allocate;
    logic sent;
    logic [1:0] hits;
    axi_resp_e resp_merged;
    logic ready;
    logic watch_pending_q;
    logic [AXI_ID_W-1:0] watch_id_q;
    logic [BEAT_COUNT_W-1:0] lines_q;
    logic [BEAT_COUNT_W-1:0] retired_q;
    axi_resp_e resp_q;
    logic [RECORDS-1:0] older_q;  // same-ID records allocated earlier, B not yet sent
    logic [WaitW-1:0] wait_q;

    if (WATCH_ALL) begin : g_fixed
      assign watch = RECORD_W'(lane);
    end else begin : g_free
      logic [RECORD_W-1:0] watch_q;
      always_ff @(posedge clk) begin
        watch_q <= watch_q;
      end
      assign watch = watch_q;
    end

    assign allocate = alloc_valid && free_index == watch;
    assign sent = s_axi_bvalid && b_record == watch;

    always_comb begin
      hits = '0;
      resp_merged = resp_q;
      for (int e = 0; e < 2; e++) begin
        if (trk_ing_retire[e].valid && trk_ing_retire[e].record == watch) begin
          hits = hits + 1'b1;
          resp_merged = worse_resp(resp_merged, trk_ing_retire[e].resp);
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        watch_pending_q <= 1'b0;
      end else if (allocate || (sent && s_axi_bready)) begin
        watch_pending_q <= allocate;
      end
    end

    always_ff @(posedge clk) begin
      if (allocate) begin
        watch_id_q <= alloc_awid;
        lines_q <= BEAT_COUNT_W'(alloc_awlen) + 1'b1;
        retired_q <= '0;
        resp_q <= RESP_OKAY;
        older_q <= same_id;
      end else begin
        retired_q <= retired_q + BEAT_COUNT_W'(hits);
        resp_q <= resp_merged;
        older_q <= older_q & ~b_done;
      end
    end

    // Cycles in which the watched B could have gone out and did not
    assign ready = watch_pending_q && retired_q == lines_q && older_q == '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q <= '0;
      end else if (!ready || (sent && s_axi_bready)) begin
        wait_q <= '0;
      end else if (!(s_axi_bvalid && !s_axi_bready) && int'(wait_q) <= MAX_WAIT) begin
        wait_q <= wait_q + 1'b1;
      end
    end

    formal_record_not_overwritten :
    assert property (@(posedge clk) disable iff (!rst_n) !allocate || !watch_pending_q)
    else $error("record %0d allocated while still pending", watch);

    formal_b_only_once :
    assert property (@(posedge clk) disable iff (!rst_n) !sent || watch_pending_q)
    else $error("B for record %0d, which has no allocation", watch);

    formal_b_after_every_line :
    assert property (@(posedge clk) disable iff (!rst_n) !sent || retired_q == lines_q)
    else $error("B for record %0d after %0d of %0d lines", watch, retired_q, lines_q);

    formal_b_in_id_order :
    assert property (@(posedge clk) disable iff (!rst_n) !sent || older_q == '0)
    else $error("B for record %0d before an older burst of ID %0d", watch, watch_id_q);

    formal_b_payload :
    assert property (@(posedge clk) disable iff (!rst_n)
        !sent || (s_axi_bid == watch_id_q && s_axi_bresp == AXI_RESP_W'(resp_q)))
    else $error("B for record %0d has ID %0d response %0d", watch, s_axi_bid, s_axi_bresp);

    formal_b_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n) int'(wait_q) <= MAX_WAIT)
    else $error("B for record %0d held for %0d cycles", watch, wait_q);
  end

endmodule
