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
    input logic          [  RECORD_W-1:0] b_record,

    // DESIGN STATE
    input logic free_valid,
    input logic [RECORDS-1:0] record_pending,
    input logic [RECORDS-1:0] record_waiting,
    input logic [RECORDS-1:0] record_done,
    input logic [RECORDS-1:0] record_tail,
    input logic [RECORDS-1:0] record_blocked,
    input logic [RECORDS-1:0][RECORD_W-1:0] record_pred,
    input logic [RECORDS-1:0][AXI_ID_W-1:0] record_awid,
    input logic [RECORDS-1:0][BEAT_COUNT_W-1:0] record_lines_left,
    input logic [RECORDS-1:0][AXI_RESP_W-1:0] record_resp,
    input logic setup_valid,
    input logic [RECORD_W-1:0] setup_record,
    input logic [AXI_ID_W-1:0] setup_awid,
    input logic [AXI_LEN_W-1:0] setup_awlen,
    input logic next_valid,
    input logic [RECORD_W-1:0] next_index,
    input logic [RECORDS-1:0] next_one_hot,
    input logic skid_full,
    input logic [RECORD_W+AXI_ID_W+AXI_RESP_W-1:0] skid_entry
);

  localparam int Lanes = WATCH_ALL ? RECORDS : 1;
  localparam int WaitW = $clog2(MAX_WAIT + 2);
  localparam int IndexW = $clog2(RECORDS);
  localparam int Slots = 3;  // B output, skid entry, pick register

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

  // AGE ORDER
  // A pending record's rank counts the pending records allocated before it.
  // A B handshake moves the younger ones down by one.
  logic [RECORDS-1:0][IndexW-1:0] rank_q;
  logic [IndexW-1:0] live_count;  // pending records that stay, at most RECORDS-1 at an allocation
  logic [IndexW:0] pending_count;

  always_comb begin
    live_count = '0;
    pending_count = '0;
    for (int r = 0; r < RECORDS; r++) begin
      live_count += IndexW'(pending_q[r] && !b_done[r]);
      pending_count += (IndexW + 1)'(pending_q[r]);
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < RECORDS; r++) begin
      if (b_handshake && rank_q[b_record[IndexW-1:0]] < rank_q[r]) begin
        rank_q[r] <= rank_q[r] - 1'b1;
      end
    end
    if (alloc_valid) begin
      rank_q[free_index[IndexW-1:0]] <= live_count;
    end
  end

  function automatic logic older(input int s, input int r);
    return rank_q[s] < rank_q[r];
  endfunction

  // B SLOTS
  // A picked record waits in the pick register, the skid entry or the B
  // output. Slot 0 is the output and goes first.
  logic [Slots-1:0] slot_valid;
  logic [Slots-1:0][RECORD_W-1:0] slot_record;
  logic [Slots-1:0][AXI_ID_W-1:0] slot_id;
  logic [Slots-1:0][AXI_RESP_W-1:0] slot_resp;
  logic [RECORDS-1:0] in_slot;
  logic [RECORDS-1:0][1:0] slot_of;

  assign slot_valid = {next_valid, skid_full, s_axi_bvalid};
  assign slot_record = {next_index, skid_entry[AXI_ID_W+AXI_RESP_W+:RECORD_W], b_record};
  assign slot_id = {
    record_awid[next_index[IndexW-1:0]], skid_entry[AXI_RESP_W+:AXI_ID_W], s_axi_bid
  };
  assign slot_resp = {record_resp[next_index[IndexW-1:0]], skid_entry[AXI_RESP_W-1:0], s_axi_bresp};

  always_comb begin
    for (int r = 0; r < RECORDS; r++) begin
      in_slot[r] = 1'b0;
      slot_of[r] = 2'd3;
      for (int slot = Slots - 1; slot >= 0; slot--) begin
        if (slot_valid[slot] && slot_record[slot] == RECORD_W'($unsigned(r))) begin
          in_slot[r] = 1'b1;
          slot_of[r] = 2'(slot);
        end
      end
    end
  end

  // INVARIANTS
  // The state of the records, the pick and the B slots agrees with the
  // allocations and acceptances seen at the pins. These carry the induction
  // of the properties below. The pairwise checks take every record in the
  // proof, and one record a cycle, in turn, in simulation.
  logic [IndexW-1:0] sweep_q;
  logic setup_wrong;
  logic free_wrong;
  logic record_wrong;
  logic slot_wrong;
  logic tail_wrong;
  logic same;  // both pending with one ID
  logic younger_same_id;
  logic between;  // same ID, younger than the predecessor and older than the record
  logic age_wrong;
  logic order_wrong;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q <= '0;
    end else begin
      sweep_q <= sweep_q + 1'b1;
    end
  end

  always_comb begin
    setup_wrong = setup_valid && (int'(setup_record) >= RECORDS
        || record_pending[setup_record[IndexW-1:0]]
        || setup_awid != awid_q[setup_record[IndexW-1:0]]);
    free_wrong = free_valid && (int'(free_index) >= RECORDS || pending_q[free_index[IndexW-1:0]]);
    record_wrong = 1'b0;
    for (int r = 0; r < RECORDS; r++) begin
      setup_wrong |= pending_q[r]
          != (record_pending[r] || (setup_valid && setup_record == RECORD_W'($unsigned(
          r
      ))));
      setup_wrong |= setup_valid && record_pending[r] && !older(r, int'(setup_record[IndexW-1:0]));
      record_wrong |= record_waiting[r] && !record_pending[r];
      record_wrong |= record_pending[r] && (record_awid[r] != awid_q[r]
          || record_done[r] != (record_lines_left[r] == '1));
      record_wrong |= record_pending[r] && record_waiting[r] && record_blocked[r]
          && int'(record_pred[r]) >= RECORDS;
    end

    slot_wrong = (skid_full && !s_axi_bvalid)
        || next_one_hot != (next_valid ? RECORDS'(1) << next_index[IndexW-1:0] : '0);
    for (int slot = 0; slot < Slots; slot++) begin
      if (slot_valid[slot]) begin
        slot_wrong |= int'(slot_record[slot]) >= RECORDS;
        slot_wrong |= !record_pending[slot_record[slot][IndexW-1:0]]
            || record_waiting[slot_record[slot][IndexW-1:0]]
            || !record_done[slot_record[slot][IndexW-1:0]];
        slot_wrong |= slot_id[slot] != record_awid[slot_record[slot][IndexW-1:0]]
            || slot_resp[slot] != record_resp[slot_record[slot][IndexW-1:0]];
        for (int other = 0; other < slot; other++) begin
          slot_wrong |= slot_valid[other] && slot_record[other] == slot_record[slot];
        end
      end
    end
    for (int r = 0; r < RECORDS; r++) begin
      slot_wrong |= record_pending[r] && !record_waiting[r] && !in_slot[r];
    end

    tail_wrong = 1'b0;
    same = 1'b0;
    age_wrong = 1'b0;
    order_wrong = 1'b0;
    for (int r = 0; r < RECORDS; r++) begin
      younger_same_id = 1'b0;
      between = 1'b0;
      if (!WATCH_ALL || r == int'(sweep_q)) begin
        for (int s = 0; s < RECORDS; s++) begin
          same = s != r && record_pending[r] && record_pending[s] && awid_q[s] == awid_q[r];
          younger_same_id |= same && older(r, s);
          age_wrong |= s != r && pending_q[r] && pending_q[s] && rank_q[r] == rank_q[s];

          // An older record of the ID goes out first.
          if (same && older(s, r)) begin
            order_wrong |= in_slot[r] && (!in_slot[s] || slot_of[s] >= slot_of[r]);
            order_wrong |= record_waiting[r] && !record_blocked[r] && record_waiting[s];
          end
          between |= same && older(int'(record_pred[r][IndexW-1:0]), s) && older(s, r);
        end
        tail_wrong |= record_pending[r] && record_tail[r] == younger_same_id;
        age_wrong |= pending_q[r] && (IndexW + 1)'(rank_q[r]) >= pending_count;

        // A blocked record waits for the youngest older record of its ID.
        if (record_pending[r] && record_waiting[r] && record_blocked[r]) begin
          order_wrong |= !record_pending[record_pred[r][IndexW-1:0]]
              || !record_waiting[record_pred[r][IndexW-1:0]]
              || awid_q[record_pred[r][IndexW-1:0]] != awid_q[r]
              || !older(int'(record_pred[r][IndexW-1:0]), r) || between;
        end
      end
    end
  end

  formal_setup_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) !setup_wrong)
  else $error("record pending or setup state differs from the allocations");

  formal_free_offer_free :
  assert property (@(posedge clk) disable iff (!rst_n) !free_wrong)
  else $error("free record %0d is pending", free_index);

  formal_record_state :
  assert property (@(posedge clk) disable iff (!rst_n) !record_wrong)
  else $error("record ID, count or link state is inconsistent");

  formal_slots_hold_picked :
  assert property (@(posedge clk) disable iff (!rst_n) !slot_wrong)
  else $error("B slots disagree with the picked records");

  formal_tail_youngest :
  assert property (@(posedge clk) disable iff (!rst_n) !tail_wrong)
  else $error("ID tail flag is not on the youngest pending record of its ID");

  formal_age_total :
  assert property (@(posedge clk) disable iff (!rst_n) !age_wrong)
  else $error("age order of two pending records is not strict");

  formal_order_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !order_wrong)
  else $error("a record may pass an older record of its ID");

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
    logic in_range;
    logic [IndexW-1:0] watch_index;
    logic lane_wrong;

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

    // Lane state against the design and the pin-side records
    assign in_range = int'(watch) < RECORDS;
    assign watch_index = watch[IndexW-1:0];

    always_comb begin
      lane_wrong = !in_range && watch_pending_q;
      if (in_range) begin
        lane_wrong = watch_pending_q != pending_q[watch_index];
        if (watch_pending_q) begin
          lane_wrong |= watch_id_q != awid_q[watch_index];
          for (int s = 0; s < RECORDS; s++) begin
            lane_wrong |= older_q[s] !=
                (pending_q[s] && awid_q[s] == watch_id_q && older(s, int'(watch_index)));
          end
          if (record_pending[watch_index]) begin
            lane_wrong |= record_lines_left[watch_index] != lines_q - retired_q - 1'b1;
            lane_wrong |= record_resp[watch_index] != AXI_RESP_W'(resp_q);
          end else begin
            lane_wrong |= retired_q != '0 || resp_q != RESP_OKAY
                || lines_q != BEAT_COUNT_W'(setup_awlen) + 1'b1;
          end
        end
      end
    end

    formal_lane_consistent :
    assert property (@(posedge clk) disable iff (!rst_n) !lane_wrong)
    else $error("checker state of record %0d differs from the design", watch);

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
