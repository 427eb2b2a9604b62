// Gate-level reset from unknown state, checking that every control output is known.
module tb_reset_from_x;
  timeunit 1ns; timeprecision 1ps;

  import bss_pkg::*;

  localparam int ResetCycles = 8;
  localparam int CheckCycles = 400;
  localparam int ApbWaitLimit = 16;
  localparam logic [APB_ADDR_W-1:0] IdAddress = 'h0000;
  localparam logic [APB_ADDR_W-1:0] StatusAddress = 'h0008;
  localparam logic [APB_DATA_W-1:0] IdValue = 32'h4253_5355;

  logic clk;
  logic rst_n;
  int passed;
  int failed;
  int cycle;  // rising edges since rst_n rose

  // UPSTREAM AXI4
  logic                                  s0_axi_awvalid;
  logic                                  s0_axi_awready;
  logic [AXI_ID_W-1:0]                   s0_axi_awid;
  logic [ADDR_W-1:0]                     s0_axi_awaddr;
  logic [AXI_LEN_W-1:0]                  s0_axi_awlen;
  logic [AXI_SIZE_W-1:0]                 s0_axi_awsize;
  logic [AXI_BURST_W-1:0]                s0_axi_awburst;
  logic                                  s0_axi_awlock;
  logic [AXI_CACHE_W-1:0]                s0_axi_awcache;
  logic [AXI_PROT_W-1:0]                 s0_axi_awprot;
  logic [AWUSER_W-1:0]                   s0_axi_awuser;
  logic                                  s0_axi_wvalid;
  logic                                  s0_axi_wready;
  logic [DATA_W-1:0]                     s0_axi_wdata;
  logic [STRB_W-1:0]                     s0_axi_wstrb;
  logic                                  s0_axi_wlast;
  logic                                  s0_axi_bvalid;
  logic                                  s0_axi_bready;
  logic [AXI_ID_W-1:0]                   s0_axi_bid;
  logic [AXI_RESP_W-1:0]                 s0_axi_bresp;
  logic                                  s0_axi_arvalid;
  logic                                  s0_axi_arready;
  logic [AXI_ID_W-1:0]                   s0_axi_arid;
  logic [ADDR_W-1:0]                     s0_axi_araddr;
  logic [AXI_LEN_W-1:0]                  s0_axi_arlen;
  logic [AXI_SIZE_W-1:0]                 s0_axi_arsize;
  logic [AXI_BURST_W-1:0]                s0_axi_arburst;
  logic                                  s0_axi_arlock;
  logic [AXI_CACHE_W-1:0]                s0_axi_arcache;
  logic [AXI_PROT_W-1:0]                 s0_axi_arprot;
  logic                                  s0_axi_rvalid;
  logic                                  s0_axi_rready;
  logic [AXI_ID_W-1:0]                   s0_axi_rid;
  logic [DATA_W-1:0]                     s0_axi_rdata;
  logic [AXI_RESP_W-1:0]                 s0_axi_rresp;
  logic                                  s0_axi_rlast;
  logic                                  s1_axi_awvalid;
  logic                                  s1_axi_awready;
  logic [AXI_ID_W-1:0]                   s1_axi_awid;
  logic [ADDR_W-1:0]                     s1_axi_awaddr;
  logic [AXI_LEN_W-1:0]                  s1_axi_awlen;
  logic [AXI_SIZE_W-1:0]                 s1_axi_awsize;
  logic [AXI_BURST_W-1:0]                s1_axi_awburst;
  logic                                  s1_axi_awlock;
  logic [AXI_CACHE_W-1:0]                s1_axi_awcache;
  logic [AXI_PROT_W-1:0]                 s1_axi_awprot;
  logic [AWUSER_W-1:0]                   s1_axi_awuser;
  logic                                  s1_axi_wvalid;
  logic                                  s1_axi_wready;
  logic [DATA_W-1:0]                     s1_axi_wdata;
  logic [STRB_W-1:0]                     s1_axi_wstrb;
  logic                                  s1_axi_wlast;
  logic                                  s1_axi_bvalid;
  logic                                  s1_axi_bready;
  logic [AXI_ID_W-1:0]                   s1_axi_bid;
  logic [AXI_RESP_W-1:0]                 s1_axi_bresp;
  logic                                  s1_axi_arvalid;
  logic                                  s1_axi_arready;
  logic [AXI_ID_W-1:0]                   s1_axi_arid;
  logic [ADDR_W-1:0]                     s1_axi_araddr;
  logic [AXI_LEN_W-1:0]                  s1_axi_arlen;
  logic [AXI_SIZE_W-1:0]                 s1_axi_arsize;
  logic [AXI_BURST_W-1:0]                s1_axi_arburst;
  logic                                  s1_axi_arlock;
  logic [AXI_CACHE_W-1:0]                s1_axi_arcache;
  logic [AXI_PROT_W-1:0]                 s1_axi_arprot;
  logic                                  s1_axi_rvalid;
  logic                                  s1_axi_rready;
  logic [AXI_ID_W-1:0]                   s1_axi_rid;
  logic [DATA_W-1:0]                     s1_axi_rdata;
  logic [AXI_RESP_W-1:0]                 s1_axi_rresp;
  logic                                  s1_axi_rlast;

  // SLICE PORTS
  logic [NUM_SLICES-1:0]                  slice_req_valid;
  logic [NUM_SLICES-1:0]                  slice_req_ready;
  logic [NUM_SLICES-1:0][INDEX_W-1:0]     slice_req_tag;
  logic [NUM_SLICES-1:0][LINE_ADDR_W-1:0] slice_req_line_addr;
  logic [NUM_SLICES-1:0][DATA_W-1:0]      slice_req_data;
  logic [NUM_SLICES-1:0][STRB_W-1:0]      slice_req_strobe;
  logic [NUM_SLICES-1:0][PARTITION_W-1:0] slice_req_partition;
  logic [NUM_SLICES-1:0][WAY_W-1:0]       slice_req_way_mask;
  logic [NUM_SLICES-1:0]                  slice_req_restart;
  logic [NUM_SLICES-1:0]                  slice_rsp_valid;
  logic [NUM_SLICES-1:0][INDEX_W-1:0]     slice_rsp_tag;
  logic [NUM_SLICES-1:0]                  slice_rsp_nack;
  logic [NUM_SLICES-1:0]                  slice_credit_valid;
  logic [NUM_SLICES-1:0][PARTITION_W-1:0] slice_credit_partition;

  // MEMORY AXI4
  logic                                  m_axi_awvalid;
  logic                                  m_axi_awready;
  logic [MEM_ID_W-1:0]                   m_axi_awid;
  logic [ADDR_W-1:0]                     m_axi_awaddr;
  logic [AXI_LEN_W-1:0]                  m_axi_awlen;
  logic [AXI_SIZE_W-1:0]                 m_axi_awsize;
  logic [AXI_BURST_W-1:0]                m_axi_awburst;
  logic                                  m_axi_awlock;
  logic [AXI_CACHE_W-1:0]                m_axi_awcache;
  logic [AXI_PROT_W-1:0]                 m_axi_awprot;
  logic                                  m_axi_wvalid;
  logic                                  m_axi_wready;
  logic [DATA_W-1:0]                     m_axi_wdata;
  logic [STRB_W-1:0]                     m_axi_wstrb;
  logic                                  m_axi_wlast;
  logic                                  m_axi_bvalid;
  logic                                  m_axi_bready;
  logic [MEM_ID_W-1:0]                   m_axi_bid;
  logic [AXI_RESP_W-1:0]                 m_axi_bresp;
  logic                                  m_axi_arvalid;
  logic                                  m_axi_arready;
  logic [MEM_ID_W-1:0]                   m_axi_arid;
  logic [ADDR_W-1:0]                     m_axi_araddr;
  logic [AXI_LEN_W-1:0]                  m_axi_arlen;
  logic [AXI_SIZE_W-1:0]                 m_axi_arsize;
  logic [AXI_BURST_W-1:0]                m_axi_arburst;
  logic                                  m_axi_arlock;
  logic [AXI_CACHE_W-1:0]                m_axi_arcache;
  logic [AXI_PROT_W-1:0]                 m_axi_arprot;
  logic                                  m_axi_rvalid;
  logic                                  m_axi_rready;
  logic [MEM_ID_W-1:0]                   m_axi_rid;
  logic [DATA_W-1:0]                     m_axi_rdata;
  logic [AXI_RESP_W-1:0]                 m_axi_rresp;
  logic                                  m_axi_rlast;

  // APB4
  logic                  apb_psel;
  logic                  apb_penable;
  logic                  apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [3:0]            apb_pstrb;
  logic [2:0]            apb_pprot;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic                  apb_pready;
  logic                  apb_pslverr;

  logic irq;

  bss_top u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s0_axi_awvalid         (s0_axi_awvalid),
      .s0_axi_awready         (s0_axi_awready),
      .s0_axi_awid            (s0_axi_awid),
      .s0_axi_awaddr          (s0_axi_awaddr),
      .s0_axi_awlen           (s0_axi_awlen),
      .s0_axi_awsize          (s0_axi_awsize),
      .s0_axi_awburst         (s0_axi_awburst),
      .s0_axi_awlock          (s0_axi_awlock),
      .s0_axi_awcache         (s0_axi_awcache),
      .s0_axi_awprot          (s0_axi_awprot),
      .s0_axi_awuser          (s0_axi_awuser),
      .s0_axi_wvalid          (s0_axi_wvalid),
      .s0_axi_wready          (s0_axi_wready),
      .s0_axi_wdata           (s0_axi_wdata),
      .s0_axi_wstrb           (s0_axi_wstrb),
      .s0_axi_wlast           (s0_axi_wlast),
      .s0_axi_bvalid          (s0_axi_bvalid),
      .s0_axi_bready          (s0_axi_bready),
      .s0_axi_bid             (s0_axi_bid),
      .s0_axi_bresp           (s0_axi_bresp),
      .s0_axi_arvalid         (s0_axi_arvalid),
      .s0_axi_arready         (s0_axi_arready),
      .s0_axi_arid            (s0_axi_arid),
      .s0_axi_araddr          (s0_axi_araddr),
      .s0_axi_arlen           (s0_axi_arlen),
      .s0_axi_arsize          (s0_axi_arsize),
      .s0_axi_arburst         (s0_axi_arburst),
      .s0_axi_arlock          (s0_axi_arlock),
      .s0_axi_arcache         (s0_axi_arcache),
      .s0_axi_arprot          (s0_axi_arprot),
      .s0_axi_rvalid          (s0_axi_rvalid),
      .s0_axi_rready          (s0_axi_rready),
      .s0_axi_rid             (s0_axi_rid),
      .s0_axi_rdata           (s0_axi_rdata),
      .s0_axi_rresp           (s0_axi_rresp),
      .s0_axi_rlast           (s0_axi_rlast),
      .s1_axi_awvalid         (s1_axi_awvalid),
      .s1_axi_awready         (s1_axi_awready),
      .s1_axi_awid            (s1_axi_awid),
      .s1_axi_awaddr          (s1_axi_awaddr),
      .s1_axi_awlen           (s1_axi_awlen),
      .s1_axi_awsize          (s1_axi_awsize),
      .s1_axi_awburst         (s1_axi_awburst),
      .s1_axi_awlock          (s1_axi_awlock),
      .s1_axi_awcache         (s1_axi_awcache),
      .s1_axi_awprot          (s1_axi_awprot),
      .s1_axi_awuser          (s1_axi_awuser),
      .s1_axi_wvalid          (s1_axi_wvalid),
      .s1_axi_wready          (s1_axi_wready),
      .s1_axi_wdata           (s1_axi_wdata),
      .s1_axi_wstrb           (s1_axi_wstrb),
      .s1_axi_wlast           (s1_axi_wlast),
      .s1_axi_bvalid          (s1_axi_bvalid),
      .s1_axi_bready          (s1_axi_bready),
      .s1_axi_bid             (s1_axi_bid),
      .s1_axi_bresp           (s1_axi_bresp),
      .s1_axi_arvalid         (s1_axi_arvalid),
      .s1_axi_arready         (s1_axi_arready),
      .s1_axi_arid            (s1_axi_arid),
      .s1_axi_araddr          (s1_axi_araddr),
      .s1_axi_arlen           (s1_axi_arlen),
      .s1_axi_arsize          (s1_axi_arsize),
      .s1_axi_arburst         (s1_axi_arburst),
      .s1_axi_arlock          (s1_axi_arlock),
      .s1_axi_arcache         (s1_axi_arcache),
      .s1_axi_arprot          (s1_axi_arprot),
      .s1_axi_rvalid          (s1_axi_rvalid),
      .s1_axi_rready          (s1_axi_rready),
      .s1_axi_rid             (s1_axi_rid),
      .s1_axi_rdata           (s1_axi_rdata),
      .s1_axi_rresp           (s1_axi_rresp),
      .s1_axi_rlast           (s1_axi_rlast),
      .slice_req_valid       (slice_req_valid),
      .slice_req_ready       (slice_req_ready),
      .slice_req_tag         (slice_req_tag),
      .slice_req_line_addr   (slice_req_line_addr),
      .slice_req_data        (slice_req_data),
      .slice_req_strobe      (slice_req_strobe),
      .slice_req_partition   (slice_req_partition),
      .slice_req_way_mask    (slice_req_way_mask),
      .slice_req_restart     (slice_req_restart),
      .slice_rsp_valid       (slice_rsp_valid),
      .slice_rsp_tag         (slice_rsp_tag),
      .slice_rsp_nack        (slice_rsp_nack),
      .slice_credit_valid    (slice_credit_valid),
      .slice_credit_partition(slice_credit_partition),
      .m_axi_awvalid         (m_axi_awvalid),
      .m_axi_awready         (m_axi_awready),
      .m_axi_awid            (m_axi_awid),
      .m_axi_awaddr          (m_axi_awaddr),
      .m_axi_awlen           (m_axi_awlen),
      .m_axi_awsize          (m_axi_awsize),
      .m_axi_awburst         (m_axi_awburst),
      .m_axi_awlock          (m_axi_awlock),
      .m_axi_awcache         (m_axi_awcache),
      .m_axi_awprot          (m_axi_awprot),
      .m_axi_wvalid          (m_axi_wvalid),
      .m_axi_wready          (m_axi_wready),
      .m_axi_wdata           (m_axi_wdata),
      .m_axi_wstrb           (m_axi_wstrb),
      .m_axi_wlast           (m_axi_wlast),
      .m_axi_bvalid          (m_axi_bvalid),
      .m_axi_bready          (m_axi_bready),
      .m_axi_bid             (m_axi_bid),
      .m_axi_bresp           (m_axi_bresp),
      .m_axi_arvalid         (m_axi_arvalid),
      .m_axi_arready         (m_axi_arready),
      .m_axi_arid            (m_axi_arid),
      .m_axi_araddr          (m_axi_araddr),
      .m_axi_arlen           (m_axi_arlen),
      .m_axi_arsize          (m_axi_arsize),
      .m_axi_arburst         (m_axi_arburst),
      .m_axi_arlock          (m_axi_arlock),
      .m_axi_arcache         (m_axi_arcache),
      .m_axi_arprot          (m_axi_arprot),
      .m_axi_rvalid          (m_axi_rvalid),
      .m_axi_rready          (m_axi_rready),
      .m_axi_rid             (m_axi_rid),
      .m_axi_rdata           (m_axi_rdata),
      .m_axi_rresp           (m_axi_rresp),
      .m_axi_rlast           (m_axi_rlast),
      .apb_psel              (apb_psel),
      .apb_penable           (apb_penable),
      .apb_pwrite            (apb_pwrite),
      .apb_paddr             (apb_paddr),
      .apb_pwdata            (apb_pwdata),
      .apb_pstrb             (apb_pstrb),
      .apb_pprot             (apb_pprot),
      .apb_prdata            (apb_prdata),
      .apb_pready            (apb_pready),
      .apb_pslverr           (apb_pslverr),
      .irq                   (irq)
  );

  // CLOCK
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // CONTROL OUTPUTS
  // Each entry is one port or one slice's valid, so a report names the bit.
  localparam int NumNamed = 18;
  localparam int NumControls = NumNamed + NUM_SLICES;

  logic [NumControls-1:0] controls;
  string control_names[NumControls];

  assign controls = {
    s0_axi_awready,
    s0_axi_wready,
    s0_axi_bvalid,
    s0_axi_arready,
    s0_axi_rvalid,
    s1_axi_awready,
    s1_axi_wready,
    s1_axi_bvalid,
    s1_axi_arready,
    s1_axi_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    apb_pready,
    apb_pslverr,
    irq,
    slice_req_valid
  };

  localparam string NamedControls[NumNamed] = '{
      "s0_axi_awready",
      "s0_axi_wready",
      "s0_axi_bvalid",
      "s0_axi_arready",
      "s0_axi_rvalid",
      "s1_axi_awready",
      "s1_axi_wready",
      "s1_axi_bvalid",
      "s1_axi_arready",
      "s1_axi_rvalid",
      "m_axi_awvalid",
      "m_axi_wvalid",
      "m_axi_bready",
      "m_axi_arvalid",
      "m_axi_rready",
      "apb_pready",
      "apb_pslverr",
      "irq"
  };

  initial begin
    for (int i = 0; i < NumNamed; i++) control_names[NumControls-1-i] = NamedControls[i];
    for (int s = 0; s < NUM_SLICES; s++) control_names[s] = $sformatf("slice_req_valid[%0d]", s);
  end

  // CHECKS
  int unknown_cycles;

  task automatic check_controls(input int cycle);
    if (!$isunknown(controls)) begin
      passed++;
      return;
    end
    failed++;
    unknown_cycles++;
    for (int i = 0; i < NumControls; i++) begin
      if ($isunknown(controls[i])) $error("cycle %0d: %s is %b", cycle, control_names[i], controls[i]);
    end
  endtask

  task automatic expect_true(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("%s", message);
    end
  endtask

  // INPUTS AT REST
  task automatic drive_idle();
    s0_axi_awvalid = 1'b0;
    s0_axi_awid = '0;
    s0_axi_awaddr = '0;
    s0_axi_awlen = '0;
    s0_axi_awsize = '0;
    s0_axi_awburst = '0;
    s0_axi_awlock = 1'b0;
    s0_axi_awcache = '0;
    s0_axi_awprot = '0;
    s0_axi_awuser = '0;
    s0_axi_wvalid = 1'b0;
    s0_axi_wdata = '0;
    s0_axi_wstrb = '0;
    s0_axi_wlast = 1'b0;
    s0_axi_bready = 1'b1;
    s0_axi_arvalid = 1'b0;
    s0_axi_arid = '0;
    s0_axi_araddr = '0;
    s0_axi_arlen = '0;
    s0_axi_arsize = '0;
    s0_axi_arburst = '0;
    s0_axi_arlock = 1'b0;
    s0_axi_arcache = '0;
    s0_axi_arprot = '0;
    s0_axi_rready = 1'b1;
    s1_axi_awvalid = 1'b0;
    s1_axi_awid = '0;
    s1_axi_awaddr = '0;
    s1_axi_awlen = '0;
    s1_axi_awsize = '0;
    s1_axi_awburst = '0;
    s1_axi_awlock = 1'b0;
    s1_axi_awcache = '0;
    s1_axi_awprot = '0;
    s1_axi_awuser = '0;
    s1_axi_wvalid = 1'b0;
    s1_axi_wdata = '0;
    s1_axi_wstrb = '0;
    s1_axi_wlast = 1'b0;
    s1_axi_bready = 1'b1;
    s1_axi_arvalid = 1'b0;
    s1_axi_arid = '0;
    s1_axi_araddr = '0;
    s1_axi_arlen = '0;
    s1_axi_arsize = '0;
    s1_axi_arburst = '0;
    s1_axi_arlock = 1'b0;
    s1_axi_arcache = '0;
    s1_axi_arprot = '0;
    s1_axi_rready = 1'b1;
    slice_req_ready = '1;
    slice_rsp_valid = '0;
    slice_rsp_tag = '0;
    slice_rsp_nack = '0;
    slice_credit_valid = '0;
    slice_credit_partition = '0;
    m_axi_awready = 1'b1;
    m_axi_wready = 1'b1;
    m_axi_bvalid = 1'b0;
    m_axi_bid = '0;
    m_axi_bresp = '0;
    m_axi_arready = 1'b1;
    m_axi_rvalid = 1'b0;
    m_axi_rid = '0;
    m_axi_rdata = '0;
    m_axi_rresp = '0;
    m_axi_rlast = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
  endtask

  // APB READ
  // Inputs change on the falling edge and outputs are sampled there too, so
  // the zero-delay netlist has settled from the rising edge before.

  task automatic apb_read(input logic [APB_ADDR_W-1:0] address, output logic [APB_DATA_W-1:0] data,
                          output bit done);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = address;
    @(negedge clk);
    apb_penable = 1'b1;
    done = 1'b0;
    for (int wait_cycles = 0; wait_cycles < ApbWaitLimit; wait_cycles++) begin
      @(negedge clk);
      if (apb_pready === 1'b1) begin
        data = apb_prdata;
        done = 1'b1;
        break;
      end
    end
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      cycle++;
      if (cycle <= CheckCycles) check_controls(cycle);
    end
  end

  // SEQUENCE
  initial begin
    logic [APB_DATA_W-1:0] data;
    bit done;

    // Reset from unknown state
    rst_n = 1'b0;
    drive_idle();
    repeat (ResetCycles) @(negedge clk);
    // APB setup phase at the first rising edge with rst_n high
    rst_n = 1'b1;
    apb_read(IdAddress, data, done);
    $display("ID read 0x%08x, done %0d in cycle %0d", data, done, cycle);
    expect_true(done, "APB read of ID started in the first cycle after reset did not complete");
    expect_true(!done || data === IdValue, $sformatf("ID read 0x%08x, expected 0x%08x", data, IdValue));

    // Until the tag table sweep is over
    wait (cycle == CheckCycles - 8);
    @(negedge clk);
    apb_read(StatusAddress, data, done);
    expect_true(done, "APB read of STATUS did not complete");
    expect_true(done && data[0] === 1'b1, $sformatf("STATUS read 0x%08x, INIT_DONE expected", data));

    wait (cycle == CheckCycles);
    @(negedge clk);
    $display("%0d cycles with an unknown control output", unknown_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $error("reset from unknown state failed");
    $finish;
  end

endmodule
