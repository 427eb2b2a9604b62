// Queue, handshake, read hint and tracker-contract assertions for bss_read_gate.
module bss_read_gate_checker
  import bss_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic                                                          clk,
    input logic                                                          rst_n,
    input logic                                                          init_done,
    input logic                                                          s_axi_arvalid,
    input logic                                                          s_axi_arready,
    input logic          [                AXI_ID_W-1:0]                  s_axi_arid,
    input logic          [                  ADDR_W-1:0]                  s_axi_araddr,
    input logic          [               AXI_LEN_W-1:0]                  s_axi_arlen,
    input logic          [              AXI_SIZE_W-1:0]                  s_axi_arsize,
    input logic          [             AXI_BURST_W-1:0]                  s_axi_arburst,
    input logic          [               NUM_PORTS-1:0]                  ing_rgt_take_held,
    input logic          [                 INDEX_W-1:0]                  ing_all_take_index_c0,
    input logic          [               NUM_PORTS-1:0]                  ing_rgt_held_valid,
    input logic                                                          line_c1_valid,
    input logic          [                 INDEX_W-1:0]                  line_c1_index,
    input logic          [             NUM_ENTRIES-1:0]                  trk_rgt_pending,
    input logic          [             NUM_ENTRIES-1:0]                  trk_rgt_retire,
    input logic                                                          rgt_mm_ar_valid,
    input logic                                                          mm_rgt_ar_ready,
    input logic          [                AXI_ID_W-1:0]                  rgt_mm_ar_id,
    input logic          [                  ADDR_W-1:0]                  rgt_mm_ar_addr,
    input logic          [               AXI_LEN_W-1:0]                  rgt_mm_ar_len,
    input logic          [              AXI_SIZE_W-1:0]                  rgt_mm_ar_size,
    input logic          [             AXI_BURST_W-1:0]                  rgt_mm_ar_burst,
    input logic          [$clog2(AR_QUEUE_DEPTH+1)-1:0]                  count,
    input logic          [             NUM_ENTRIES-1:0]                  head_wait,
    input logic          [               NUM_PORTS-1:0]                  head_hold,
    input logic                                                          head_armed,
    input logic          [          AR_QUEUE_DEPTH-1:0]                  slot_armed,
    input logic          [          AR_QUEUE_DEPTH-1:0][NUM_ENTRIES-1:0] slot_wait,
    input logic          [          AR_QUEUE_DEPTH-1:0][  NUM_PORTS-1:0] slot_hold,
    input logic                                                          rgs_rgt_read_hint,
    input logic                                                          rcf_rgt_active_bank,
    input logic          [          NUM_PARTITIONS-1:0]                  rcf_rgt_shrink,
    input logic                                                          rgt_ing_read_valid,
    input read_request_t                                                 rgt_ing_read,
    input logic                                                          ing_rgt_read_take,
    input logic                                                          decision_valid,
    input logic          [                  PORT_W-1:0]                  decision_port,
    input logic          [               AR_SLOT_W-1:0]                  decision_slot,
    input logic                                                          decision_epoch,
    input logic          [          AR_QUEUE_DEPTH-1:0]                  rgt_hgd_watch,
    input hint_t                                                         rgt_mm_ar_hint
);

  localparam int ArW = AXI_ID_W + ADDR_W + AXI_LEN_W + AXI_SIZE_W + AXI_BURST_W;
  localparam int CountW = $clog2(AR_QUEUE_DEPTH + 1);
  localparam logic [CountW-1:0] FullCount = CountW'(AR_QUEUE_DEPTH);
  localparam int SlotW = $clog2(AR_QUEUE_DEPTH);
  localparam logic [PORT_W-1:0] PortNumber = PORT_W'(PORT);
  localparam logic [SlotW-1:0] LastSlot = SlotW'(AR_QUEUE_DEPTH - 1);

  logic armed_q;
  logic ar_stalled_q;
  logic mm_stalled_q;
  logic [ArW-1:0] ar_payload_q;
  logic [ArW-1:0] mm_payload_q;
  logic c1_valid_q;
  logic [INDEX_W-1:0] c1_index_q;
  logic [NUM_ENTRIES-1:0] retire_q;
  logic [AR_QUEUE_DEPTH-1:0][NUM_PORTS-1:0] hold_moved_q;
  logic [AR_QUEUE_DEPTH-1:0][NUM_PORTS-1:0] hold_kept_q;
  logic [INDEX_W-1:0] take_index_q;
  logic [ArW-1:0] ar_payload;
  logic [ArW-1:0] mm_payload;

  // SHADOW QUEUE
  // Entries are filled in turn from entry 0 after reset, so the shadow
  // follows the gate's own entry numbers without reading its pointers.
  logic [SlotW-1:0] fill_slot_q;
  logic [SlotW-1:0] leave_slot_q;
  logic [AR_QUEUE_DEPTH-1:0] shadow_valid_q;
  logic [AR_QUEUE_DEPTH-1:0] shadow_eligible_q;
  logic [AR_QUEUE_DEPTH-1:0] shadow_sent_q;
  logic [AR_QUEUE_DEPTH-1:0] shadow_decided_q;
  logic [AR_QUEUE_DEPTH-1:0] shadow_epoch_q;
  logic [AR_QUEUE_DEPTH-1:0][ArW-1:0] shadow_payload_q;
  logic offer_stalled_q;
  read_request_t offer_q;
  logic ar_handshake;
  logic mm_handshake;
  logic decision_here;
  logic [AR_SLOT_W-1:0] offer_slot;
  logic [AR_QUEUE_DEPTH-1:0] offer_older;  // unsent eligible entries ahead of the offer

  assign ar_payload = {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst};
  assign mm_payload = {
    rgt_mm_ar_id, rgt_mm_ar_addr, rgt_mm_ar_len, rgt_mm_ar_size, rgt_mm_ar_burst
  };

  // PREVIOUS CYCLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else begin
      armed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    ar_stalled_q <= s_axi_arvalid && !s_axi_arready;
    mm_stalled_q <= rgt_mm_ar_valid && !mm_rgt_ar_ready;
    ar_payload_q <= ar_payload;
    mm_payload_q <= mm_payload;
    c1_valid_q <= line_c1_valid;
    c1_index_q <= line_c1_index;
    retire_q <= trk_rgt_retire;
    take_index_q <= ing_all_take_index_c0;
    for (int slot = 0; slot < AR_QUEUE_DEPTH; slot++) begin
      hold_moved_q[slot] <= slot_armed[slot] ? (slot_hold[slot] & ing_rgt_take_held) : '0;
      hold_kept_q[slot]  <= slot_armed[slot] ? (slot_hold[slot] & ~ing_rgt_take_held) : '0;
    end
  end

  assign ar_handshake = s_axi_arvalid && s_axi_arready;
  assign mm_handshake = rgt_mm_ar_valid && mm_rgt_ar_ready;
  assign decision_here = decision_valid && (decision_port == PortNumber);
  assign offer_slot = rgt_ing_read.slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_slot_q <= '0;
      leave_slot_q <= '0;
      shadow_valid_q <= '0;
      shadow_eligible_q <= '0;
      shadow_sent_q <= '0;
      shadow_decided_q <= '0;
      shadow_epoch_q <= '0;
      offer_stalled_q <= 1'b0;
    end else begin
      if (ar_handshake) begin
        fill_slot_q <= (fill_slot_q == LastSlot) ? '0 : fill_slot_q + 1'b1;
        shadow_valid_q[fill_slot_q] <= 1'b1;
        shadow_eligible_q[fill_slot_q] <= rgs_rgt_read_hint;
        shadow_sent_q[fill_slot_q] <= 1'b0;
        shadow_decided_q[fill_slot_q] <= 1'b0;
      end
      if (mm_handshake) begin
        leave_slot_q <= (leave_slot_q == LastSlot) ? '0 : leave_slot_q + 1'b1;
        shadow_valid_q[leave_slot_q] <= 1'b0;
      end
      if (ing_rgt_read_take) begin
        shadow_sent_q[offer_slot] <= 1'b1;
      end
      if (decision_here) begin
        shadow_decided_q[decision_slot] <= 1'b1;
        shadow_epoch_q[decision_slot]   <= decision_epoch;
      end
      offer_stalled_q <= rgt_ing_read_valid && !ing_rgt_read_take;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_handshake) begin
      shadow_payload_q[fill_slot_q] <= ar_payload;
    end
    offer_q <= rgt_ing_read;
  end

  // Entries from the oldest up to the offered one, the offer excluded
  always_comb begin
    logic ahead;

    ahead = 1'b1;
    for (int step = 0; step < AR_QUEUE_DEPTH; step++) begin
      int unsigned position;

      position = int'(leave_slot_q) + step;
      if (position >= AR_QUEUE_DEPTH) begin
        position -= AR_QUEUE_DEPTH;
      end
      if (position == int'(offer_slot)) begin
        ahead = 1'b0;
      end
      offer_older[position] = ahead && shadow_valid_q[position] && shadow_eligible_q[position]
          && !shadow_sent_q[position];
    end
  end

  // QUEUE
  queue_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n)
      count <= FullCount && (!s_axi_arready || count < FullCount))
  else $error("AR queue count %0d with ARREADY %0b", count, s_axi_arready);

  no_ready_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !s_axi_arready)
  else $error("ARREADY before the sweep is done");

  issue_only_when_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      rgt_mm_ar_valid |-> head_armed && head_wait == '0 && head_hold == '0)
  else $error("AR sent while it still waits for a write");

  // AR ORDER AND DECISIONS
  ar_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rgt_mm_ar_valid |-> shadow_valid_q[leave_slot_q] && mm_payload == shadow_payload_q[leave_slot_q])
  else $error("AR sent out of order, expected entry %0d", leave_slot_q);

  eligible_leaves_decided :
  assert property (@(posedge clk) disable iff (!rst_n)
      rgt_mm_ar_valid && shadow_eligible_q[leave_slot_q] |-> shadow_decided_q[leave_slot_q])
  else $error("eligible AR of entry %0d sent before its decision", leave_slot_q);

  plain_leaves_without_hint :
  assert property (@(posedge clk) disable iff (!rst_n)
      rgt_mm_ar_valid && !shadow_eligible_q[leave_slot_q] |-> rgt_mm_ar_hint == '0)
  else $error("AR of entry %0d sent with a hint it was never given", leave_slot_q);

  decision_for_sent_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      decision_here |-> shadow_valid_q[decision_slot] && shadow_eligible_q[decision_slot]
      && shadow_sent_q[decision_slot] && !shadow_decided_q[decision_slot])
  else $error("decision for entry %0d, which does not wait for one", decision_slot);

  // OFFER TO C0
  offer_once_per_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      rgt_ing_read_valid |-> shadow_valid_q[offer_slot] && shadow_eligible_q[offer_slot]
      && !shadow_sent_q[offer_slot])
  else $error("entry %0d offered when it is not waiting to enter C0", offer_slot);

  offer_in_ar_order :
  assert property (@(posedge clk) disable iff (!rst_n) rgt_ing_read_valid |-> offer_older == '0)
  else $error("entry %0d offered ahead of older entries %b", offer_slot, offer_older);

  offer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q && offer_stalled_q |-> rgt_ing_read_valid && rgt_ing_read == offer_q)
  else $error("offer to C0 changed before it was taken");

  take_only_offered :
  assert property (@(posedge clk) disable iff (!rst_n) ing_rgt_read_take |-> rgt_ing_read_valid)
  else $error("C0 took an AR that was not offered");

  // SHRINK CLEAR
  no_hint_of_shrinking_old_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      rgt_mm_ar_valid && rgt_mm_ar_hint.valid |-> !rcf_rgt_shrink[rgt_mm_ar_hint.partition]
      || shadow_epoch_q[leave_slot_q] == rcf_rgt_active_bank)
  else
    $error("AR sent with an old-epoch hint of shrinking partition %0d", rgt_mm_ar_hint.partition);

  // HINT GUARD WATCH
  for (genvar slot = 0; slot < AR_QUEUE_DEPTH; slot++) begin : g_watch
    watch_only_eligible :
    assert property (@(posedge clk) disable iff (!rst_n)
        rgt_hgd_watch[slot] |-> shadow_valid_q[slot] && shadow_eligible_q[slot])
    else $error("entry %0d watched without an eligible AR", slot);

    watch_while_undecided :
    assert property (@(posedge clk) disable iff (!rst_n)
        shadow_valid_q[slot] && shadow_eligible_q[slot] && !shadow_decided_q[slot]
        |-> rgt_hgd_watch[slot])
    else $error("entry %0d waits for its decision unwatched", slot);
  end

  // HOLDING REGISTER BITS
  // A slot's bit of a holding register stays until the held line enters C0,
  // and then the wait moves to the line's take index.
  for (genvar slot = 0; slot < AR_QUEUE_DEPTH; slot++) begin : g_slot
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      hold_names_held_line :
      assert property (@(posedge clk) disable iff (!rst_n)
          slot_armed[slot] && slot_hold[slot][p] |-> ing_rgt_held_valid[p])
      else $error("slot %0d waits on port %0d's empty holding register", slot, p);

      hold_moves_at_entry :
      assert property (@(posedge clk) disable iff (!rst_n)
          armed_q && hold_moved_q[slot][p] |-> !slot_hold[slot][p]
          && slot_wait[slot][take_index_q])
      else $error("slot %0d did not move port %0d's wait to entry %0d", slot, p, take_index_q);

      hold_kept_until_entry :
      assert property (@(posedge clk) disable iff (!rst_n)
          armed_q && hold_kept_q[slot][p] |-> slot_hold[slot][p])
      else $error("slot %0d dropped port %0d's wait before the held line entered C0", slot, p);
    end
  end

  // INGRESS CONTRACT
  take_from_held_register :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      ing_rgt_take_held
  ) && (ing_rgt_take_held & ~ing_rgt_held_valid) == '0)
  else $error("held take %b with holding registers %b", ing_rgt_take_held, ing_rgt_held_valid);

  // HANDSHAKES
  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q && ar_stalled_q |-> s_axi_arvalid && ar_payload == ar_payload_q)
  else $error("AR changed while waiting for ARREADY");

  mm_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q && mm_stalled_q |-> rgt_mm_ar_valid && mm_payload == mm_payload_q)
  else $error("AR to memory changed while waiting for ready");

  // TRACKER CONTRACT
  // The wait vector relies on a line being pending from C2 and on pending
  // falling after the retire pulse.
  pending_from_c2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q && c1_valid_q |-> trk_rgt_pending[c1_index_q])
  else $error("entry %0d not pending in C2", c1_index_q);

  pending_ends_at_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q |-> (retire_q & trk_rgt_pending) == '0)
  else $error("entry still pending after its retire pulse");

endmodule
