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
    input logic                   trk_ing_free_valid,
    input logic [    INDEX_W-1:0] trk_ing_free_index,
    input logic                   ing_all_take_valid_c0,
    input logic [    INDEX_W-1:0] ing_all_take_index_c0,
    input logic                   line_c1_valid,
    input logic [    INDEX_W-1:0] line_c1_index,
    input logic                   ing_dbuf_write_valid_c1,
    input logic [    INDEX_W-1:0] ing_dbuf_write_index_c1
);

  localparam int BeatsW = AXI_LEN_W + 4;  // beats owed by up to four queued bursts

  logic aw_handshake;
  logic w_handshake;
  logic armed_q;
  logic aw_stalled_q;
  logic w_stalled_q;
  logic b_stalled_q;
  logic take_valid_q;
  logic [INDEX_W-1:0] take_index_q;
  logic [AXI_ID_W + ADDR_W + AXI_LEN_W + AXI_SIZE_W + AXI_BURST_W + AXI_CACHE_W + AXI_PROT_W
      + AWUSER_W-1:0] aw_payload;
  logic [$bits(aw_payload)-1:0] aw_payload_q;
  logic [DATA_W+STRB_W-1:0] w_payload_q;
  logic [AXI_ID_W+AXI_RESP_W-1:0] b_payload_q;
  logic [BeatsW-1:0] beats_owed_q;
  logic [BeatsW-1:0] beats_offered;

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
    take_valid_q <= ing_all_take_valid_c0;
    take_index_q <= ing_all_take_index_c0;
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

  w_needs_tracker_entry :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_wready |-> trk_ing_free_valid)
  else $error("WREADY without a free tracker entry");

  // PIPELINE HAND-OFF
  take_is_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_all_take_valid_c0 == w_handshake
      && (!w_handshake || ing_all_take_index_c0 == trk_ing_free_index))
  else $error("C0 take does not match the W handshake");

  line_follows_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q |-> line_c1_valid == take_valid_q
      && (!take_valid_q || line_c1_index == take_index_q))
  else $error("C1 line does not follow the C0 take");

  buffer_write_with_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_dbuf_write_valid_c1 == line_c1_valid
      && (!line_c1_valid || ing_dbuf_write_index_c1 == line_c1_index))
  else $error("data buffer write differs from the C1 line");

endmodule
