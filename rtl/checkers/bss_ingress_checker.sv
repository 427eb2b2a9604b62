// Handshake and acceptance assertions for bss_ingress.
module bss_ingress_checker
  import bss_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   init_done,
    input logic                   s_axi_awvalid,
    input logic                   s_axi_awready,
    input logic [   AXI_ID_W-1:0] s_axi_awid,
    input logic [     ADDR_W-1:0] s_axi_awaddr,
    input logic [  AXI_LEN_W-1:0] s_axi_awlen,
    input logic [ AXI_SIZE_W-1:0] s_axi_awsize,
    input logic [AXI_BURST_W-1:0] s_axi_awburst,
    input logic [AXI_CACHE_W-1:0] s_axi_awcache,
    input logic [ AXI_PROT_W-1:0] s_axi_awprot,
    input logic [   AWUSER_W-1:0] s_axi_awuser,
    input logic                   s_axi_wvalid,
    input logic                   s_axi_wready,
    input logic [     DATA_W-1:0] s_axi_wdata,
    input logic [     STRB_W-1:0] s_axi_wstrb,
    input logic                   s_axi_bvalid,
    input logic                   s_axi_bready,
    input logic [   AXI_ID_W-1:0] s_axi_bid,
    input logic [ AXI_RESP_W-1:0] s_axi_bresp,
    input logic                   arb_ing_hold_empty,
    input logic                   ing_arb_beat_valid,
    input logic [     PAGE_W-1:0] ing_arb_beat_page
);

  localparam int BeatsW = AXI_LEN_W + 4;  // beats owed by up to four queued bursts
  localparam int PageSlots = AW_QUEUE_DEPTH + 1;  // one spare, so an overrun shows
  localparam int SlotCountW = $clog2(PageSlots + 1);

  logic aw_handshake;
  logic w_handshake;
  logic armed_q;
  logic aw_stalled_q;
  logic w_stalled_q;
  logic b_stalled_q;
  logic [AXI_ID_W + ADDR_W + AXI_LEN_W + AXI_SIZE_W + AXI_BURST_W + AXI_CACHE_W + AXI_PROT_W
      + AWUSER_W-1:0] aw_payload;
  logic [$bits(aw_payload)-1:0] aw_payload_q;
  logic [DATA_W+STRB_W-1:0] w_payload_q;
  logic [AXI_ID_W+AXI_RESP_W-1:0] b_payload_q;
  logic [BeatsW-1:0] beats_owed_q;
  logic [BeatsW-1:0] beats_offered;
  logic [PageSlots-1:0][PAGE_W-1:0] burst_page_q;  // bursts owing beats, oldest first
  logic [PageSlots-1:0][AXI_LEN_W-1:0] burst_len_q;
  logic [SlotCountW-1:0] burst_count_q;
  logic [AXI_LEN_W-1:0] head_beat_q;  // beats of the oldest burst already taken
  logic [PAGE_W-1:0] aw_page;
  logic [PAGE_W-1:0] head_page;
  logic [AXI_LEN_W-1:0] head_len;
  logic head_done;

  assign aw_handshake = s_axi_awvalid && s_axi_awready;
  assign w_handshake = s_axi_wvalid && s_axi_wready;
  assign aw_payload = {
    s_axi_awid,
    s_axi_awaddr,
    s_axi_awlen,
    s_axi_awsize,
    s_axi_awburst,
    s_axi_awcache,
    s_axi_awprot,
    s_axi_awuser
  };
  assign beats_offered = beats_owed_q + (aw_handshake ? BeatsW'(s_axi_awlen) + 1'b1 : '0);

  // PREVIOUS CYCLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      beats_owed_q <= '0;
    end else begin
      armed_q <= 1'b1;
      beats_owed_q <= beats_offered - BeatsW'(w_handshake);
    end
  end

  always_ff @(posedge clk) begin
    aw_stalled_q <= s_axi_awvalid && !s_axi_awready;
    w_stalled_q  <= s_axi_wvalid && !s_axi_wready;
    b_stalled_q  <= s_axi_bvalid && !s_axi_bready;
    aw_payload_q <= aw_payload;
    w_payload_q  <= {s_axi_wstrb, s_axi_wdata};
    b_payload_q  <= {s_axi_bid, s_axi_bresp};
  end

  // BURST PAGES
  // The oldest burst owing beats is the one on the AW port while none is
  // held, as the ingress bypass takes it.
  assign aw_page   = s_axi_awaddr[ADDR_W-1:ADDR_W-PAGE_W];
  assign head_page = (burst_count_q == '0) ? aw_page : burst_page_q[0];
  assign head_len  = (burst_count_q == '0) ? s_axi_awlen : burst_len_q[0];
  assign head_done = w_handshake && head_beat_q == head_len;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_count_q <= '0;
      head_beat_q   <= '0;
    end else begin
      burst_count_q <= burst_count_q + SlotCountW'(aw_handshake) - SlotCountW'(head_done);
      if (w_handshake) begin
        head_beat_q <= head_done ? '0 : head_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_done) begin
      for (int slot = 0; slot + 1 < PageSlots; slot++) begin
        burst_page_q[slot] <= burst_page_q[slot+1];
        burst_len_q[slot]  <= burst_len_q[slot+1];
      end
    end
    for (int slot = 0; slot < PageSlots; slot++) begin
      if (aw_handshake && SlotCountW'(slot) + SlotCountW'(head_done) == burst_count_q) begin
        burst_page_q[slot] <= aw_page;
        burst_len_q[slot]  <= s_axi_awlen;
      end
    end
  end

  // UPSTREAM STABILITY
  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q && aw_stalled_q |-> s_axi_awvalid && aw_payload == aw_payload_q)
  else $error("AW changed while waiting for AWREADY");

  w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q && w_stalled_q |-> s_axi_wvalid && {s_axi_wstrb, s_axi_wdata} == w_payload_q)
  else $error("W changed while waiting for WREADY");

  b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q && b_stalled_q |-> s_axi_bvalid && {s_axi_bid, s_axi_bresp} == b_payload_q)
  else $error("B changed while waiting for BREADY");

  // ACCEPTANCE
  no_ready_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> !s_axi_awready && !s_axi_wready && !s_axi_bvalid)
  else $error("ready or B valid before the sweep is done");

  no_w_without_aw :
  assert property (@(posedge clk) disable iff (!rst_n) w_handshake |-> beats_offered != '0)
  else $error("W beat accepted with no AW beat left to fill");

  w_needs_empty_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_wready |-> arb_ing_hold_empty)
  else $error("WREADY while the holding register is full");

  bursts_within_queue :
  assert property (@(posedge clk) disable iff (!rst_n) burst_count_q <= SlotCountW'(AW_QUEUE_DEPTH))
  else $error("more bursts owe beats than the AW queue holds");

  // HAND-OFF TO THE ARBITER
  beat_is_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) ing_arb_beat_valid == w_handshake)
  else $error("beat valid differs from the W handshake");

  beat_in_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_handshake |-> ing_arb_beat_page == head_page)
  else $error("beat address left the 4 KB page of its AWADDR");

endmodule
