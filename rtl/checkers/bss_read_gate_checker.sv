// Queue, handshake and tracker-contract assertions for bss_read_gate.
module bss_read_gate_checker
  import bss_pkg::*;
(
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 init_done,
    input logic                                                 s_axi_arvalid,
    input logic                                                 s_axi_arready,
    input logic [                AXI_ID_W-1:0]                  s_axi_arid,
    input logic [                  ADDR_W-1:0]                  s_axi_araddr,
    input logic [               AXI_LEN_W-1:0]                  s_axi_arlen,
    input logic [              AXI_SIZE_W-1:0]                  s_axi_arsize,
    input logic [             AXI_BURST_W-1:0]                  s_axi_arburst,
    input logic [               NUM_PORTS-1:0]                  ing_rgt_take_held,
    input logic [                 INDEX_W-1:0]                  ing_all_take_index_c0,
    input logic [               NUM_PORTS-1:0]                  ing_rgt_held_valid,
    input logic                                                 line_c1_valid,
    input logic [                 INDEX_W-1:0]                  line_c1_index,
    input logic [             NUM_ENTRIES-1:0]                  trk_rgt_pending,
    input logic [             NUM_ENTRIES-1:0]                  trk_rgt_retire,
    input logic                                                 rgt_mm_ar_valid,
    input logic                                                 mm_rgt_ar_ready,
    input logic [                AXI_ID_W-1:0]                  rgt_mm_ar_id,
    input logic [                  ADDR_W-1:0]                  rgt_mm_ar_addr,
    input logic [               AXI_LEN_W-1:0]                  rgt_mm_ar_len,
    input logic [              AXI_SIZE_W-1:0]                  rgt_mm_ar_size,
    input logic [             AXI_BURST_W-1:0]                  rgt_mm_ar_burst,
    input logic [$clog2(AR_QUEUE_DEPTH+1)-1:0]                  count,
    input logic [             NUM_ENTRIES-1:0]                  head_wait,
    input logic [               NUM_PORTS-1:0]                  head_hold,
    input logic                                                 head_armed,
    input logic [          AR_QUEUE_DEPTH-1:0]                  slot_armed,
    input logic [          AR_QUEUE_DEPTH-1:0][NUM_ENTRIES-1:0] slot_wait,
    input logic [          AR_QUEUE_DEPTH-1:0][  NUM_PORTS-1:0] slot_hold
);

  localparam int ArW = AXI_ID_W + ADDR_W + AXI_LEN_W + AXI_SIZE_W + AXI_BURST_W;
  localparam int CountW = $clog2(AR_QUEUE_DEPTH + 1);
  localparam logic [CountW-1:0] FullCount = CountW'(AR_QUEUE_DEPTH);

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
