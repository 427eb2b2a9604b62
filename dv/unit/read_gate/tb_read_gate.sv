// Random testbench for the read gate with writes held in both ports' holding registers.
module tb_read_gate;
  import bss_pkg::*;

  localparam int MaxCycles = 32000;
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

  typedef struct {
    int unsigned id;
    longint unsigned addr;
    int unsigned len;
    int unsigned size;
    int unsigned burst;
    int unsigned cache;
    int unsigned prot;
    bit lock;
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
  } read_t;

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

  bss_read_gate u_dut (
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
      .rgt_mm_ar_prot        (mm_ar_prot)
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

  function automatic bit read_covers(input request_t r, input longint unsigned line_addr);
    longint unsigned lowest;
    longint unsigned highest;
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
    return line_addr >= lowest && line_addr <= highest;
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
    reset_model();
    init_done = 1'b0;
    s_axi_arvalid = 1'b0;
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
        lock: s_axi_arlock
    };
    rd.cycle = cycle;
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
    rd = reads.pop_front();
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
    if (c1_write >= 0) begin
      c1_next.valid = 1'b1;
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
      ar_hs = s_axi_arvalid && s_axi_arready;
      if (ar_hs) take_ar();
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
        allow_free = !directed_block;
        limit = NUM_ENTRIES;
      end
      plan_writes(accept, accept_line, allow_free, limit);

      init_done   <= init_next;
      mm_ar_ready <= (cycle >= StimulusEnd) || ($urandom_range(99) < 70);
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

  // RESULT
  initial begin
    repeat (MaxCycles) @(posedge clk);
    #1;
    check(reads.size() == 0, $sformatf("%0d reads never sent", reads.size()));
    check(directed_case == DirectedCases, $sformatf(
          "only %0d of %0d directed reads finished", directed_case, DirectedCases));
    check(reads_waited > 100 && reads_on_held > 10 && capture_takes > 0 && early_drops > 0,
          "a traffic case was never seen");
    $display("reads %0d (%0d waited, %0d on a held write), held takes %0d, capture-cycle takes %0d",
             reads_issued, reads_waited, reads_on_held, held_takes, capture_takes);
    $display("held write cycles %0d, early pending drops %0d", held_cycles, early_drops);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_read_gate failed");
    end
    $finish;
  end

endmodule
