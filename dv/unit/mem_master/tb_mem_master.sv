// Random testbench for the memory master's reads, read table and hint slots between two ports.
module tb_mem_master;
  import bss_pkg::*;

  localparam int MaxCycles = 30000;
  localparam int ResetCycle = 9300;
  localparam int InitCycles = 4;
  localparam int PhaseCycles = 600;  // traffic pattern changes this often
  localparam int NumPhases = 7;
  localparam int FillSilentCycles = 350;  // memory holds every R beat back in phase 4
  localparam int ReadW = MEM_ID_W + ADDR_W + AXI_LEN_W + AXI_SIZE_W + AXI_BURST_W + 1
      + AXI_CACHE_W + AXI_PROT_W + ARUSER_MEM_W;
  localparam int BeatW = AXI_ID_W + DATA_W + AXI_RESP_W + 1;
  localparam int RangeW = $bits(line_range_t);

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
  hint_t [NUM_PORTS-1:0] ar_hint;
  line_range_t [NUM_PORTS-1:0] ar_range;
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
  logic [ARUSER_MEM_W-1:0] m_axi_aruser;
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
  logic [NUM_HINT_SLOTS-1:0] slot_busy;
  line_range_t [NUM_HINT_SLOTS-1:0] slot_range;
  logic commit;
  logic [NUM_PARTITIONS-1:0] shrink;
  part_event_t read_hint;
  logic hint_dropped;
  logic hint_drain;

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
      .rgt_mm_ar_hint      (ar_hint),
      .rgt_mm_ar_range     (ar_range),
      .mm_hgd_slot_busy    (slot_busy),
      .mm_hgd_slot_range   (slot_range),
      .rcf_mm_commit       (commit),
      .rcf_mm_shrink       (shrink),
      .mm_rgs_read_hint    (read_hint),
      .mm_rgs_hint_dropped (hint_dropped),
      .mm_rgs_hint_drain   (hint_drain),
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
      .m_axi_aruser        (m_axi_aruser),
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

  // The master leaves reset on the edge after rst_n rises, from its own
  // reset flop, so the model and the stimulus follow this copy of it.
  logic rst_unit_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rst_unit_n <= 1'b0;
    else rst_unit_n <= 1'b1;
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
  // A held read, from the cycle it leaves its gate to its last R beat.
  typedef struct {
    logic [MEM_ID_W-1:0] id;
    bit hinted;
    line_range_t range;
    logic [PARTITION_W-1:0] partition;
    bit marked;
  } held_read_t;

  // A read the memory side has taken and not yet answered in full.
  typedef struct {
    logic [MEM_ID_W-1:0] id;
    int beats_left;
    int due_cycle;
  } memory_read_t;

  logic [ReadW-1:0] expected_ar[$];  // reads taken from the ports, in order
  logic [BeatW-1:0] expected_beat[NUM_PORTS][$];  // R beats sent for each port
  held_read_t held[$];  // in the order the reads left their gates
  memory_read_t memory[$];  // in AR order
  int current_read;  // memory read whose beats are being sent, -1 for none
  logic [ReadW-1:0] stalled_ar;
  bit ar_stalled;
  bit [NUM_PORTS-1:0] passed_over;  // waited while the other port was served
  bit drain_expected;
  int phase;
  int active_cycles;
  int phase_cycle;
  int held_before;  // reads held at the end of the previous cycle
  int held_two_before;
  int held_three_before;
  int hinted_before;  // slots held at the end of the previous cycle
  int hinted_two_before;
  bit freed_slot_before;  // a hinted read ended in the previous cycle
  bit last_beat_before;
  bit last_beat_two_before;
  bit taken_before;  // a read was taken in the previous cycle
  bit offered_before;

  // Coverage counts.
  int reads_taken[NUM_PORTS];
  int both_valid_cycles;
  int beats_delivered[NUM_PORTS];
  int blocked_beats;  // R beats stalled by their own port's RREADY
  int full_waits;  // cycles with 128 held and a read waiting
  int full_releases;  // reads taken two cycles after a last beat freed a full table
  int hints_placed;
  int hints_dropped;
  int slot_reuses;  // slot taken in the cycle after a last beat freed the last one
  int marked_reads;
  int drain_falls;
  int reordered_ends;  // a last beat ended a read younger than another ID's
  int same_id_ends;  // a last beat ended a read with another of its ID still held
  int first_cycle_reads;  // reads taken in the first cycle after the second reset

  // Phase 0: both ports now and then valid, memory AR and R ready at random.
  // Phase 1: port 0 alone, memory always ready, which must sustain one read a cycle.
  // Phase 2: both ports always valid, memory always ready, which must alternate.
  // Phase 3: port 1 holds RREADY low for long stretches.
  // Phase 4: memory silent at first, so 128 reads are held and the next waits.
  // Phase 5: mostly hinted reads with slow memory, so the 32 slots fill.
  // Phase 6: one ARID per port, so every port's reads share one memory ID.
  function automatic bit port_offers(input int p);
    case (phase)
      1: return p == 0;
      2: return 1;
      4: return $urandom_range(99) < 60;
      5: return $urandom_range(99) < 40;
      default: return $urandom_range(99) < 10;
    endcase
  endfunction

  task automatic reset_model();
    expected_ar.delete();
    for (int p = 0; p < NUM_PORTS; p++) expected_beat[p].delete();
    held.delete();
    memory.delete();
    current_read = -1;
    ar_stalled = 0;
    passed_over = '0;
    drain_expected = 0;
    active_cycles = 0;
    held_before = 0;
    held_two_before = 0;
    held_three_before = 0;
    hinted_before = 0;
    hinted_two_before = 0;
    freed_slot_before = 0;
    last_beat_before = 0;
    last_beat_two_before = 0;
    taken_before = 0;
    offered_before = 0;
  endtask

  function automatic int hinted_count();
    int count = 0;
    foreach (held[i]) if (held[i].hinted) count++;
    return count;
  endfunction

  function automatic logic [ReadW-1:0] port_read(input int p, input bit hinted);
    return {
      PORT_W'($unsigned(p)),
      ar_id[p],
      ar_addr[p],
      ar_len[p],
      ar_size[p],
      ar_burst[p],
      ar_lock[p],
      ar_cache[p],
      ar_prot[p],
      hinted ? ar_hint[p] : hint_t'('0)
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
      m_axi_arprot,
      m_axi_aruser
    };
  endfunction

  // The memory side answers the oldest read of a random ID that is due, so
  // reads of different IDs finish out of order.
  function automatic int pick_memory_read();
    int candidates[$];
    for (int i = 0; i < memory.size(); i++) begin
      bit oldest = 1;
      for (int j = 0; j < i; j++) if (memory[j].id == memory[i].id) oldest = 0;
      if (oldest && memory[i].due_cycle <= cycle) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size() - 1)];
  endfunction

  function automatic int memory_latency();
    case (phase)
      1, 2: return $urandom_range(8, 2);
      5: return $urandom_range(160, 60);
      default: return $urandom_range(40, 2);
    endcase
  endfunction

  // Slot ranges must be exactly the ranges of the hinted reads held.
  function automatic void check_slots();
    logic [RangeW-1:0] design_ranges[$];
    logic [RangeW-1:0] model_ranges[$];
    for (int k = 0; k < NUM_HINT_SLOTS; k++) begin
      if (slot_busy[k]) design_ranges.push_back(slot_range[k]);
    end
    foreach (held[i]) if (held[i].hinted) model_ranges.push_back(held[i].range);
    design_ranges.sort();
    model_ranges.sort();
    check(design_ranges == model_ranges, $sformatf(
          "%0d slots busy, %0d hinted reads held, or their ranges differ",
          design_ranges.size(),
          model_ranges.size()
          ));
  endfunction

  // A new read on port p from the next cycle
  task automatic offer_read(input int p);
    hint_t hint;
    line_range_t range;
    hint = hint_t'(ARUSER_MEM_W'({$urandom, $urandom}));
    hint.valid = $urandom_range(99) < (phase == 5 ? 90 : 40);
    hint.partition = PARTITION_W'($urandom_range(7));
    range = line_range_t'(RangeW'({$urandom, $urandom}));
    ar_valid[p] <= 1'b1;
    ar_id[p] <= phase == 6 ? AXI_ID_W'(8'h5a) : AXI_ID_W'($urandom);
    ar_addr[p] <= ADDR_W'({$urandom, $urandom});
    ar_len[p] <= (phase == 1 || phase == 2 || phase == 4 || phase == 5) ? '0
        : AXI_LEN_W'($urandom_range(3));
    ar_size[p] <= AXI_SIZE_W'($urandom);
    ar_burst[p] <= AXI_BURST_W'($urandom);
    ar_lock[p] <= 1'($urandom);
    ar_cache[p] <= AXI_CACHE_W'($urandom);
    ar_prot[p] <= AXI_PROT_W'($urandom);
    ar_hint[p] <= hint.valid ? hint : hint_t'('0);
    ar_range[p] <= range;
  endtask

  initial begin
    cycle = 0;
    reset_model();
    ar_valid = '0;
    m_axi_arready = 1'b0;
    m_axi_rvalid = 1'b0;
    s_axi_rready = '0;
    commit = 1'b0;
    shrink = '0;
    ar_hint = '0;
    ar_range = '0;
  end

  // A read is offered as the master leaves the second reset, to be taken in
  // its first cycle.
  always @(posedge rst_unit_n) begin
    if (cycle > ResetCycle) offer_read(0);
  end

  // MAIN LOOP
  // Outputs are read before the edge updates them, and inputs are driven
  // with nonblocking assignments, so the model sees what the design saw.
  always @(posedge clk) begin
    bit [NUM_PORTS-1:0] taken;
    bit r_taken;
    bit last_beat;
    bit freed_slot;
    int r_port;

    if (!rst_unit_n) begin
      reset_model();
      ar_valid <= '0;
      commit <= 1'b0;
      check(!m_axi_arvalid && s_axi_rvalid == '0, "memory AR or R beat offered in reset");
      check(slot_busy == '0 && !hint_drain, "hint slot or drain flag set in reset");
      m_axi_rvalid <= 1'b0;
    end else begin
      active_cycles++;
      phase = (cycle / PhaseCycles) % NumPhases;
      phase_cycle = cycle % PhaseCycles;
      taken = ar_valid & ar_ready;
      freed_slot = 0;

      // Slots and drain flag as left by the previous cycle
      check_slots();
      check(hint_drain == drain_expected, $sformatf(
            "HINT_DRAIN %b, expected %b", hint_drain, drain_expected));

      // Reads from the ports
      check($onehot0(taken), $sformatf("reads of ports %b taken in one cycle", taken));
      check(taken == '0 || held_before < NUM_READS, $sformatf(
            "read taken with %0d reads held", held_before));
      if (ar_valid == '1) both_valid_cycles++;
      if (held_before == NUM_READS && ar_valid != '0) full_waits++;
      if (active_cycles == 1 && cycle > ResetCycle) begin
        check(taken == 2'b01, "read offered through reset not taken in the first cycle after it");
        first_cycle_reads++;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (taken[p]) begin
          held_read_t read;
          bit hinted;
          hinted = ar_hint[p].valid && hinted_before < NUM_HINT_SLOTS;
          expected_ar.push_back(port_read(p, hinted));
          reads_taken[p]++;
          check(!passed_over[1-p], $sformatf("port %0d served twice while port %0d waited", p, 1 - p
                ));
          check(read_hint.valid == hinted && (!hinted || read_hint.partition == ar_hint[p].partition)
                && hint_dropped == (ar_hint[p].valid && !hinted), $sformatf(
                "hint events %b %b for a read with hint %b and %0d slots held",
                read_hint.valid,
                hint_dropped,
                ar_hint[p].valid,
                hinted_before
                ));
          if (hinted) hints_placed++;
          if (ar_hint[p].valid && !hinted) hints_dropped++;
          if (hinted && hinted_two_before == NUM_HINT_SLOTS && freed_slot_before) slot_reuses++;
          read.id = {PORT_W'($unsigned(p)), ar_id[p]};
          read.hinted = hinted;
          read.range = ar_range[p];
          read.partition = ar_hint[p].partition;
          read.marked = 0;
          held.push_back(read);
        end
      end
      if (taken == '0) check(!read_hint.valid && !hint_dropped, "hint event with no read taken");
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (taken[p]) passed_over[p] = 0;
        else if (ar_valid[p] && taken != '0) passed_over[p] = 1;
      end

      // One read a cycle whenever a port offers, memory takes every AR and
      // the table has room
      if ((phase == 1 || phase == 2) && phase_cycle > 8 && ar_valid != '0
          && held_before < NUM_READS) begin
        check(taken != '0, $sformatf("phase %0d: no read taken with %b offered", phase, ar_valid));
      end

      // A full table takes the next read two cycles after a last beat, since
      // the table ends the read in the cycle after the beat
      if (held_three_before == NUM_READS && last_beat_two_before && !taken_before && offered_before
          && ar_valid != '0 && phase == 4) begin
        check(taken != '0, "read not taken two cycles after a last beat freed the full table");
        full_releases++;
      end

      // Memory AR
      if (ar_stalled) begin
        check(m_axi_arvalid && memory_read() == stalled_ar, "memory AR changed while stalled");
      end
      if (m_axi_arvalid && m_axi_arready) begin
        if (expected_ar.size() == 0) begin
          check(0, "memory AR with no read taken");
        end else begin
          memory_read_t read;
          check(memory_read() == expected_ar[0], $sformatf(
                "memory AR id %h addr %h user %h, expected id %h addr %h user %h",
                m_axi_arid,
                m_axi_araddr,
                m_axi_aruser,
                expected_ar[0][ReadW-1-:MEM_ID_W],
                expected_ar[0][ReadW-1-MEM_ID_W-:ADDR_W],
                expected_ar[0][ARUSER_MEM_W-1:0]
                ));
          void'(expected_ar.pop_front());
          read.id = m_axi_arid;
          read.beats_left = int'(m_axi_arlen) + 1;
          read.due_cycle = cycle + memory_latency();
          memory.push_back(read);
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
      last_beat = r_taken && m_axi_rlast;

      // A last beat ends the oldest held read of its RID
      if (last_beat) begin
        int found;
        found = -1;
        foreach (held[i]) begin
          if (found < 0 && held[i].id == m_axi_rid) found = i;
        end
        if (found < 0) begin
          check(0, $sformatf("last beat of RID %h with no read held", m_axi_rid));
        end else begin
          for (int i = found + 1; i < held.size(); i++) begin
            if (held[i].id == m_axi_rid) same_id_ends++;
          end
          if (found > 0) reordered_ends++;
          if (held[found].hinted) freed_slot = 1;
          if (held[found].marked) begin
            bit others;
            others = 0;
            foreach (held[i]) if (i != found && held[i].marked) others = 1;
            if (!others) drain_falls++;
          end
          held.delete(found);
        end
      end

      // Marks of the commit pulse on every hinted read held at its end
      if (commit) begin
        foreach (held[i]) begin
          if (held[i].hinted && shrink[held[i].partition] && !held[i].marked) begin
            held[i].marked = 1;
            marked_reads++;
          end
        end
      end
      drain_expected = 0;
      foreach (held[i]) if (held[i].marked) drain_expected = 1;

      held_three_before = held_two_before;
      held_two_before = held_before;
      held_before = held.size();
      hinted_two_before = hinted_before;
      hinted_before = hinted_count();
      freed_slot_before = freed_slot;
      last_beat_two_before = last_beat_before;
      last_beat_before = last_beat;
      taken_before = taken != '0;
      offered_before = ar_valid != '0;

      // Next cycle
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!ar_valid[p] || taken[p]) begin
          if (active_cycles > InitCycles && port_offers(p)) begin
            offer_read(p);
          end else begin
            ar_valid[p] <= 1'b0;
          end
        end
      end
      m_axi_arready <= (phase == 1 || phase == 2 || phase == 4) || ($urandom_range(99) < 60);

      // Commits with a new set of shrunk partitions, now and then
      if ($urandom_range(999) < 4) begin
        commit <= 1'b1;
        shrink <= NUM_PARTITIONS'(1) << $urandom_range(7);
      end else begin
        commit <= 1'b0;
      end

      // Memory R beats, one read at a time
      if (r_taken) begin
        memory[current_read].beats_left--;
        if (m_axi_rlast) begin
          memory.delete(current_read);
          current_read = -1;
        end
      end
      if (!m_axi_rvalid || r_taken) begin
        bit silent;
        silent = phase == 4 && phase_cycle < FillSilentCycles;
        if (current_read < 0 && !silent) current_read = pick_memory_read();
        if (current_read >= 0 && !silent
            && (phase == 1 || phase == 2 || phase == 5 || $urandom_range(99) < 85)) begin
          logic [DATA_W-1:0] data;
          logic [AXI_RESP_W-1:0] resp;
          logic last;
          logic [MEM_ID_W-1:0] rid;
          rid = memory[current_read].id;
          for (int word = 0; word < DATA_W / 32; word++) data[word*32+:32] = $urandom;
          resp = AXI_RESP_W'($urandom);
          last = memory[current_read].beats_left == 1;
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
        else if (phase == 1 || phase == 2 || phase == 4 || phase == 5) s_axi_rready[p] <= 1'b1;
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
    check(full_waits > 100 && full_releases > 10, "the full table was seldom reached or released");
    check(hints_placed > 500 && hints_dropped > 50 && slot_reuses > 5,
          "hint slots were seldom taken, exhausted or reused at once");
    check(marked_reads > 20 && drain_falls > 5, "marks were seldom set or drained");
    check(first_cycle_reads == 1, "no read offered in the first cycle after the second reset");
    check(reordered_ends > 500 && same_id_ends > 500,
          "reads seldom ended out of order across IDs or behind their own ID");
    $display("reads taken %0d and %0d, R beats %0d and %0d, %0d blocked", reads_taken[0],
             reads_taken[1], beats_delivered[0], beats_delivered[1], blocked_beats);
    $display("full waits %0d, releases %0d, hints %0d placed %0d dropped %0d reused at once",
             full_waits, full_releases, hints_placed, hints_dropped, slot_reuses);
    $display("marked %0d, drains %0d, ends out of order %0d, behind their ID %0d", marked_reads,
             drain_falls, reordered_ends, same_id_ends);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_mem_master failed");
    end
    $finish;
  end

endmodule
