// Random testbench for the read gate with held writes, read hints and shrink clears.
module tb_read_gate;
  import bss_pkg::*;

  localparam int MaxCycles = 34000;
  localparam int ResetCycle = 14000;
  localparam int StimulusEnd = 26000;
  localparam int DirectedStart = 27000;
  localparam int InitCycles = 20;
  localparam int NumPages = 3;
  localparam int PhaseCycles = 1500;  // the tracker limit changes this often
  localparam int TightLimit = 6;  // tracker entries in use in a tight phase
  localparam int ReadBound = 2;  // cycles an AR may sit ready before it must be offered
  localparam int DirectedLanding = 40;  // cycles from a directed line's entry to its landing
  localparam int DirectedHold = 30;  // cycles a directed line stays held before the AR
  localparam int NumDelays = 4;
  localparam int DirectedCases = NUM_PORTS * NumDelays;
  localparam int GatePort = 1;  // the decisions of port 0 must be ignored
  localparam int DecisionLatency = 5;  // C0 to C5
  localparam int HintPhaseCycles = 700;  // READ_HINT off, on or mixed this long
  localparam int HintPartitions = 4;  // most hints use these, so shrinks hit them
  localparam int HintCases = 2;
  localparam int ShrinkPartition = 2;  // directed shrink case

  typedef struct {
    int unsigned id;
    longint unsigned addr;
    int unsigned len;
    int unsigned size;
    int unsigned burst;
    int unsigned cache;
    int unsigned prot;
    bit lock;
    logic [AWUSER_W-1:0] user;
  } request_t;

  typedef struct {
    longint unsigned line_addr;
    int port;
    int accept_cycle;
    int entry_cycle;  // -1 while held
    int index;
    int retire_cycle;  // -1 until it lands
  } write_t;

  typedef struct {
    request_t request;
    int cycle;
    int required[$];  // writes the AR must wait for
    int optional[$];  // writes accepted with the AR, which it may wait for
    bit eligible;
    int slot;
    line_range_t range;
    int take_cycle;  // -1 until it enters C0
    int decision_cycle;  // -1 until its decision is back
    hint_t hint;
    bit epoch;
    int cleared_cycle;  // first cycle the shrink clears its hint, or -1
  } read_t;

  typedef struct {
    int slot;
    int due;
  } decision_plan_t;

  logic clk;
  logic rst_n;
  int cycle;
  int passed;
  int failed;

  // DUT PORTS
  logic init_done;
  logic s_axi_arvalid;
  logic s_axi_arready;
  logic [AXI_ID_W-1:0] s_axi_arid;
  logic [ADDR_W-1:0] s_axi_araddr;
  logic [AXI_LEN_W-1:0] s_axi_arlen;
  logic [AXI_SIZE_W-1:0] s_axi_arsize;
  logic [AXI_BURST_W-1:0] s_axi_arburst;
  logic s_axi_arlock;
  logic [AXI_CACHE_W-1:0] s_axi_arcache;
  logic [AXI_PROT_W-1:0] s_axi_arprot;
  logic [AWUSER_W-1:0] s_axi_aruser;
  logic read_hint;
  logic active_bank;
  logic [NUM_PARTITIONS-1:0] shrink;
  logic read_valid;
  read_request_t read_offer;
  logic read_take;
  logic take_roll;
  read_decision_t decision;
  logic [AR_QUEUE_DEPTH-1:0] watch;
  line_range_t [AR_QUEUE_DEPTH-1:0] watch_range;
  hint_t mm_ar_hint;
  line_range_t mm_ar_range;
  logic [NUM_PORTS-1:0] take_held;
  logic [INDEX_W-1:0] take_index;
  logic [NUM_PORTS-1:0] held_valid;
  logic [NUM_PORTS-1:0][LINE_ADDR_W-1:0] held_line_addr;
  line_t line_c1;
  logic [NUM_ENTRIES-1:0] pending;
  logic [NUM_ENTRIES-1:0] retire;
  logic [NUM_ENTRIES-1:0][LINE_ADDR_W-1:0] entry_line_addr;
  logic mm_ar_valid;
  logic mm_ar_ready;
  logic [AXI_ID_W-1:0] mm_ar_id;
  logic [ADDR_W-1:0] mm_ar_addr;
  logic [AXI_LEN_W-1:0] mm_ar_len;
  logic [AXI_SIZE_W-1:0] mm_ar_size;
  logic [AXI_BURST_W-1:0] mm_ar_burst;
  logic mm_ar_lock;
  logic [AXI_CACHE_W-1:0] mm_ar_cache;
  logic [AXI_PROT_W-1:0] mm_ar_prot;

  assign read_take = read_valid && take_roll;

  bss_read_gate #(
      .PORT(GatePort)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .init_done             (init_done),
      .s_axi_arvalid         (s_axi_arvalid),
      .s_axi_arready         (s_axi_arready),
      .s_axi_arid            (s_axi_arid),
      .s_axi_araddr          (s_axi_araddr),
      .s_axi_arlen           (s_axi_arlen),
      .s_axi_arsize          (s_axi_arsize),
      .s_axi_arburst         (s_axi_arburst),
      .s_axi_arlock          (s_axi_arlock),
      .s_axi_arcache         (s_axi_arcache),
      .s_axi_arprot          (s_axi_arprot),
      .s_axi_aruser          (s_axi_aruser),
      .rgs_rgt_read_hint     (read_hint),
      .rcf_rgt_active_bank   (active_bank),
      .rcf_rgt_shrink        (shrink),
      .rgt_ing_read_valid    (read_valid),
      .rgt_ing_read          (read_offer),
      .ing_rgt_read_take     (read_take),
      .cls_rgt_decision_c5   (decision),
      .rgt_hgd_watch         (watch),
      .rgt_hgd_range         (watch_range),
      .ing_rgt_take_held     (take_held),
      .ing_all_take_index_c0 (take_index),
      .ing_rgt_held_valid    (held_valid),
      .ing_rgt_held_line_addr(held_line_addr),
      .ing_all_line_c1       (line_c1),
      .trk_rgt_pending       (pending),
      .trk_rgt_retire        (retire),
      .trk_rgt_line_addr     (entry_line_addr),
      .rgt_mm_ar_valid       (mm_ar_valid),
      .mm_rgt_ar_ready       (mm_ar_ready),
      .rgt_mm_ar_id          (mm_ar_id),
      .rgt_mm_ar_addr        (mm_ar_addr),
      .rgt_mm_ar_len         (mm_ar_len),
      .rgt_mm_ar_size        (mm_ar_size),
      .rgt_mm_ar_burst       (mm_ar_burst),
      .rgt_mm_ar_lock        (mm_ar_lock),
      .rgt_mm_ar_cache       (mm_ar_cache),
      .rgt_mm_ar_prot        (mm_ar_prot),
      .rgt_mm_ar_hint        (mm_ar_hint),
      .rgt_mm_ar_range       (mm_ar_range)
  );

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

  // REFERENCE ADDRESS RULES
  // Each beat address comes from the AXI burst formulas, and the AR covers
  // every line between its lowest and highest beat line, or its whole wrap
  // container.
  function automatic int unsigned beat_bytes(input request_t r);
    return 1 << ((r.size > 6) ? 6 : r.size);
  endfunction

  function automatic bit wrap_legal(input request_t r);
    return r.burst == 2 && (r.len == 1 || r.len == 3 || r.len == 7 || r.len == 15);
  endfunction

  function automatic longint unsigned beat_address(input request_t r, input int beat);
    longint unsigned bytes;
    longint unsigned aligned;
    longint unsigned total;
    longint unsigned lower;
    bytes   = beat_bytes(r);
    aligned = (r.addr / bytes) * bytes;
    if (beat == 0 || r.burst == 0) return r.addr;
    if (wrap_legal(r)) begin
      total = bytes * (r.len + 1);
      lower = (r.addr / total) * total;
      return lower + ((aligned - lower + beat * bytes) % total);
    end
    return aligned + beat * bytes;
  endfunction

  function automatic void read_lines(input request_t r, output longint unsigned lowest,
                                     output longint unsigned highest);
    longint unsigned total;
    longint unsigned line;
    if (wrap_legal(r)) begin
      total   = beat_bytes(r) * (r.len + 1);
      lowest  = ((r.addr / total) * total) >> 6;
      highest = ((r.addr / total) * total + total - 1) >> 6;
    end else begin
      lowest  = r.addr >> 6;
      highest = r.addr >> 6;
      for (int beat = 1; beat <= int'(r.len); beat++) begin
        line = beat_address(r, beat) >> 6;
        if (line < lowest) lowest = line;
        if (line > highest) highest = line;
      end
    end
  endfunction

  function automatic bit read_covers(input request_t r, input longint unsigned line_addr);
    longint unsigned lowest;
    longint unsigned highest;
    read_lines(r, lowest, highest);
    return line_addr >= lowest && line_addr <= highest;
  endfunction

  // The range is cut at the end of the AR's page.
  function automatic line_range_t read_range(input request_t r);
    longint unsigned lowest;
    longint unsigned highest;
    longint unsigned page_first;
    line_range_t range;
    read_lines(r, lowest, highest);
    page_first = (r.addr >> 12) << 6;
    if (highest > page_first + 63) highest = page_first + 63;
    range.page  = PAGE_W'(r.addr >> 12);
    range.first = PAGE_LINE_W'(lowest - page_first);
    range.last  = PAGE_LINE_W'(highest - page_first);
    return range;
  endfunction

  // STIMULUS
  longint unsigned page_base[NumPages];

  function automatic longint unsigned random_line();
    int unsigned index;
    index = ($urandom_range(99) < 70) ? $urandom_range(7) : $urandom_range(63);
    return (page_base[$urandom_range(NumPages-1)] >> 6) + index;
  endfunction

  function automatic request_t random_request();
    request_t r;
    int unsigned choice;
    longint unsigned bytes;
    longint unsigned offset;
    r.id   = $urandom_range(255);
    r.size = ($urandom_range(99) < 70) ? 6 : $urandom_range(5);
    if ($urandom_range(99) < 3) r.size = 7;
    choice  = $urandom_range(99);
    r.burst = (choice < 60) ? 1 : (choice < 75) ? 0 : (choice < 95) ? 2 : 3;
    if (r.burst == 2 && $urandom_range(99) < 85) begin
      r.len = (1 << $urandom_range(1, 4)) - 1;
    end else begin
      choice = $urandom_range(99);
      r.len = (choice < 60) ?
          $urandom_range(3) : (choice < 95) ? $urandom_range(4, 15) : $urandom_range(16, 255);
    end
    bytes  = beat_bytes(r);
    offset = ($urandom_range(99) < 70) ? $urandom_range(511) : $urandom_range(4095);
    if (wrap_legal(r)) offset = (offset / bytes) * bytes;

    // Keep INCR bursts inside their page, as AXI requires.
    if (r.burst != 0 && !wrap_legal(r)) begin
      while (r.len > 0 && ((offset / bytes) * bytes + r.len * bytes) > 4095) begin
        r.len = r.len / 2;
      end
    end
    r.addr  = page_base[$urandom_range(NumPages-1)] + offset;
    r.cache = $urandom_range(15);
    r.prot  = $urandom_range(7);
    r.lock  = 1'($urandom_range(1));
    r.user  = {$urandom, $urandom};
    return r;
  endfunction

  function automatic request_t line_request(input longint unsigned line_addr);
    request_t r;
    r.id = $urandom_range(255);
    r.addr = line_addr << 6;
    r.len = 0;
    r.size = 6;
    r.burst = 1;
    r.cache = 0;
    r.prot = 0;
    r.lock = 0;
    r.user = {$urandom, $urandom};
    return r;
  endfunction

  // MODEL STATE
  // Writes in acceptance order, each ingress holding register, the tracker
  // entries and the line in C1, as they stand in the cycle being driven.
  write_t writes[$];
  int active[$];  // writes not yet landed
  int held[NUM_PORTS];  // write in the holding register, or -1
  int entry_write[NUM_ENTRIES];  // write in the entry, or -1
  int entry_land[NUM_ENTRIES];
  bit entry_early_drop[NUM_ENTRIES];  // pending falls in the retire cycle
  int entry_free_from[NUM_ENTRIES];
  longint unsigned entry_addr[NUM_ENTRIES];
  int c1_write;
  int c0_write;  // write entering C0 in the cycle being driven
  int busy_entries;
  int rr_pointer;

  read_t reads[$];
  request_t ar_plan[$];
  int last_issue_cycle;
  int last_ar_cycle;
  request_t last_ar;

  // Coverage counts.
  int reads_issued;
  int reads_waited;
  int reads_on_held;  // a required write was held when the AR was taken
  int held_takes;
  int capture_takes;  // a held write in range entered C0 in the capture cycle
  int held_cycles;
  int early_drops;

  // Read hint model: the entry each AR fills, the decisions still to come
  // back, the commit that flips the bank, and what the directed cases force.
  int fill_count;
  int offer_read;  // read offered in the observed cycle, or -1
  decision_plan_t decisions_due[$];
  bit bank_next;
  logic [NUM_PARTITIONS-1:0] shrink_next;
  int commit_cycle;  // cycle of the planned commit, or -1
  logic [NUM_PARTITIONS-1:0] commit_mask;
  int lock_end;  // last cycle the shrink is shown
  int lock_length;
  int forced_delay;  // added decision cycles, or -1 for random
  int forced_take;  // 1 takes every offer, -1 is random
  int forced_ready;  // memory ready, or -1 for the normal stimulus
  int forced_hint;  // READ_HINT, or -1 for the phase's own
  int forced_partition[$];  // directed decisions in order
  bit forced_epoch[$];
  bit hint_block;  // no random commits

  // Read hint coverage.
  int eligible_reads;
  int plain_reads;
  int hinted_leaves;
  int late_decisions;
  int other_decisions;
  int cleared_in_write;  // decision cleared in its own write cycle
  int cleared_in_gate;  // stored hint cleared later
  int masked_at_leave;  // AR left in the first cycle of its clear
  int full_eligible;  // cycles with eight eligible ARs queued
  int watch_full;  // cycles with every entry watched

  // Directed hint cases.
  int hint_case;
  int hint_step;
  bit hint_base;
  bit hint_other;
  int hint_first_take;

  // Directed reads on held writes.
  int directed_case;
  int directed_step;
  int directed_start;
  int directed_write;
  int directed_entry;
  bit directed_block;

  task automatic reset_model();
    // A reset drops every write in flight, so none of them is waited for.
    foreach (writes[n]) begin
      if (writes[n].retire_cycle < 0) writes[n].retire_cycle = cycle;
    end
    active.delete();
    for (int p = 0; p < NUM_PORTS; p++) held[p] = -1;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      entry_write[i] = -1;
      entry_free_from[i] = 0;
      entry_early_drop[i] = 0;
    end
    c1_write = -1;
    c0_write = -1;
    busy_entries = 0;
    rr_pointer = 0;
    reads.delete();
    ar_plan.delete();
    last_issue_cycle = 0;
    last_ar_cycle = -1;
    fill_count = 0;
    offer_read = -1;
    decisions_due.delete();
    bank_next = 1'b0;
    shrink_next = '0;
    commit_cycle = -1;
    commit_mask = '0;
    lock_end = -1;
  endtask

  initial begin
    for (int p = 0; p < NumPages; p++) begin
      page_base[p] = {$urandom_range(32'hFFFF), $urandom} & 48'hFFFF_FFFF_F000;
    end

    // The second page differs from the first in the top address bit only.
    page_base[1] = page_base[0] ^ (48'h1 << (ADDR_W - 1));
    cycle = 0;
    directed_case = 0;
    directed_step = 0;
    directed_block = 0;
    hint_case = 0;
    hint_step = 0;
    hint_block = 0;
    forced_delay = -1;
    forced_take = -1;
    forced_ready = -1;
    forced_hint = -1;
    reset_model();
    init_done = 1'b0;
    s_axi_arvalid = 1'b0;
    read_hint = 1'b0;
    active_bank = 1'b0;
    shrink = '0;
    take_roll = 1'b0;
    decision = '0;
    mm_ar_ready = 1'b0;
    take_held = '0;
    take_index = '0;
    held_valid = '0;
    held_line_addr = '0;
    line_c1 = '0;
    pending = '0;
    retire = '0;
    entry_line_addr = '0;
  end

  // READ CHECKS
  task automatic take_ar();
    read_t rd;
    bit on_held;
    rd.request = '{
        id: s_axi_arid,
        addr: s_axi_araddr,
        len: s_axi_arlen,
        size: s_axi_arsize,
        burst: s_axi_arburst,
        cache: s_axi_arcache,
        prot: s_axi_arprot,
        lock: s_axi_arlock,
        user: s_axi_aruser
    };
    rd.cycle = cycle;
    rd.eligible = read_hint;
    rd.slot = fill_count % AR_QUEUE_DEPTH;
    rd.range = read_range(rd.request);
    rd.take_cycle = -1;
    rd.decision_cycle = -1;
    rd.hint = '0;
    rd.epoch = 1'b0;
    rd.cleared_cycle = -1;
    fill_count++;
    on_held = 0;
    foreach (active[j]) begin
      write_t w;
      w = writes[active[j]];
      if (read_covers(rd.request, w.line_addr)) begin
        if (w.accept_cycle < cycle) begin
          rd.required.push_back(active[j]);
          if (w.entry_cycle < 0) on_held = 1;
        end else if (w.accept_cycle == cycle) begin
          rd.optional.push_back(active[j]);
        end
      end
    end
    if (rd.required.size() > 0) reads_waited++;
    if (on_held) reads_on_held++;
    reads.push_back(rd);
    last_ar_cycle = cycle;
    last_ar = rd.request;
  endtask

  task automatic take_mm_ar();
    read_t rd;
    hint_t expected;
    rd = reads.pop_front();
    expected = '0;
    if (rd.eligible && rd.cleared_cycle < 0) expected = rd.hint;
    check(mm_ar_hint == expected, $sformatf(
          "AR of cycle %0d sent with hint %h, expected %h (eligible %0b, decided %0d, cleared %0d)",
          rd.cycle,
          mm_ar_hint,
          expected,
          rd.eligible,
          rd.decision_cycle,
          rd.cleared_cycle
          ));
    check(mm_ar_range == rd.range, $sformatf(
          "AR of cycle %0d sent with range %h, expected %h", rd.cycle, mm_ar_range, rd.range));
    if (rd.eligible) eligible_reads++;
    else plain_reads++;
    if (expected.valid) hinted_leaves++;
    if (rd.eligible && rd.hint.valid && rd.cleared_cycle == cycle) masked_at_leave++;
    check(
        mm_ar_id == AXI_ID_W'(rd.request.id) && mm_ar_addr == ADDR_W'(rd.request.addr)
            && mm_ar_len == AXI_LEN_W'(rd.request.len) && mm_ar_size == AXI_SIZE_W'(rd.request.size)
            && mm_ar_burst == AXI_BURST_W'(rd.request.burst)
            && mm_ar_lock == rd.request.lock && mm_ar_cache == AXI_CACHE_W'(rd.request.cache)
            && mm_ar_prot == AXI_PROT_W'(rd.request.prot),
        $sformatf("AR of cycle %0d sent with other fields (addr %h)", rd.cycle, mm_ar_addr));
    foreach (rd.required[j]) begin
      write_t w;
      w = writes[rd.required[j]];
      check(w.retire_cycle >= 0 && w.retire_cycle < cycle, $sformatf(
            "AR of cycle %0d sent before write %0d (line %h, port %0d, accepted %0d) landed",
            rd.cycle,
            rd.required[j],
            w.line_addr,
            w.port,
            w.accept_cycle
            ));
    end
    last_issue_cycle = cycle;
    reads_issued++;
  endtask

  // Once every write the head AR waits for, or may wait for, has landed, the
  // AR must be offered within ReadBound cycles.
  task automatic check_read_progress();
    int ready_from;
    if (reads.size() == 0) return;
    ready_from = reads[0].cycle + 3;
    if (last_issue_cycle + 1 > ready_from) ready_from = last_issue_cycle + 1;
    if (reads[0].eligible) begin
      if (reads[0].decision_cycle < 0) return;
      if (reads[0].decision_cycle + 1 > ready_from) ready_from = reads[0].decision_cycle + 1;
    end
    foreach (reads[0].required[j]) begin
      int landed;
      landed = writes[reads[0].required[j]].retire_cycle;
      if (landed < 0) return;
      if (landed + 1 > ready_from) ready_from = landed + 1;
    end
    foreach (reads[0].optional[j]) begin
      int landed;
      landed = writes[reads[0].optional[j]].retire_cycle;
      if (landed < 0) return;
      if (landed + 1 > ready_from) ready_from = landed + 1;
    end
    if (cycle > ready_from + ReadBound) begin
      check(mm_ar_valid, $sformatf("AR of cycle %0d held without cause", reads[0].cycle));
    end
  endtask

  // READ HINT CHECKS
  // The offer and the watch of the observed cycle follow from the model as it
  // stood at the end of the cycle before.
  task automatic check_offer_and_watch();
    logic [AR_QUEUE_DEPTH-1:0] expected_watch;
    int eligible_count;
    offer_read = -1;
    foreach (reads[i]) begin
      if (offer_read < 0 && reads[i].eligible && reads[i].take_cycle < 0) offer_read = i;
    end
    check(read_valid == (offer_read >= 0), $sformatf(
          "offer to C0 valid %0b, expected %0b", read_valid, offer_read >= 0));
    if (offer_read >= 0 && read_valid) begin
      read_t rd;
      read_request_t expected;
      rd = reads[offer_read];
      expected = '{
          slot: AR_SLOT_W'(rd.slot),
          line_addr: LINE_ADDR_W'(rd.request.addr >> 6),
          span: rd.range.last - rd.range.first,
          arid: AXI_ID_W'(rd.request.id),
          user: rd.request.user,
          arprot: AXI_PROT_W'(rd.request.prot),
          arcache: AXI_CACHE_W'(rd.request.cache)
      };
      check(read_offer == expected, $sformatf(
            "AR of cycle %0d offered as %h, expected %h", rd.cycle, read_offer, expected));
    end

    expected_watch = '0;
    eligible_count = 0;
    foreach (reads[i]) begin
      if (reads[i].eligible) eligible_count++;
      if (reads[i].eligible && (reads[i].decision_cycle < 0
          || (reads[i].hint.valid && reads[i].cleared_cycle < 0))) begin
        expected_watch[reads[i].slot] = 1'b1;
        check(watch_range[reads[i].slot] == reads[i].range, $sformatf(
              "entry %0d watched with range %h, expected %h",
              reads[i].slot,
              watch_range[reads[i].slot],
              reads[i].range
              ));
      end
    end
    check(watch == expected_watch, $sformatf("watch %b, expected %b", watch, expected_watch));
    if (eligible_count == AR_QUEUE_DEPTH) full_eligible++;
    if (watch == '1) watch_full++;
  endtask

  // Decisions come back in take order, at most one a cycle, DecisionLatency
  // cycles after the take or later.
  task automatic apply_take();
    int extra;
    int due;
    if (!read_take) return;
    if (offer_read < 0) begin
      check(0, "C0 took an AR that the model does not offer");
      return;
    end
    reads[offer_read].take_cycle = cycle;
    if (forced_delay >= 0) begin
      extra = forced_delay;
    end else begin
      extra = ($urandom_range(99) < 60) ?
          0 : ($urandom_range(99) < 75) ? $urandom_range(1, 10) : $urandom_range(11, 40);
    end
    due = cycle + DecisionLatency + extra;
    if (decisions_due.size() > 0 && due <= decisions_due[$].due) due = decisions_due[$].due + 1;
    if (due > cycle + DecisionLatency) late_decisions++;
    decisions_due.push_back('{slot: reads[offer_read].slot, due: due});
    if (hint_case == 1 && hint_step == 1 && hint_first_take < 0) hint_first_take = cycle;
  endtask

  task automatic apply_decision();
    int found;
    if (!decision.valid) return;
    if (decision.port != PORT_W'(GatePort)) begin
      other_decisions++;
      return;
    end
    found = -1;
    foreach (reads[i]) begin
      if (found < 0 && reads[i].eligible && reads[i].take_cycle >= 0
          && reads[i].decision_cycle < 0 && reads[i].slot == int'(decision.slot)) begin
        found = i;
      end
    end
    if (found < 0) begin
      check(0, $sformatf("decision for entry %0d, where no AR waits", decision.slot));
      return;
    end
    reads[found].decision_cycle = cycle;
    reads[found].hint = decision.hint;
    reads[found].epoch = decision.epoch;
  endtask

  // A hint is cleared in every cycle in which its partition shrinks and its
  // epoch is not the active bank, the decision's own cycle included.
  task automatic update_clears();
    foreach (reads[i]) begin
      if (reads[i].decision_cycle >= 0 && reads[i].hint.valid && reads[i].cleared_cycle < 0
          && shrink[reads[i].hint.partition] && reads[i].epoch != active_bank) begin
        reads[i].cleared_cycle = cycle;
        if (cycle == reads[i].decision_cycle) cleared_in_write++;
        else cleared_in_gate++;
      end
    end
  endtask

  // CLASSIFY AND RECONFIGURATION STIMULUS
  function automatic hint_t random_hint();
    hint_t hint;
    hint = '0;
    if ($urandom_range(99) < 70) begin
      hint.valid = 1'b1;
      hint.home = 1'($urandom_range(1));
      hint.slice = SLICE_W'($urandom);
      hint.partition = ($urandom_range(99) < 80) ?
          PARTITION_W'($urandom_range(HintPartitions - 1)) : PARTITION_W'($urandom);
      hint.way_mask = WAY_W'($urandom_range(1, 16'hFFFF));
    end
    return hint;
  endfunction

  // Plans cycle + 1. A commit in cycle t flips the bank and raises the
  // shrink bits from t+1 until the lock ends.
  task automatic plan_hints();
    int next = cycle + 1;
    read_decision_t planned;
    logic hint_enable;

    if (commit_cycle < 0 && !hint_block && next > lock_end + 1 && $urandom_range(99) < 2) begin
      commit_cycle = next;
      commit_mask  = '0;
      for (int p = 0; p < HintPartitions; p++) commit_mask[p] = 1'($urandom_range(1));
      if ($urandom_range(99) < 10) commit_mask[$urandom_range(NUM_PARTITIONS-1)] = 1'b1;
      lock_length = $urandom_range(1, 40);
    end
    if (commit_cycle >= 0 && next == commit_cycle + 1) begin
      bank_next = !bank_next;
      shrink_next = commit_mask;
      lock_end = next + lock_length - 1;
      commit_cycle = -1;
    end else if (next > lock_end) begin
      shrink_next = '0;
    end

    planned = read_decision_t'({$urandom, $urandom});
    planned.valid = 1'b0;
    if (decisions_due.size() > 0 && decisions_due[0].due <= next) begin
      decision_plan_t due;
      due = decisions_due.pop_front();
      planned.valid = 1'b1;
      planned.port = PORT_W'(GatePort);
      planned.slot = AR_SLOT_W'(due.slot);
      planned.hint = random_hint();
      planned.epoch = ($urandom_range(99) < 75) ? bank_next : !bank_next;
      if (forced_partition.size() > 0) begin
        planned.hint.valid = 1'b1;
        planned.hint.way_mask = WAY_W'($urandom_range(1, 16'hFFFF));
        planned.hint.partition = PARTITION_W'(forced_partition.pop_front());
        planned.epoch = forced_epoch.pop_front();
      end
    end else if ($urandom_range(99) < 20) begin
      planned.valid = 1'b1;
      planned.port  = PORT_W'(1 - GatePort);
      planned.hint  = random_hint();
    end

    if (forced_hint >= 0) begin
      hint_enable = 1'(forced_hint);
    end else if (cycle >= StimulusEnd) begin
      hint_enable = 1'b0;
    end else begin
      case ((next / HintPhaseCycles) % 3)
        0: hint_enable = 1'b0;
        1: hint_enable = 1'b1;
        default: hint_enable = 1'($urandom_range(1));
      endcase
    end

    decision <= planned;
    active_bank <= bank_next;
    shrink <= shrink_next;
    read_hint <= hint_enable;
    take_roll <= (forced_take >= 0) ? 1'(forced_take) : ($urandom_range(99) < 65);
  endtask

  // WRITE MODEL
  // The ingress arbiter ranks held writes before new ones, the older held
  // write first, and two new writes by the round-robin pointer. The first
  // enters C0 when an entry is free, and every other one is held.
  function automatic int free_entry(input int limit);
    int candidates[$];
    if (busy_entries >= limit) return -1;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      if (entry_write[i] < 0 && entry_free_from[i] <= cycle + 1) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic int landing_delay();
    int unsigned choice;
    choice = $urandom_range(99);
    if (choice < 40) return $urandom_range(3);
    if (choice < 90) return $urandom_range(4, 60);
    return $urandom_range(61, 300);
  endfunction

  // Plans cycle + 1: retirements, the C1 line, the entries that become
  // pending, then acceptance and C0.
  task automatic plan_writes(input bit [NUM_PORTS-1:0] accept,
                             input longint unsigned accept_line[NUM_PORTS], input bit allow_free,
                             input int limit);
    int next = cycle + 1;
    int candidates[$];
    int index;
    int accepted;
    logic [NUM_ENTRIES-1:0] pending_next;
    logic [NUM_ENTRIES-1:0] retire_next;
    logic [NUM_PORTS-1:0] take_held_next;
    logic [NUM_PORTS-1:0] held_valid_next;
    logic [NUM_PORTS-1:0][LINE_ADDR_W-1:0] held_addr_next;
    line_t c1_next;

    // Landing
    retire_next  = '0;
    pending_next = '0;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      int n;
      n = entry_write[i];
      if (n >= 0 && writes[n].entry_cycle + 2 <= next) begin
        entry_addr[i] = writes[n].line_addr;
        if (entry_land[i] == next) begin
          retire_next[i] = 1'b1;
          writes[n].retire_cycle = next;
          pending_next[i] = !entry_early_drop[i];
          if (entry_early_drop[i]) early_drops++;
          entry_write[i] = -1;
          entry_free_from[i] = next + 1;
          busy_entries--;
        end else begin
          pending_next[i] = 1'b1;
        end
      end
    end
    for (int j = active.size() - 1; j >= 0; j--) begin
      if (writes[active[j]].retire_cycle >= 0) active.delete(j);
    end

    // C1
    c1_write = c0_write;
    c1_next = '0;
    c1_next.index = INDEX_W'($urandom);
    c1_next.line_addr = {$urandom, $urandom};

    // An AR in C1 has valid low and read high, and no gate may wait for it.
    c1_next.read = 1'($urandom_range(1));
    if (c1_write >= 0) begin
      c1_next.valid = 1'b1;
      c1_next.read = 1'b0;
      c1_next.index = INDEX_W'(writes[c1_write].index);
      c1_next.line_addr = LINE_ADDR_W'(writes[c1_write].line_addr);
      c1_next.port = PORT_W'(writes[c1_write].port);
    end

    // Holding registers as they stand before this cycle's entry
    for (int p = 0; p < NUM_PORTS; p++) begin
      held_valid_next[p] = held[p] >= 0;
      held_addr_next[p]  = (held[p] >= 0) ? LINE_ADDR_W'(writes[held[p]].line_addr)
          : LINE_ADDR_W'({$urandom, $urandom});
      if (held[p] >= 0) held_cycles++;
    end

    // Acceptance, only on a port whose holding register is empty. Write
    // numbers follow acceptance order, so they rank two held writes.
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (held[p] >= 0) begin
        candidates.push_back(held[p]);
      end
    end
    if (candidates.size() == 2 && candidates[1] < candidates[0]) begin
      candidates.reverse();
    end
    accepted = 0;
    for (int k = 0; k < NUM_PORTS; k++) begin
      int p;
      p = (rr_pointer + k) % NUM_PORTS;
      if (accept[p] && held[p] < 0) begin
        write_t w;
        w.line_addr = accept_line[p];
        w.port = p;
        w.accept_cycle = next;
        w.entry_cycle = -1;
        w.index = -1;
        w.retire_cycle = -1;
        writes.push_back(w);
        active.push_back(writes.size() - 1);
        candidates.push_back(writes.size() - 1);
        accepted++;
      end
    end
    if (accepted == NUM_PORTS) rr_pointer = 1 - rr_pointer;

    // C0
    take_held_next = '0;
    c0_write = -1;
    index = allow_free ? free_entry(limit) : -1;
    if (candidates.size() > 0 && index >= 0) begin
      int n;
      n = candidates.pop_front();
      c0_write = n;
      writes[n].entry_cycle = next;
      writes[n].index = index;
      entry_write[index] = n;
      entry_land[index] = next + 3 + landing_delay();
      entry_early_drop[index] = ($urandom_range(99) < 30);
      busy_entries++;
      if (held[writes[n].port] == n) begin
        take_held_next[writes[n].port] = 1'b1;
        held[writes[n].port] = -1;
        held_takes++;
        if (last_ar_cycle == cycle && read_covers(last_ar, writes[n].line_addr)) capture_takes++;
      end
    end
    foreach (candidates[j]) begin
      held[writes[candidates[j]].port] = candidates[j];
    end

    // Drive
    take_held <= take_held_next;
    take_index <= (index >= 0) ? INDEX_W'(index) : INDEX_W'($urandom);
    held_valid <= held_valid_next;
    held_line_addr <= held_addr_next;
    line_c1 <= c1_next;
    pending <= pending_next;
    retire <= retire_next;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      if (pending_next[i]) begin
        entry_line_addr[i] <= LINE_ADDR_W'(entry_addr[i]);
      end else begin
        entry_line_addr[i] <= LINE_ADDR_W'({$urandom, $urandom});
      end
    end
  endtask

  // DIRECTED READS ON HELD WRITES
  // With no entry free, a write is held on one port. An AR to its line is
  // taken, and the held write enters C0 some cycles after the AR (0, 1, 2 or
  // 20), lands DirectedLanding cycles later, and the AR must wait for it.
  function automatic int directed_delay(input int which);
    return (which % NumDelays == 3) ? 20 : which % NumDelays;
  endfunction

  // MAIN LOOP
  // Outputs are read before the edge updates them, and inputs are driven
  // with nonblocking assignments, so the model sees what the design saw.
  always @(posedge clk) begin
    bit [NUM_PORTS-1:0] accept;
    longint unsigned accept_line[NUM_PORTS];
    bit allow_free;
    int limit;
    bit ar_hs;
    bit init_next;

    if (!rst_n) begin
      reset_model();
      init_done <= 1'b0;
      s_axi_arvalid <= 1'b0;
      read_hint <= 1'b0;
      active_bank <= 1'b0;
      shrink <= '0;
      take_roll <= 1'b0;
      decision <= '0;
      take_held <= '0;
      held_valid <= '0;
      line_c1 <= '0;
      pending <= '0;
      retire <= '0;
    end else begin
      // Observed cycle
      check(!s_axi_arready || init_done, "ARREADY before init_done");
      check(s_axi_arready == (init_done && reads.size() < AR_QUEUE_DEPTH), $sformatf(
            "ARREADY %0b with %0d reads queued", s_axi_arready, reads.size()));
      check_offer_and_watch();
      ar_hs = s_axi_arvalid && s_axi_arready;
      if (ar_hs) take_ar();
      apply_take();
      apply_decision();
      update_clears();
      check_read_progress();
      if (mm_ar_valid && mm_ar_ready) begin
        if (reads.size() == 0) check(0, "AR to memory with none taken");
        else take_mm_ar();
      end

      // Next cycle
      init_next = (cycle > InitCycles && cycle < ResetCycle) || (cycle > ResetCycle + InitCycles);
      accept = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        accept_line[p] = random_line();
        if (cycle < StimulusEnd && init_next) accept[p] = ($urandom_range(99) < 55);
      end
      if (cycle < StimulusEnd) begin
        while (ar_plan.size() < 2 && $urandom_range(99) < 25) ar_plan.push_back(random_request());
        allow_free = ($urandom_range(99) < 88);
        limit = ((cycle / PhaseCycles) % 2 == 1) ? TightLimit : NUM_ENTRIES;
      end else begin
        if (cycle >= DirectedStart) drive_directed(accept, accept_line);
        if (directed_case >= DirectedCases) drive_hint_directed();
        allow_free = !directed_block;
        limit = NUM_ENTRIES;
      end
      plan_writes(accept, accept_line, allow_free, limit);
      plan_hints();

      init_done <= init_next;
      if (forced_ready >= 0) mm_ar_ready <= 1'(forced_ready);
      else mm_ar_ready <= (cycle >= StimulusEnd) || ($urandom_range(99) < 70);
      if (!s_axi_arvalid || ar_hs) begin
        if (ar_plan.size() > 0 && (cycle >= StimulusEnd || $urandom_range(99) < 60)) begin
          request_t r;
          r = ar_plan.pop_front();
          s_axi_arvalid <= 1'b1;
          s_axi_arid <= AXI_ID_W'(r.id);
          s_axi_araddr <= ADDR_W'(r.addr);
          s_axi_arlen <= AXI_LEN_W'(r.len);
          s_axi_arsize <= AXI_SIZE_W'(r.size);
          s_axi_arburst <= AXI_BURST_W'(r.burst);
          s_axi_arlock <= r.lock;
          s_axi_arcache <= AXI_CACHE_W'(r.cache);
          s_axi_arprot <= AXI_PROT_W'(r.prot);
          s_axi_aruser <= r.user;
        end else begin
          s_axi_arvalid <= 1'b0;
        end
      end
    end
    cycle++;
  end

  // Steps of one directed case, counted in the cycle being planned.
  task automatic drive_directed(inout bit [NUM_PORTS-1:0] accept,
                                inout longint unsigned accept_line[NUM_PORTS]);
    int port;
    int delay;
    int next = cycle + 1;
    if (directed_case >= DirectedCases) return;
    port  = directed_case / NumDelays;
    delay = directed_delay(directed_case);
    case (directed_step)
      // Quiet: every write landed and every read sent.
      0: begin
        if (active.size() == 0 && reads.size() == 0 && ar_plan.size() == 0 && !s_axi_arvalid
            && held[0] < 0 && held[1] < 0 && c0_write < 0) begin
          directed_block = 1;
          directed_start = next;
          directed_step  = 1;
        end
      end
      // The write is accepted with no entry free and is held.
      1: begin
        accept[port] = 1'b1;
        accept_line[port] = random_line();
        directed_write = writes.size();
        directed_step = 2;
      end
      // The AR to its line is offered so that it is taken in cycle
      // directed_start + DirectedHold, and the write enters C0 delay cycles later.
      2: begin
        if (next == directed_start + DirectedHold) begin
          ar_plan.push_back(line_request(writes[directed_write].line_addr));
        end
        if (next == directed_start + DirectedHold + delay) begin
          directed_block = 0;
          directed_step  = 3;
        end
      end
      3: begin
        check(writes[directed_write].entry_cycle == next - 1, $sformatf(
              "directed write on port %0d entered C0 in cycle %0d, planned %0d",
              port,
              writes[directed_write].entry_cycle,
              next - 1
              ));
        directed_entry = writes[directed_write].index;
        entry_land[directed_entry] = next + DirectedLanding;
        directed_step = 4;
      end
      // The AR leaves only after the held write has landed.
      4: begin
        if (reads.size() == 0 && ar_plan.size() == 0 && !s_axi_arvalid) begin
          check(
              writes[directed_write].retire_cycle >= 0 && last_issue_cycle
                > writes[directed_write].retire_cycle,
              $sformatf(
              "directed read on port %0d's held write (delay %0d) sent in cycle %0d, landed %0d",
              port,
              delay,
              last_issue_cycle,
              writes[directed_write].retire_cycle
              ));
          directed_case++;
          directed_step = 0;
        end
      end
      default: directed_step = 0;
    endcase
  endtask

  // DIRECTED HINT CASES
  // Case 0 fills all eight entries with eligible ARs while the memory port is
  // not ready and every decision comes back 25 cycles late. Case 1 commits in
  // the decision cycle of the first of four ARs, all hinted: the first leaves
  // in the first cycle of the shrink, the second is decided in that cycle,
  // the third has the new epoch and the fourth another partition, so only the
  // last two keep their hints.
  function automatic bit hint_quiet();
    return reads.size() == 0 && ar_plan.size() == 0 && !s_axi_arvalid
        && decisions_due.size() == 0 && active.size() == 0 && commit_cycle < 0
        && cycle > lock_end + 1;
  endfunction

  task automatic drive_hint_directed();
    bit all_decided;
    if (hint_case >= HintCases) return;
    case (hint_step)
      0: begin
        if (hint_quiet()) begin
          hint_block  = 1;
          forced_hint = 1;
          forced_take = 1;
          if (hint_case == 0) begin
            forced_ready = 0;
            forced_delay = 25;
            for (int n = 0; n <= AR_QUEUE_DEPTH; n++)
            ar_plan.push_back(line_request(random_line()));
          end else begin
            forced_ready = 1;
            forced_delay = 0;
            hint_base = bank_next;
            hint_first_take = -1;
            forced_partition = '{
                ShrinkPartition,
                ShrinkPartition,
                ShrinkPartition,
                ShrinkPartition + 1
            };
            // The other bank goes through a bit variable, because Verilator
            // kept the upper bits of a negation written into a queue literal.
            hint_other = !hint_base;
            forced_epoch = '{hint_base, hint_base, hint_other, hint_base};
            for (int n = 0; n < 4; n++) ar_plan.push_back(line_request(random_line()));
          end
          hint_step = 1;
        end
      end
      1: begin
        if (hint_case == 0) begin
          all_decided = reads.size() == AR_QUEUE_DEPTH;
          foreach (reads[i]) if (reads[i].decision_cycle < 0) all_decided = 0;
          if (all_decided) begin
            forced_ready = 1;
            hint_step = 2;
          end
        end else if (hint_first_take >= 0) begin
          commit_cycle = hint_first_take + DecisionLatency;
          commit_mask = '0;
          commit_mask[ShrinkPartition] = 1'b1;
          lock_length = 30;
          hint_step = 2;
        end
      end
      2: begin
        if (hint_quiet()) begin
          hint_block   = 0;
          forced_hint  = -1;
          forced_take  = -1;
          forced_ready = -1;
          forced_delay = -1;
          hint_case++;
          hint_step = 0;
        end
      end
      default: hint_step = 0;
    endcase
  endtask

  // RESULT
  initial begin
    repeat (MaxCycles) @(posedge clk);
    #1;
    check(reads.size() == 0, $sformatf("%0d reads never sent", reads.size()));
    check(directed_case == DirectedCases, $sformatf(
          "only %0d of %0d directed reads finished", directed_case, DirectedCases));
    check(reads_waited > 100 && reads_on_held > 10 && capture_takes > 0 && early_drops > 0,
          "a traffic case was never seen");
    check(hint_case == HintCases, $sformatf(
          "only %0d of %0d directed hint cases finished", hint_case, HintCases));
    check(
        eligible_reads > 100 && plain_reads > 100 && hinted_leaves > 0 && late_decisions > 0
              && other_decisions > 0,
        "a read hint case was never seen");
    check(cleared_in_write > 0 && cleared_in_gate > 0 && masked_at_leave > 0,
          "a shrink clear case was never seen");
    check(full_eligible > 0 && watch_full > 0, "eight eligible entries were never queued");
    $display("reads %0d (%0d waited, %0d on a held write), held takes %0d, capture-cycle takes %0d",
             reads_issued, reads_waited, reads_on_held, held_takes, capture_takes);
    $display("held write cycles %0d, early pending drops %0d", held_cycles, early_drops);
    $display("eligible reads %0d, plain reads %0d, hinted %0d, late decisions %0d", eligible_reads,
             plain_reads, hinted_leaves, late_decisions);
    $display("clears in the write cycle %0d, in the gate %0d, masked at leaving %0d",
             cleared_in_write, cleared_in_gate, masked_at_leave);
    $display("cycles with eight eligible ARs %0d, all watched %0d", full_eligible, watch_full);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_read_gate failed");
    end
    $finish;
  end

endmodule
