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

  localparam logic [AXI_SIZE_W-1:0] LineSize = AXI_SIZE_W'(LINE_SIZE_CODE);
  localparam int StepW = LINE_OFFSET_W + 1;  // low bits that one beat can carry out of
  localparam int UpperW = ADDR_W - StepW;
  localparam int WrapLenW = 4;  // a WRAP burst has at most 16 beats
  localparam int WrapW = LINE_OFFSET_W + WrapLenW;  // largest wrap container
  localparam int WrapUpperW = WrapW - StepW;  // upper bits inside a wrap container

  // Plus one with a prefix AND for the carry, so the depth grows with the log
  // of the width rather than the width.
  function automatic logic [UpperW-1:0] plus_one(input logic [UpperW-1:0] value);
    logic [UpperW-1:0] ones;  // ones[i] when value[i:0] are all ones
    ones = value;
    for (int span = 1; span < UpperW; span = span * 2) begin
      for (int i = UpperW - 1; i >= span; i--) begin
        ones[i] = ones[i] & ones[i-span];
      end
    end
    return value ^ {ones[UpperW-2:0], 1'b1};
  endfunction

  typedef struct packed {
    logic [AXI_ID_W-1:0]    id;
    logic [ADDR_W-1:0]      addr;
    logic [AXI_LEN_W-1:0]   len;
    logic [AXI_SIZE_W-1:0]  size;
    logic [AXI_BURST_W-1:0] burst;
    logic [AXI_CACHE_W-1:0] cache;
    logic [AXI_PROT_W-1:0]  prot;
    awuser_t                user;
    logic [UpperW-1:0]      upper_plus;  // upper address bits plus one
  } aw_request_t;

  aw_request_t aw_incoming;
  aw_request_t aw_head;
  aw_request_t burst;  // burst of the W beat on offer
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
  logic [ADDR_W-1:0] beat_addr;
  logic [RECORD_W-1:0] beat_record;

  // NEXT BEAT ADDRESS
  logic [StepW-1:0] beat_low_q;  // low bits of the next beat
  logic [UpperW-1:0] beat_upper_q;  // upper bits of the last beat
  logic [UpperW-1:0] beat_upper_plus_q;  // the same plus one
  logic beat_carry_q;  // the next beat carries into the upper bits
  logic beat_incr_q;  // the carry reaches every upper bit
  logic [WrapUpperW-1:0] beat_wrap_mask_q;  // else only these, inside the wrap container
  logic [UpperW-1:0] beat_upper;
  logic [StepW-1:0] next_low;
  logic next_carry;
  logic next_incr;
  logic [WrapUpperW-1:0] next_wrap_mask;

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
          user: awuser_t'(s_axi_awuser),
          upper_plus: plus_one(s_axi_awaddr[ADDR_W-1:StepW])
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
      .rst_n    (rst_n),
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
  // The next beat's low bits are added up in the beat cycle, but its carry
  // into the upper bits is applied in the next one, by a choice between the
  // upper bits and their registered increment. The increment of a first beat
  // is made from the AW pins and kept in the AW queue with its burst, so no
  // adder sits behind the AW size pins or the queue read.
  always_comb begin
    logic [UpperW-1:0] taken;
    taken = beat_incr_q ? beat_upper_plus_q
        : {beat_upper_q[UpperW-1:WrapUpperW],
           (beat_upper_q[WrapUpperW-1:0] & ~beat_wrap_mask_q)
           | (beat_upper_plus_q[WrapUpperW-1:0] & beat_wrap_mask_q)};
    beat_upper = beat_carry_q ? taken : beat_upper_q;
  end

  assign beat_addr   = first_beat ? burst.addr : {beat_upper, beat_low_q};
  assign beat_record = first_beat ? record_free_index : burst_record_q;

  always_comb begin
    logic [AXI_SIZE_W-1:0] size;
    logic [StepW-1:0] step;
    logic [StepW-1:0] aligned;
    logic [StepW:0] low_sum;
    logic [WrapW-1:0] wrap_mask;
    logic wraps;

    size = (burst.size > LineSize) ? LineSize : burst.size;
    step = StepW'(1'b1) << size;
    aligned = beat_addr[StepW-1:0] & ~(step - 1'b1);
    low_sum = {1'b0, aligned} + {1'b0, step};
    wrap_mask = (WrapW'(burst.len[WrapLenW-1:0]) << size) | WrapW'(step - 1'b1);
    wraps = (burst.burst == BURST_WRAP) && (burst.len == AXI_LEN_W'(1'b1)
        || burst.len == AXI_LEN_W'(2'd3) || burst.len == AXI_LEN_W'(3'd7)
        || burst.len == AXI_LEN_W'(4'd15));

    next_wrap_mask = wrap_mask[WrapW-1:StepW];
    if (burst.burst == BURST_FIXED) begin
      next_low   = beat_addr[StepW-1:0];
      next_carry = 1'b0;
      next_incr  = 1'b0;
    end else if (wraps) begin
      next_low = (beat_addr[StepW-1:0] & ~wrap_mask[StepW-1:0])
          | (low_sum[StepW-1:0] & wrap_mask[StepW-1:0]);
      next_carry = low_sum[StepW];
      next_incr = 1'b0;
    end else begin
      next_low   = low_sum[StepW-1:0];
      next_carry = low_sum[StepW];
      next_incr  = 1'b1;
    end
  end

  // HEAD BURST STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q <= '0;
    end else if (w_handshake) begin
      beat_count_q <= last_beat ? '0 : beat_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_record_q <= '0;
    end else if (record_alloc) begin
      burst_record_q <= record_free_index;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_carry_q <= 1'b0;
      beat_incr_q <= 1'b0;
      beat_wrap_mask_q <= '0;
    end else if (w_handshake && !last_beat) begin
      beat_carry_q <= next_carry;
      beat_incr_q <= next_incr;
      beat_wrap_mask_q <= next_wrap_mask;
    end
  end

  always_ff @(posedge clk) begin
    if (w_handshake && !last_beat) begin
      beat_low_q <= next_low;
      beat_upper_q <= beat_addr[ADDR_W-1:StepW];
      beat_upper_plus_q <= first_beat ? burst.upper_plus : plus_one(beat_upper);
    end
  end

  // BEAT TO THE ARBITER
  assign ing_arb_beat_valid = w_handshake;
  assign ing_arb_beat = '{
          record: beat_record,
          line_addr: beat_addr[ADDR_W-1:LINE_OFFSET_W],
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
      .rst_n         (rst_n),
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
