// Upstream AXI4 write slave that turns every W beat into one line write.
module bss_ingress
  import bss_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // AXI4 WRITE SLAVE
                 input  logic                   s_axi_awvalid,
                 output logic                   s_axi_awready,
                 input  logic [   AXI_ID_W-1:0] s_axi_awid,
                 input  logic [     ADDR_W-1:0] s_axi_awaddr,
                 input  logic [  AXI_LEN_W-1:0] s_axi_awlen,
                 input  logic [ AXI_SIZE_W-1:0] s_axi_awsize,
                 input  logic [AXI_BURST_W-1:0] s_axi_awburst,
    // AWLOCK is ignored (no exclusive access) and the burst length, not WLAST,
    // ends a burst.
    (* unused *) input  logic                   s_axi_awlock,
    (* unused *) input  logic                   s_axi_wlast,
                 input  logic [AXI_CACHE_W-1:0] s_axi_awcache,
                 input  logic [ AXI_PROT_W-1:0] s_axi_awprot,
                 input  logic [   AWUSER_W-1:0] s_axi_awuser,
                 input  logic                   s_axi_wvalid,
                 output logic                   s_axi_wready,
                 input  logic [     DATA_W-1:0] s_axi_wdata,
                 input  logic [     STRB_W-1:0] s_axi_wstrb,
                 output logic                   s_axi_bvalid,
                 input  logic                   s_axi_bready,
                 output logic [   AXI_ID_W-1:0] s_axi_bid,
                 output logic [ AXI_RESP_W-1:0] s_axi_bresp,

    // ARBITER AND RETIREMENT
    input  logic                arb_ing_hold_empty,
    input  retire_event_t [1:0] trk_ing_retire,
    output logic                ing_arb_beat_valid,
    output beat_t               ing_arb_beat,
    output buffer_word_t        ing_arb_word
);

  // UNIT RESET
  logic rst_unit_n;

  bss_reset_stage u_reset_stage (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_unit_n(rst_unit_n)
  );

  localparam logic [AXI_SIZE_W-1:0] LineSize = AXI_SIZE_W'(LINE_SIZE_CODE);
  localparam int PageOffsetW = PAGE_LINE_W + LINE_OFFSET_W;  // byte offset inside a 4 KB page
  localparam int WrapLenW = 4;  // a WRAP burst has at most 16 beats
  localparam int WrapW = LINE_OFFSET_W + WrapLenW;  // largest wrap container

  typedef struct packed {
    logic [AXI_ID_W-1:0]    id;
    logic [ADDR_W-1:0]      addr;
    logic [AXI_LEN_W-1:0]   len;
    logic [AXI_SIZE_W-1:0]  size;
    logic [AXI_BURST_W-1:0] burst;
    logic [AXI_CACHE_W-1:0] cache;
    logic [AXI_PROT_W-1:0]  prot;
    awuser_t                user;
  } aw_request_t;

  // Offset of the beat after the one at the given offset, inside its page
  function automatic logic [PageOffsetW-1:0] step_offset(
      input logic [AXI_SIZE_W-1:0] size, input logic [AXI_BURST_W-1:0] burst_type,
      input logic [AXI_LEN_W-1:0] len, input logic [PageOffsetW-1:0] offset);
    logic [AXI_SIZE_W-1:0] beat_size;
    logic [PageOffsetW-1:0] step;
    logic [PageOffsetW-1:0] incremented;
    logic [WrapW-1:0] wrap_mask;
    logic wraps;

    beat_size = (size > LineSize) ? LineSize : size;
    step = PageOffsetW'(1'b1) << beat_size;
    incremented = (offset & ~(step - 1'b1)) + step;
    wrap_mask = (WrapW'(len[WrapLenW-1:0]) << beat_size) | WrapW'(step - 1'b1);
    wraps = (burst_type == BURST_WRAP) && (len == AXI_LEN_W'(1'b1) || len == AXI_LEN_W'(2'd3)
        || len == AXI_LEN_W'(3'd7) || len == AXI_LEN_W'(4'd15));

    if (burst_type == BURST_FIXED) begin
      return offset;
    end else if (wraps) begin
      return {
        offset[PageOffsetW-1:WrapW],
        (offset[WrapW-1:0] & ~wrap_mask) | (incremented[WrapW-1:0] & wrap_mask)
      };
    end
    return incremented;
  endfunction

  aw_request_t aw_incoming;
  aw_request_t aw_head;
  // The step reads the size and burst type of each source, not of the chosen one.
  /* verilator lint_off UNUSEDSIGNAL */
  aw_request_t burst;  // burst of the W beat on offer
  /* verilator lint_on UNUSEDSIGNAL */
  logic aw_queue_valid;
  logic aw_queue_ready;
  logic aw_handshake;
  logic aw_push;
  logic aw_pop;
  logic burst_available;

  logic w_handshake;
  logic first_beat;
  logic last_beat;
  logic [AXI_LEN_W-1:0] beat_count_q;  // beats of the head burst already taken
  logic [RECORD_W-1:0] burst_record_q;
  logic [LINE_ADDR_W-1:0] beat_line_addr;
  logic [RECORD_W-1:0] beat_record;

  // NEXT BEAT ADDRESS
  logic [PageOffsetW-1:0] beat_offset_q;  // page offset of the next beat
  logic [PAGE_LINE_W-1:0] beat_page_line;
  logic [PageOffsetW-1:0] head_next_offset;
  logic [PageOffsetW-1:0] port_next_offset;
  logic [PageOffsetW-1:0] next_offset;

  logic record_free_valid;
  logic [RECORD_W-1:0] record_free_index;
  logic record_alloc;
  retire_event_t [1:0] port_retire;  // retirements of this port only

  // AW QUEUE
  // The W channel works on the queue head, or on the AW port itself while the
  // queue is empty. A single-beat burst taken that way never enters the queue.
  assign aw_incoming = '{
          id: s_axi_awid,
          addr: s_axi_awaddr,
          len: s_axi_awlen,
          size: s_axi_awsize,
          burst: s_axi_awburst,
          cache: s_axi_awcache,
          prot: s_axi_awprot,
          user: awuser_t'(s_axi_awuser)
      };

  assign s_axi_awready = init_done && aw_queue_ready;
  assign aw_handshake = s_axi_awvalid && s_axi_awready;
  assign burst = aw_queue_valid ? aw_head : aw_incoming;
  assign burst_available = aw_queue_valid || aw_handshake;
  assign aw_push = aw_handshake && !(!aw_queue_valid && w_handshake && last_beat);
  assign aw_pop = aw_queue_valid && w_handshake && last_beat;

  // The queue's own checker bounds its count, which nothing here reads.
  /* verilator lint_off PINCONNECTEMPTY */
  bss_fifo #(
      .WIDTH($bits(aw_request_t)),
      .DEPTH(AW_QUEUE_DEPTH)
  ) u_aw_queue (
      .clk      (clk),
      .rst_n    (rst_unit_n),
      .in_valid (aw_push),
      .in_ready (aw_queue_ready),
      .in_data  (aw_incoming),
      .out_valid(aw_queue_valid),
      .out_ready(aw_pop),
      .out_data (aw_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // W ACCEPTANCE
  assign first_beat = (beat_count_q == '0);
  assign last_beat = (beat_count_q == burst.len);
  assign s_axi_wready = init_done && burst_available && arb_ing_hold_empty
      && (!first_beat || record_free_valid);
  assign w_handshake = s_axi_wvalid && s_axi_wready;
  assign record_alloc = w_handshake && first_beat;

  // BEAT ADDRESS
  // Only the page offset steps. The page bits of every beat are those of
  // AWADDR, so an INCR burst that would cross its page wraps to the start of
  // the same page.
  assign beat_page_line = first_beat ? burst.addr[PageOffsetW-1:LINE_OFFSET_W]
      : beat_offset_q[PageOffsetW-1:LINE_OFFSET_W];
  assign beat_line_addr = {burst.addr[ADDR_W-1:PageOffsetW], beat_page_line};
  assign beat_record = first_beat ? record_free_index : burst_record_q;

  // The step is worked out for the queue head and for the AW port apart, and
  // the queue's valid only picks the result, because it selects the whole
  // burst and reaches the adder late through its buffer tree. While the queue
  // is empty the beat on offer is the first of the burst on the AW port.
  assign head_next_offset = step_offset(
      aw_head.size,
      aw_head.burst,
      aw_head.len,
      first_beat ? aw_head.addr[PageOffsetW-1:0] : beat_offset_q
  );
  assign port_next_offset = step_offset(
      s_axi_awsize, s_axi_awburst, s_axi_awlen, s_axi_awaddr[PageOffsetW-1:0]
  );
  assign next_offset = aw_queue_valid ? head_next_offset : port_next_offset;

  // HEAD BURST STATE
  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      beat_count_q <= '0;
    end else if (w_handshake) begin
      beat_count_q <= last_beat ? '0 : beat_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      burst_record_q <= '0;
    end else if (record_alloc) begin
      burst_record_q <= record_free_index;
    end
  end

  always_ff @(posedge clk) begin
    if (w_handshake && !last_beat) begin
      beat_offset_q <= next_offset;
    end
  end

  // BEAT TO THE ARBITER
  assign ing_arb_beat_valid = w_handshake;
  assign ing_arb_beat = '{
          record: beat_record,
          line_addr: beat_line_addr,
          awid: burst.id,
          user: burst.user,
          awprot: burst.prot,
          awcache: burst.cache
      };
  assign ing_arb_word = '{strobe: s_axi_wstrb, data: s_axi_wdata};

  // RETIREMENT FILTER
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      port_retire[i] = trk_ing_retire[i];
      port_retire[i].valid = trk_ing_retire[i].valid && trk_ing_retire[i].port == PORT_W'(PORT);
    end
  end

  // BURST RECORDS AND B RESPONSES
  bss_burst_record u_burst_record (
      .clk           (clk),
      .rst_n         (rst_unit_n),
      .alloc_valid   (record_alloc),
      .alloc_awid    (burst.id),
      .alloc_awlen   (burst.len),
      .free_valid    (record_free_valid),
      .free_index    (record_free_index),
      .trk_ing_retire(port_retire),
      .s_axi_bvalid  (s_axi_bvalid),
      .s_axi_bready  (s_axi_bready),
      .s_axi_bid     (s_axi_bid),
      .s_axi_bresp   (s_axi_bresp)
  );

endmodule
