// Queue, handshake and tracker-contract assertions for bss_read_gate.
module bss_read_gate_checker
  import bss_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                init_done,
    input logic                                s_axi_arvalid,
    input logic                                s_axi_arready,
    input logic [                AXI_ID_W-1:0] s_axi_arid,
    input logic [                  ADDR_W-1:0] s_axi_araddr,
    input logic [               AXI_LEN_W-1:0] s_axi_arlen,
    input logic [              AXI_SIZE_W-1:0] s_axi_arsize,
    input logic [             AXI_BURST_W-1:0] s_axi_arburst,
    input logic                                line_c1_valid,
    input logic [                 INDEX_W-1:0] line_c1_index,
    input logic [             NUM_ENTRIES-1:0] trk_rgt_pending,
    input logic [             NUM_ENTRIES-1:0] trk_rgt_retire,
    input logic                                rgt_mm_ar_valid,
    input logic                                mm_rgt_ar_ready,
    input logic [                AXI_ID_W-1:0] rgt_mm_ar_id,
    input logic [                  ADDR_W-1:0] rgt_mm_ar_addr,
    input logic [               AXI_LEN_W-1:0] rgt_mm_ar_len,
    input logic [              AXI_SIZE_W-1:0] rgt_mm_ar_size,
    input logic [             AXI_BURST_W-1:0] rgt_mm_ar_burst,
    input logic [$clog2(AR_QUEUE_DEPTH+1)-1:0] count,
    input logic [             NUM_ENTRIES-1:0] head_wait,
    input logic                                head_armed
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
      rgt_mm_ar_valid |-> head_armed && head_wait == '0)
  else $error("AR sent while it still waits for a write");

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
