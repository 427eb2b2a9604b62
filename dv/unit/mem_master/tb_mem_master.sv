// Random testbench for the memory master's read arbitration and R routing between two ports.
module tb_mem_master;
  import bss_pkg::*;

  localparam int MaxCycles = 24000;
  localparam int ResetCycle = 9000;
  localparam int InitCycles = 4;
  localparam int PhaseCycles = 500;  // traffic pattern changes this often
  localparam int NumPhases = 4;
  localparam int ReadW = MEM_ID_W + ADDR_W + AXI_LEN_W + AXI_SIZE_W + AXI_BURST_W + 1
      + AXI_CACHE_W + AXI_PROT_W;
  localparam int BeatW = AXI_ID_W + DATA_W + AXI_RESP_W + 1;

  logic clk;
  logic rst_n;
  int cycle;
  int passed;
  int failed;

  // DUT PORTS
  logic [NUM_PORTS-1:0] ar_valid;
  logic [NUM_PORTS-1:0] ar_ready;
  logic [NUM_PORTS-1:0][AXI_ID_W-1:0] ar_id;
  logic [NUM_PORTS-1:0][ADDR_W-1:0] ar_addr;
  logic [NUM_PORTS-1:0][AXI_LEN_W-1:0] ar_len;
  logic [NUM_PORTS-1:0][AXI_SIZE_W-1:0] ar_size;
  logic [NUM_PORTS-1:0][AXI_BURST_W-1:0] ar_burst;
  logic [NUM_PORTS-1:0] ar_lock;
  logic [NUM_PORTS-1:0][AXI_CACHE_W-1:0] ar_cache;
  logic [NUM_PORTS-1:0][AXI_PROT_W-1:0] ar_prot;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [MEM_ID_W-1:0] m_axi_arid;
  logic [ADDR_W-1:0] m_axi_araddr;
  logic [AXI_LEN_W-1:0] m_axi_arlen;
  logic [AXI_SIZE_W-1:0] m_axi_arsize;
  logic [AXI_BURST_W-1:0] m_axi_arburst;
  logic m_axi_arlock;
  logic [AXI_CACHE_W-1:0] m_axi_arcache;
  logic [AXI_PROT_W-1:0] m_axi_arprot;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [MEM_ID_W-1:0] m_axi_rid;
  logic [DATA_W-1:0] m_axi_rdata;
  logic [AXI_RESP_W-1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic [NUM_PORTS-1:0] s_axi_rvalid;
  logic [NUM_PORTS-1:0] s_axi_rready;
  logic [NUM_PORTS-1:0][AXI_ID_W-1:0] s_axi_rid;
  logic [NUM_PORTS-1:0][DATA_W-1:0] s_axi_rdata;
  logic [NUM_PORTS-1:0][AXI_RESP_W-1:0] s_axi_rresp;
  logic [NUM_PORTS-1:0] s_axi_rlast;

  // The write path is left idle here.
  logic m_axi_awvalid;
  logic m_axi_wvalid;
  logic m_axi_bready;
  logic mm_trk_ready;
  logic mm_trk_b_valid;

  /* verilator lint_off PINCONNECTEMPTY */
  bss_mem_master u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .trk_mm_pick_valid_c7(1'b0),
      .trk_mm_pick_c7      ('0),
      .dbuf_mm_word_c7     ('0),
      .mm_trk_ready        (mm_trk_ready),
      .mm_trk_b_valid      (mm_trk_b_valid),
      .mm_trk_b_index      (),
      .mm_trk_b_resp       (),
      .rgt_mm_ar_valid     (ar_valid),
      .mm_rgt_ar_ready     (ar_ready),
      .rgt_mm_ar_id        (ar_id),
      .rgt_mm_ar_addr      (ar_addr),
      .rgt_mm_ar_len       (ar_len),
      .rgt_mm_ar_size      (ar_size),
      .rgt_mm_ar_burst     (ar_burst),
      .rgt_mm_ar_lock      (ar_lock),
      .rgt_mm_ar_cache     (ar_cache),
      .rgt_mm_ar_prot      (ar_prot),
      .m_axi_awvalid       (m_axi_awvalid),
      .m_axi_awready       (1'b1),
      .m_axi_awid          (),
      .m_axi_awaddr        (),
      .m_axi_awlen         (),
      .m_axi_awsize        (),
      .m_axi_awburst       (),
      .m_axi_awlock        (),
      .m_axi_awcache       (),
      .m_axi_awprot        (),
      .m_axi_wvalid        (m_axi_wvalid),
      .m_axi_wready        (1'b1),
      .m_axi_wdata         (),
      .m_axi_wstrb         (),
      .m_axi_wlast         (),
      .m_axi_bvalid        (1'b0),
      .m_axi_bready        (m_axi_bready),
      .m_axi_bid           ('0),
      .m_axi_bresp         ('0),
      .m_axi_arvalid       (m_axi_arvalid),
      .m_axi_arready       (m_axi_arready),
      .m_axi_arid          (m_axi_arid),
      .m_axi_araddr        (m_axi_araddr),
      .m_axi_arlen         (m_axi_arlen),
      .m_axi_arsize        (m_axi_arsize),
      .m_axi_arburst       (m_axi_arburst),
      .m_axi_arlock        (m_axi_arlock),
      .m_axi_arcache       (m_axi_arcache),
      .m_axi_arprot        (m_axi_arprot),
      .m_axi_rvalid        (m_axi_rvalid),
      .m_axi_rready        (m_axi_rready),
      .m_axi_rid           (m_axi_rid),
      .m_axi_rdata         (m_axi_rdata),
      .m_axi_rresp         (m_axi_rresp),
      .m_axi_rlast         (m_axi_rlast),
      .s_axi_rvalid        (s_axi_rvalid),
      .s_axi_rready        (s_axi_rready),
      .s_axi_rid           (s_axi_rid),
      .s_axi_rdata         (s_axi_rdata),
      .s_axi_rresp         (s_axi_rresp),
      .s_axi_rlast         (s_axi_rlast)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // CLOCK, RESET AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (ResetCycle - 3) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  end

  initial begin
    repeat (MaxCycles + 100) @(posedge clk);
    $fatal(1, "watchdog: no result after %0d cycles", MaxCycles + 100);
  end

  function automatic void check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  // MODEL STATE
  logic [ReadW-1:0] expected_ar[$];  // reads taken from the ports, in order
  logic [BeatW-1:0] expected_beat[NUM_PORTS][$];  // R beats sent for each port
  logic [ReadW-1:0] stalled_ar;
  bit ar_stalled;
  bit [NUM_PORTS-1:0] passed_over;  // waited while the other port was served
  int phase;
  int active_cycles;

  // Coverage counts.
  int reads_taken[NUM_PORTS];
  int both_valid_cycles;
  int beats_delivered[NUM_PORTS];
  int blocked_beats;  // R beats stalled by their own port's RREADY

  // Phase 0: both ports often valid, memory AR and R ready at random.
  // Phase 1: port 0 alone, memory always ready, which must sustain one read a cycle.
  // Phase 2: both ports always valid, memory always ready, which must alternate.
  // Phase 3: port 1 holds RREADY low for long stretches.
  function automatic bit port_offers(input int p);
    case (phase)
      1: return p == 0;
      2: return 1;
      default: return $urandom_range(99) < 60;
    endcase
  endfunction

  task automatic reset_model();
    expected_ar.delete();
    for (int p = 0; p < NUM_PORTS; p++) expected_beat[p].delete();
    ar_stalled = 0;
    passed_over = '0;
    active_cycles = 0;
  endtask

  function automatic logic [ReadW-1:0] port_read(input int p);
    return {
      PORT_W'($unsigned(p)),
      ar_id[p],
      ar_addr[p],
      ar_len[p],
      ar_size[p],
      ar_burst[p],
      ar_lock[p],
      ar_cache[p],
      ar_prot[p]
    };
  endfunction

  function automatic logic [ReadW-1:0] memory_read();
    return {
      m_axi_arid,
      m_axi_araddr,
      m_axi_arlen,
      m_axi_arsize,
      m_axi_arburst,
      m_axi_arlock,
      m_axi_arcache,
      m_axi_arprot
    };
  endfunction

  initial begin
    cycle = 0;
    reset_model();
    ar_valid = '0;
    m_axi_arready = 1'b0;
    m_axi_rvalid = 1'b0;
    s_axi_rready = '0;
  end

  // MAIN LOOP
  // Outputs are read before the edge updates them, and inputs are driven
  // with nonblocking assignments, so the model sees what the design saw.
  always @(posedge clk) begin
    bit [NUM_PORTS-1:0] taken;
    bit r_taken;
    int r_port;

    if (!rst_n) begin
      reset_model();
      ar_valid <= '0;
      check(!m_axi_arvalid && s_axi_rvalid == '0, "memory AR or R beat offered in reset");
      m_axi_rvalid <= 1'b0;
    end else begin
      active_cycles++;
      phase = (cycle / PhaseCycles) % NumPhases;
      taken = ar_valid & ar_ready;

      // Reads from the ports
      check($onehot0(taken), $sformatf("reads of ports %b taken in one cycle", taken));
      if (ar_valid == '1) both_valid_cycles++;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (taken[p]) begin
          expected_ar.push_back(port_read(p));
          reads_taken[p]++;
          check(!passed_over[1-p], $sformatf("port %0d served twice while port %0d waited", p, 1 - p
                ));
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (taken[p]) passed_over[p] = 0;
        else if (ar_valid[p] && taken != '0) passed_over[p] = 1;
      end

      // One read a cycle whenever a port offers and memory takes every AR
      if ((phase == 1 || phase == 2) && cycle % PhaseCycles > 8 && ar_valid != '0) begin
        check(taken != '0, $sformatf("phase %0d: no read taken with %b offered", phase, ar_valid));
      end

      // Memory AR
      if (ar_stalled) begin
        check(m_axi_arvalid && memory_read() == stalled_ar, "memory AR changed while stalled");
      end
      if (m_axi_arvalid && m_axi_arready) begin
        if (expected_ar.size() == 0) begin
          check(0, "memory AR with no read taken");
        end else begin
          check(memory_read() == expected_ar[0], $sformatf(
                "memory AR id %h addr %h, expected id %h addr %h",
                m_axi_arid,
                m_axi_araddr,
                expected_ar[0][ReadW-1-:MEM_ID_W],
                expected_ar[0][ReadW-1-MEM_ID_W-:ADDR_W]
                ));
          void'(expected_ar.pop_front());
        end
      end
      ar_stalled = m_axi_arvalid && !m_axi_arready;
      stalled_ar = memory_read();

      // R beats, routed by the port bit of RID
      r_port = int'(m_axi_rid[MEM_ID_W-1]);
      if (active_cycles > 1 && m_axi_rvalid) begin
        check(s_axi_rvalid == NUM_PORTS'(1 << r_port), $sformatf(
              "RVALID %b for RID %h", s_axi_rvalid, m_axi_rid));
        check(m_axi_rready == s_axi_rready[r_port], $sformatf(
              "RREADY %b with port RREADY %b and RID %h", m_axi_rready, s_axi_rready, m_axi_rid));
      end
      if (!m_axi_rvalid)
        check(s_axi_rvalid == '0, $sformatf("RVALID %b with no beat", s_axi_rvalid));
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (s_axi_rvalid[p] && s_axi_rready[p]) begin
          beats_delivered[p]++;
          if (expected_beat[p].size() == 0) begin
            check(0, $sformatf("R beat on port %0d that memory did not send", p));
          end else begin
            check(
                {s_axi_rid[p], s_axi_rdata[p], s_axi_rresp[p], s_axi_rlast[p]}
                  == expected_beat[p][0],
                $sformatf("R beat on port %0d with other fields", p));
            void'(expected_beat[p].pop_front());
          end
        end
      end
      if (m_axi_rvalid && !m_axi_rready && s_axi_rvalid[r_port]) blocked_beats++;
      r_taken = m_axi_rvalid && m_axi_rready;

      // Next cycle
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!ar_valid[p] || taken[p]) begin
          if (active_cycles > InitCycles && port_offers(p)) begin
            ar_valid[p] <= 1'b1;
            ar_id[p] <= AXI_ID_W'($urandom);
            ar_addr[p] <= ADDR_W'({$urandom, $urandom});
            ar_len[p] <= AXI_LEN_W'($urandom);
            ar_size[p] <= AXI_SIZE_W'($urandom);
            ar_burst[p] <= AXI_BURST_W'($urandom);
            ar_lock[p] <= 1'($urandom);
            ar_cache[p] <= AXI_CACHE_W'($urandom);
            ar_prot[p] <= AXI_PROT_W'($urandom);
          end else begin
            ar_valid[p] <= 1'b0;
          end
        end
      end
      m_axi_arready <= (phase == 1 || phase == 2) || ($urandom_range(99) < 60);

      if (!m_axi_rvalid || r_taken) begin
        if (active_cycles > InitCycles && $urandom_range(99) < 70) begin
          logic [MEM_ID_W-1:0] rid;
          logic [DATA_W-1:0] data;
          logic [AXI_RESP_W-1:0] resp;
          logic last;
          rid = MEM_ID_W'($urandom);
          for (int word = 0; word < DATA_W / 32; word++) data[word*32+:32] = $urandom;
          resp = AXI_RESP_W'($urandom);
          last = 1'($urandom);
          m_axi_rvalid <= 1'b1;
          m_axi_rid <= rid;
          m_axi_rdata <= data;
          m_axi_rresp <= resp;
          m_axi_rlast <= last;
          expected_beat[rid[MEM_ID_W-1]].push_back({rid[AXI_ID_W-1:0], data, resp, last});
        end else begin
          m_axi_rvalid <= 1'b0;
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (phase == 3 && p == 1) s_axi_rready[p] <= ((cycle / 50) % 2 == 0);
        else s_axi_rready[p] <= ($urandom_range(99) < 75);
      end
    end
    cycle++;
  end

  // RESULT
  initial begin
    repeat (MaxCycles) @(posedge clk);
    #1;
    check(reads_taken[0] > 1000 && reads_taken[1] > 1000 && both_valid_cycles > 1000,
          "a port's reads were seldom taken");
    check(beats_delivered[0] > 1000 && beats_delivered[1] > 1000 && blocked_beats > 100,
          "a port's R beats were seldom delivered or blocked");
    $display("reads taken %0d and %0d, R beats %0d and %0d, %0d blocked", reads_taken[0],
             reads_taken[1], beats_delivered[0], beats_delivered[1], blocked_beats);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_mem_master failed");
    end
    $finish;
  end

endmodule
