// Random-traffic testbench for one port's ingress, the arbiter and the read gate against a transaction model.
module tb_ingress;
  import bss_pkg::*;

  localparam int MaxCycles = 26000;
  localparam int StimulusEnd = MaxCycles - 6000;
  localparam int ResetCycle = 11000;
  localparam int InitCycles = 20;
  localparam int BStallStart = 4000;
  localparam int BStallEnd = 6500;
  localparam int NumPages = 3;
  localparam int ReadBound = 2;  // cycles an AR may sit ready before it must be offered
  localparam int FewIdStart = 7000;  // two IDs and quick retirement, so a B often meets
  localparam int FewIdEnd = 10000;  // the first beat of the next burst of its ID
  localparam int DirectedStart = StimulusEnd + 800;
  localparam int OutsideCases = 3;  // a held write just past the AR's range
  localparam int DirectedCases = OutsideCases + LINE_SIZE_CODE;  // then one inside, per ARSIZE
  localparam int HoldCycles = 300;  // a held write stays unlanded this long
  localparam int OneIdStart = 1500;  // one-line bursts of one ID, back to back
  localparam int OneIdEnd = 3000;
  localparam int OneIdLanding = 8;  // cycles from take to retirement in that stream
  localparam int CrossingCycle = 600;  // directed writes that would cross their page
  localparam int CrossingCases = 5;
  localparam int CrossPercent = 8;  // random INCR writes that would cross their page
  localparam longint unsigned PageBytes = 4096;

  typedef struct {
    int unsigned id;
    longint unsigned addr;
    int unsigned len;
    int unsigned size;
    int unsigned burst;
    int unsigned cache;
    int unsigned prot;
    logic [AWUSER_W-1:0] user;
    int lines[$];  // line in the page of each beat, for directed writes only
  } request_t;

  typedef struct {
    request_t request;
    int lines_taken;
    int lines_retired;
    int resp;
    int record;
    bit answered;
    int b_wait;  // cycles the B could have gone out
    int landed_cycle;  // cycle of the last retirement, or -1
  } burst_t;

  typedef struct {
    int line;  // line number
    int burst;
    line_t expected;  // without its tracker index
    buffer_word_t word;
  } accepted_t;

  typedef struct {
    request_t request;
    int cycle;
    int required[$];  // line numbers the AR must wait for
    int optional[$];  // line numbers it may wait for
  } read_t;

  logic clk;
  logic rst_n;
  int cycle;
  int passed;
  int failed;

  // DUT PORTS
  logic init_done;
  logic s_axi_awvalid;
  logic s_axi_awready;
  logic [AXI_ID_W-1:0] s_axi_awid;
  logic [ADDR_W-1:0] s_axi_awaddr;
  logic [AXI_LEN_W-1:0] s_axi_awlen;
  logic [AXI_SIZE_W-1:0] s_axi_awsize;
  logic [AXI_BURST_W-1:0] s_axi_awburst;
  logic s_axi_awlock;
  logic [AXI_CACHE_W-1:0] s_axi_awcache;
  logic [AXI_PROT_W-1:0] s_axi_awprot;
  logic [AWUSER_W-1:0] s_axi_awuser;
  logic s_axi_wvalid;
  logic s_axi_wready;
  logic [DATA_W-1:0] s_axi_wdata;
  logic [STRB_W-1:0] s_axi_wstrb;
  logic s_axi_wlast;
  logic s_axi_bvalid;
  logic s_axi_bready;
  logic [AXI_ID_W-1:0] s_axi_bid;
  logic [AXI_RESP_W-1:0] s_axi_bresp;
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
  logic active_bank;
  logic free_valid;
  logic [INDEX_W-1:0] free_index;
  retire_event_t [1:0] retire;
  logic hold_empty;
  logic beat_valid;
  beat_t beat;
  buffer_word_t word;
  logic [NUM_PORTS-1:0] arb_beat_valid;
  beat_t [NUM_PORTS-1:0] arb_beat;
  buffer_word_t [NUM_PORTS-1:0] arb_word;
  logic [NUM_PORTS-1:0] arb_hold_empty;
  logic [NUM_PORTS-1:0] accept_valid;
  logic [NUM_PORTS-1:0] held_valid;
  logic [NUM_PORTS-1:0][LINE_ADDR_W-1:0] held_line_addr;
  logic [NUM_PORTS-1:0] take_held;
  logic next_epoch;
  logic take_valid_c0;
  logic [INDEX_W-1:0] take_index_c0;
  line_t line_c1;
  logic dbuf_write_valid_c1;
  logic [INDEX_W-1:0] dbuf_write_index_c1;
  buffer_word_t dbuf_write_word_c1;
  logic [NUM_ENTRIES-1:0] pending;
  logic [NUM_ENTRIES-1:0] retire_pulse;
  logic [NUM_ENTRIES-1:0][LINE_ADDR_W-1:0] pending_line_addr;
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

  bss_ingress #(
      .PORT(0)
  ) u_ingress (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_done         (init_done),
      .s_axi_awvalid     (s_axi_awvalid),
      .s_axi_awready     (s_axi_awready),
      .s_axi_awid        (s_axi_awid),
      .s_axi_awaddr      (s_axi_awaddr),
      .s_axi_awlen       (s_axi_awlen),
      .s_axi_awsize      (s_axi_awsize),
      .s_axi_awburst     (s_axi_awburst),
      .s_axi_awlock      (s_axi_awlock),
      .s_axi_awcache     (s_axi_awcache),
      .s_axi_awprot      (s_axi_awprot),
      .s_axi_awuser      (s_axi_awuser),
      .s_axi_wvalid      (s_axi_wvalid),
      .s_axi_wready      (s_axi_wready),
      .s_axi_wdata       (s_axi_wdata),
      .s_axi_wstrb       (s_axi_wstrb),
      .s_axi_wlast       (s_axi_wlast),
      .s_axi_bvalid      (s_axi_bvalid),
      .s_axi_bready      (s_axi_bready),
      .s_axi_bid         (s_axi_bid),
      .s_axi_bresp       (s_axi_bresp),
      .arb_ing_hold_empty(hold_empty),
      .trk_ing_retire    (retire),
      .ing_arb_beat_valid(beat_valid),
      .ing_arb_beat      (beat),
      .ing_arb_word      (word)
  );

  // Port 1 stays idle, so the arbiter passes port 0's lines in order.
  assign arb_beat_valid = {1'b0, beat_valid};
  assign arb_beat = {beat_t'('0), beat};
  assign arb_word = {buffer_word_t'('0), word};
  assign hold_empty = arb_hold_empty[0];

  bss_ingress_arb u_ingress_arb (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .rcf_ing_active_bank    (active_bank),
      .ing_arb_beat_valid     (arb_beat_valid),
      .ing_arb_beat           (arb_beat),
      .ing_arb_word           (arb_word),
      .arb_ing_hold_empty     (arb_hold_empty),
      .trk_ing_free_valid     (free_valid),
      .trk_ing_free_index     (free_index),
      .ing_all_take_valid_c0  (take_valid_c0),
      .ing_all_take_index_c0  (take_index_c0),
      .ing_trk_accept_valid   (accept_valid),
      .ing_all_line_c1        (line_c1),
      .ing_dbuf_write_valid_c1(dbuf_write_valid_c1),
      .ing_dbuf_write_index_c1(dbuf_write_index_c1),
      .ing_dbuf_write_word_c1 (dbuf_write_word_c1),
      .ing_rgt_held_valid     (held_valid),
      .ing_rgt_held_line_addr (held_line_addr),
      .ing_rgt_take_held      (take_held),
      .ing_cls_next_epoch     (next_epoch),
      .rgt_ing_read_valid     ('0),
      .rgt_ing_read           ('0),
      .ing_rgt_read_take      ()
  );

  bss_read_gate u_read_gate (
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
      .s_axi_aruser          ('0),
      .rgs_rgt_read_hint     (1'b0),
      .rcf_rgt_active_bank   (1'b0),
      .rcf_rgt_shrink        ('0),
      .rgt_ing_read_valid    (),
      .rgt_ing_read          (),
      .ing_rgt_read_take     (1'b0),
      .cls_rgt_decision_c5   ('0),
      .rgt_hgd_watch         (),
      .rgt_hgd_range         (),
      .rgt_mm_ar_hint        (),
      .rgt_mm_ar_range       (),
      .ing_rgt_take_held     (take_held),
      .ing_all_take_index_c0 (take_index_c0),
      .ing_rgt_held_valid    (held_valid),
      .ing_rgt_held_line_addr(held_line_addr),
      .ing_all_line_c1       (line_c1),
      .trk_rgt_pending       (pending),
      .trk_rgt_retire        (retire_pulse),
      .trk_rgt_line_addr     (pending_line_addr),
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
  // Written from the AXI burst formulas (aligned start plus beat size, wrap
  // boundary by division), not from the masks the design uses.
  function automatic bit wrap_legal(input request_t r);
    return r.burst == 2 && (r.len == 1 || r.len == 3 || r.len == 7 || r.len == 15);
  endfunction

  function automatic longint unsigned beat_address(input request_t r, input int beat);
    longint unsigned bytes;
    longint unsigned aligned;
    longint unsigned total;
    longint unsigned lower;
    bytes   = longint'(1) << ((r.size > 6) ? 6 : r.size);
    aligned = (r.addr / bytes) * bytes;
    if (beat == 0 || r.burst == 0) return r.addr;
    if (wrap_legal(r)) begin
      total = bytes * (r.len + 1);
      lower = (r.addr / total) * total;
      return lower + ((aligned - lower + beat * bytes) % total);
    end
    return aligned + beat * bytes;
  endfunction

  // A write beat keeps the page of AWADDR, and only its offset in the page
  // steps, so a burst that would cross the page wraps to its start.
  function automatic longint unsigned write_beat_address(input request_t r, input int beat);
    return (r.addr / PageBytes) * PageBytes + beat_address(r, beat) % PageBytes;
  endfunction

  // Lowest and highest line an AR touches, in its own page.
  function automatic void read_lines(input request_t r, output longint unsigned lowest,
                                     output longint unsigned highest);
    longint unsigned bytes;
    longint unsigned total;
    longint unsigned line;
    bytes = longint'(1) << ((r.size > 6) ? 6 : r.size);
    if (wrap_legal(r)) begin
      total   = bytes * (r.len + 1);
      lowest  = ((r.addr / total) * total) >> 6;
      highest = ((r.addr / total) * total + total - 1) >> 6;
      return;
    end
    lowest  = r.addr >> 6;
    highest = r.addr >> 6;
    for (int beat = 1; beat <= int'(r.len); beat++) begin
      line = beat_address(r, beat) >> 6;
      if (line < lowest) lowest = line;
      if (line > highest) highest = line;
    end
  endfunction

  // STIMULUS
  longint unsigned page_base[NumPages];

  function automatic bit few_ids();
    return (cycle >= FewIdStart && cycle < FewIdEnd) || (cycle >= FewIdStart + ResetCycle
        && cycle < FewIdEnd + ResetCycle && cycle < StimulusEnd);
  endfunction

  function automatic bit one_id();
    return cycle >= OneIdStart && cycle < OneIdEnd;
  endfunction

  function automatic request_t random_request(input bit may_cross);
    request_t r;
    int unsigned choice;
    longint unsigned bytes;
    longint unsigned offset;
    longint unsigned steps;
    if (one_id()) begin
      r.id = 5;
      r.size = 6;
      r.burst = 1;
      r.len = 0;
      r.addr = page_base[$urandom_range(NumPages-1)] + longint'($urandom_range(63)) * 64;
      r.cache = $urandom_range(15);
      r.prot = $urandom_range(7);
      r.user = {$urandom, $urandom};
      return r;
    end
    r.id   = few_ids() ? $urandom_range(1) : $urandom_range(7);
    r.size = ($urandom_range(99) < 75) ? 6 : $urandom_range(5);
    if ($urandom_range(99) < 3) r.size = 7;
    choice  = $urandom_range(99);
    r.burst = (choice < 60) ? 1 : (choice < 75) ? 0 : (choice < 95) ? 2 : 3;
    choice  = $urandom_range(99);
    if (r.burst == 2 && $urandom_range(99) < 85) begin
      r.len = (1 << $urandom_range(1, 4)) - 1;
    end else begin
      r.len = (choice < 60) ? $urandom_range(3) : (choice < 92) ?
          $urandom_range(4, 15) : (choice < 99) ? $urandom_range(16, 63) : 255;
    end
    bytes  = longint'(1) << ((r.size > 6) ? 6 : r.size);
    offset = longint'($urandom_range(4095));
    if (wrap_legal(r)) offset = (offset / bytes) * bytes;
    // Keep INCR bursts inside their page, as AXI requires, except for a few
    // writes that start close enough to the page end to cross it.
    if (r.burst != 0 && !wrap_legal(r)) begin
      if (may_cross && $urandom_range(99) < CrossPercent) begin
        if (r.len == 0) r.len = $urandom_range(1, 15);
        steps  = $urandom_range(1, (r.len < PageBytes / bytes) ? r.len : PageBytes / bytes);
        offset = PageBytes - steps * bytes + $urandom_range(bytes - 1);
      end else begin
        while (r.len > 0 && ((offset / bytes) * bytes + r.len * bytes) > 4095) begin
          r.len = r.len / 2;
        end
      end
    end
    r.addr  = page_base[$urandom_range(NumPages-1)] + offset;
    r.cache = $urandom_range(15);
    r.prot  = $urandom_range(7);
    r.user  = {$urandom, $urandom};
    return r;
  endfunction

  // Directed writes that would cross their page, each with the line in the
  // page that every beat must write, worked out by hand.
  function automatic request_t crossing_request(input int number);
    request_t r;
    r.id = number;
    r.burst = 1;
    r.cache = 0;
    r.prot = 0;
    r.user = {$urandom, $urandom};
    case (number)
      0: begin
        r.size  = 6;
        r.len   = 3;
        r.addr  = page_base[1] + 62 * 64;
        r.lines = '{62, 63, 0, 1};
      end
      1: begin
        r.size  = 4;
        r.len   = 7;
        r.addr  = page_base[1] + PageBytes - 32;
        r.lines = '{63, 63, 0, 0, 0, 0, 1, 1};
      end
      2: begin
        r.size  = 2;
        r.len   = 3;
        r.addr  = page_base[2] + PageBytes - 2;
        r.lines = '{63, 0, 0, 0};
      end
      3: begin
        r.burst = 3;
        r.size  = 7;
        r.len   = 2;
        r.addr  = page_base[2] + 63 * 64 + 5;
        r.lines = '{63, 0, 1};
      end
      default: begin
        r.size = 6;
        r.len  = 255;
        r.addr = page_base[0] + 10 * 64;
        for (int beat = 0; beat < 256; beat++) r.lines.push_back((10 + beat) % 64);
      end
    endcase
    return r;
  endfunction

  // MODEL STATE
  burst_t bursts[$];  // every accepted burst, in AW order
  int first_unanswered;
  int first_unfinished;  // oldest burst with beats still to take
  int beat_in_burst;
  request_t aw_plan[$];
  int w_plan[$];  // beats of each planned burst, in AW order
  int w_beats_left;
  read_t reads[$];
  request_t ar_plan[$];

  // Tracker model, indexed by entry.
  bit entry_busy[NUM_ENTRIES];
  int entry_line[NUM_ENTRIES];
  int entry_burst[NUM_ENTRIES];
  int entry_retire_at[NUM_ENTRIES];
  bit entry_held[NUM_ENTRIES];
  bit entry_c1_seen[NUM_ENTRIES];
  bit clear_next[NUM_ENTRIES];

  // Lines, indexed by line number.
  longint unsigned line_address[$];
  int line_take_cycle[$];  // acceptance cycle
  int line_entry_cycle[$];  // C0 cycle, or -1
  accepted_t waiting[$];  // accepted lines not yet in C0
  int line_landed[$];  // cycle of the retire pulse, or -1

  int record_owner[NUM_RECORDS];
  int records_held;
  int no_free_cycles;

  // Expected C1 line.
  bit c1_expected;
  line_t c1_line;
  buffer_word_t c1_word;

  // Coverage counts.
  int records_exhausted_cycles;
  int one_id_takes;
  int one_id_back_to_back;  // B handshakes that had to follow the previous one at once
  int reads_waited;
  int reads_issued;
  int same_record_retires;
  int other_port_retires;
  int bypass_takes;
  int held_takes;  // lines that waited in the holding register
  int narrow_beats;
  int wrap_beats;
  int crossing_line_beats;  // beats that wrapped to the start of their page
  int crossing_narrow_beats;
  int crossing_lines_checked;  // beats of the directed crossing writes

  // Previous B handshake, for the one-ID cadence.
  bit last_b_valid;
  int last_b_id;
  int last_b_cycle;

  // Directed reads past a held write.
  int directed_case;
  int directed_step;
  int held_line;
  bit hold_next_take;
  request_t directed_read;

  task automatic reset_model();
    bursts.delete();
    first_unanswered = 0;
    first_unfinished = 0;
    beat_in_burst = 0;
    aw_plan.delete();
    w_plan.delete();
    w_beats_left = 0;
    reads.delete();
    ar_plan.delete();
    waiting.delete();
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      entry_busy[i] = 0;
      entry_held[i] = 0;
      entry_c1_seen[i] = 0;
      clear_next[i] = 0;
    end
    for (int r = 0; r < NUM_RECORDS; r++) record_owner[r] = -1;
    // A reset drops every line in flight, so none of them is waited for.
    foreach (line_landed[n]) begin
      if (line_landed[n] < 0) line_landed[n] = cycle;
    end
    records_held = 0;
    last_b_valid = 0;
    c1_expected = 0;
    no_free_cycles = 0;
  endtask

  initial begin
    for (int p = 0; p < NumPages; p++) begin
      page_base[p] = {$urandom_range(32'hFFFF), $urandom} & 48'hFFFF_FFFF_F000;
    end
    directed_case = 0;
    directed_step = 0;
    held_line = -1;
    hold_next_take = 0;
    reset_model();
    init_done = 1'b0;
    s_axi_awvalid = 1'b0;
    s_axi_wvalid = 1'b0;
    s_axi_bready = 1'b0;
    s_axi_arvalid = 1'b0;
    mm_ar_ready = 1'b0;
    free_valid = 1'b0;
    free_index = '0;
    retire = '0;
    retire_pulse = '0;
    pending = '0;
    pending_line_addr = '0;
    active_bank = 1'b0;
    s_axi_awlock = 1'b0;
    s_axi_arlock = 1'b0;
  end

  // MODEL STEPS
  task automatic take_aw();
    burst_t b;
    b.request = aw_plan.pop_front();
    b.lines_taken = 0;
    b.lines_retired = 0;
    b.resp = 0;
    b.record = -1;
    b.answered = 0;
    b.b_wait = 0;
    b.landed_cycle = -1;
    bursts.push_back(b);
  endtask

  task automatic take_w(input bit bypassed);
    int k;
    int line;
    accepted_t item;
    longint unsigned address;
    k = first_unfinished;
    if (k >= bursts.size()) begin
      check(0, "W beat accepted with no AW to fill");
      return;
    end
    address = write_beat_address(bursts[k].request, beat_in_burst);
    check(beat.line_addr == LINE_ADDR_W'(address >> 6), $sformatf(
          "beat %0d of burst %0d: line %h, expected %h",
          beat_in_burst,
          k,
          beat.line_addr,
          address >> 6
          ));
    check(word.data == s_axi_wdata && word.strobe == s_axi_wstrb,
          "beat word differs from WDATA and WSTRB");
    if (bursts[k].request.lines.size() > 0) begin
      check(
          beat.line_addr == LINE_ADDR_W'((bursts[k].request.addr / PageBytes * PageBytes >> 6)
            + longint'(bursts[k].request.lines[beat_in_burst])),
          $sformatf(
          "beat %0d of crossing burst %0d: line %h, expected line %0d of page %h",
          beat_in_burst,
          k,
          beat.line_addr,
          bursts[k].request.lines[beat_in_burst],
          bursts[k].request.addr / PageBytes
          ));
      crossing_lines_checked++;
    end
    if (address != beat_address(bursts[k].request, beat_in_burst)) begin
      if (bursts[k].request.size < 6) crossing_narrow_beats++;
      else crossing_line_beats++;
    end
    // The record is the design's choice at the first beat, checked for reuse.
    if (beat_in_burst == 0) begin
      check(record_owner[beat.record] < 0, $sformatf(
            "record %0d given to burst %0d while burst %0d holds it",
            beat.record,
            k,
            record_owner[beat.record]
            ));
      bursts[k].record = beat.record;
      record_owner[beat.record] = k;
      records_held++;
    end else begin
      check(int'(beat.record) == bursts[k].record, $sformatf(
            "beat %0d of burst %0d names record %0d, expected %0d",
            beat_in_burst,
            k,
            beat.record,
            bursts[k].record
            ));
    end
    if (bursts[k].request.size < 6) narrow_beats++;
    if (wrap_legal(bursts[k].request)) wrap_beats++;
    if (bypassed) bypass_takes++;

    line = line_address.size();
    line_address.push_back(address >> 6);
    line_take_cycle.push_back(cycle);
    line_entry_cycle.push_back(-1);
    line_landed.push_back(-1);

    item.line = line;
    item.burst = k;
    item.expected.valid = 1'b1;
    item.expected.port = '0;
    item.expected.index = '0;
    item.expected.record = RECORD_W'(bursts[k].record);
    item.expected.epoch = active_bank;
    item.expected.line_addr = LINE_ADDR_W'(address >> 6);
    item.expected.awid = AXI_ID_W'(bursts[k].request.id);
    item.expected.user = awuser_t'(bursts[k].request.user);
    item.expected.awprot = AXI_PROT_W'(bursts[k].request.prot);
    item.expected.awcache = AXI_CACHE_W'(bursts[k].request.cache);
    item.expected.read = 1'b0;
    item.expected.read_slot = '0;
    item.expected.read_span = '0;
    item.word.data = s_axi_wdata;
    item.word.strobe = s_axi_wstrb;
    waiting.push_back(item);

    bursts[k].lines_taken++;
    if (beat_in_burst == int'(bursts[k].request.len)) begin
      beat_in_burst = 0;
      first_unfinished++;
    end else begin
      beat_in_burst++;
    end
  endtask

  // The oldest waiting line enters C0 whenever an entry is offered.
  task automatic take_c0();
    accepted_t item;
    int line;
    check(take_valid_c0 == (free_valid && waiting.size() > 0), $sformatf(
          "C0 take %0b with %0d lines waiting and free valid %0b",
          take_valid_c0,
          waiting.size(),
          free_valid
          ));
    if (!take_valid_c0 || waiting.size() == 0) return;
    item = waiting.pop_front();
    line = item.line;
    if (line_take_cycle[line] != cycle) held_takes++;
    check(take_index_c0 == free_index, "C0 take index differs from the tracker offer");
    check(!entry_busy[take_index_c0], "take of a busy tracker entry");
    line_entry_cycle[line] = cycle;
    entry_busy[take_index_c0] = 1;
    entry_line[take_index_c0] = line;
    entry_burst[take_index_c0] = item.burst;
    entry_c1_seen[take_index_c0] = 0;
    begin
      int choice;
      choice = $urandom_range(99);
      if (one_id()) begin
        entry_retire_at[take_index_c0] = cycle + OneIdLanding;
      end else if (few_ids()) begin
        entry_retire_at[take_index_c0] = cycle + 6 + $urandom_range(4);
      end else begin
        entry_retire_at[take_index_c0] = cycle + 6 +
            ((choice < 70) ? $urandom_range(20) : (choice < 95) ? $urandom_range(20, 100) :
             $urandom_range(200, 500));
      end
    end
    entry_held[take_index_c0] = hold_next_take;
    if (hold_next_take) begin
      entry_retire_at[take_index_c0] = cycle + HoldCycles;
      held_line = line;
      hold_next_take = 0;
    end

    c1_expected = 1;
    c1_line = item.expected;
    c1_line.index = take_index_c0;
    c1_word = item.word;
  endtask

  task automatic check_c1();
    if (!c1_expected) begin
      check(!line_c1.valid && !dbuf_write_valid_c1, "C1 line without a take");
      return;
    end
    c1_expected = 0;
    check(line_c1.valid && dbuf_write_valid_c1 && dbuf_write_index_c1 == c1_line.index,
          "C1 line or buffer write missing");
    check(dbuf_write_word_c1 == c1_word, "data buffer word differs from the W beat");
    check(line_c1 == c1_line, $sformatf("C1 line %p, expected %p", line_c1, c1_line));
    entry_c1_seen[line_c1.index] = 1;
  endtask

  task automatic take_b();
    int k;
    k = -1;
    for (int j = 0; j < bursts.size(); j++) begin
      if (!bursts[j].answered && bursts[j].request.id == s_axi_bid) begin
        k = j;
        break;
      end
    end
    if (k < 0) begin
      check(0, $sformatf("B for ID %0d with no burst waiting", s_axi_bid));
      return;
    end
    check(
        bursts[k].lines_taken == int'(bursts[k].request.len) + 1
          && bursts[k].lines_retired == bursts[k].lines_taken,
        $sformatf(
        "B for burst %0d with %0d of %0d lines retired",
        k,
        bursts[k].lines_retired,
        bursts[k].request.len + 1
        ));
    check(int'(s_axi_bresp) == bursts[k].resp, $sformatf(
          "BRESP %0d for burst %0d, expected %0d", s_axi_bresp, k, bursts[k].resp));
    bursts[k].answered = 1;
    while (first_unanswered < bursts.size() && bursts[first_unanswered].answered) begin
      first_unanswered++;
    end
    if (bursts[k].record >= 0) begin
      record_owner[bursts[k].record] = -1;
      records_held--;
    end
    last_b_valid = 1;
    last_b_id = int'(s_axi_bid);
    last_b_cycle = cycle;
  endtask

  // In the one-ID stream with BREADY high and no other ID waiting, the next
  // burst of the ID whose B was accepted in the last cycle must follow at
  // once if its lines landed two cycles before that acceptance or earlier.
  task automatic check_b_cadence();
    int k;
    if (!one_id() || !last_b_valid || last_b_cycle != cycle - 1) return;
    k = -1;
    for (int j = first_unanswered; j < bursts.size(); j++) begin
      if (bursts[j].answered) continue;
      if (int'(bursts[j].request.id) != last_b_id) return;
      if (k < 0) k = j;
    end
    if (k < 0 || bursts[k].landed_cycle < 0 || bursts[k].landed_cycle > last_b_cycle - 2) return;
    one_id_back_to_back++;
    check(s_axi_bvalid && s_axi_bready && int'(s_axi_bid) == last_b_id, $sformatf(
          "B of burst %0d, landed in cycle %0d, missed the cycle after its predecessor's",
          k,
          bursts[k].landed_cycle
          ));
  endtask

  // A complete burst that is the oldest of its ID must get its B within one
  // round of the record arbiter.
  task automatic check_b_progress();
    bit id_blocked[int];
    int id;
    for (int j = first_unanswered; j < bursts.size(); j++) begin
      if (bursts[j].answered) continue;
      id = bursts[j].request.id;
      if (!id_blocked.exists(
              id
          ) && bursts[j].lines_taken == int'(bursts[j].request.len) + 1 &&
              bursts[j].lines_retired == bursts[j].lines_taken) begin
        if (s_axi_bready || !s_axi_bvalid) bursts[j].b_wait++;
        if (bursts[j].b_wait == NUM_RECORDS + 8) begin
          check(0, $sformatf("burst %0d of ID %0d complete but its B is held", j, id));
        end
      end
      id_blocked[id] = 1;
    end
  endtask

  function automatic int worse(input int a, input int b);
    if (a == 3 || b == 3) return 3;
    if (a == 2 || b == 2) return 2;
    return 0;
  endfunction

  task automatic take_ar();
    read_t rd;
    longint unsigned lowest;
    longint unsigned highest;
    longint unsigned line;
    rd.request = ar_plan.pop_front();
    rd.cycle   = cycle;
    read_lines(rd.request, lowest, highest);
    for (int n = 0; n < line_address.size(); n++) begin
      line = line_address[n];
      if ((line >> 6) != (rd.request.addr >> 12) || line < lowest || line > highest) continue;
      if (line_take_cycle[n] < cycle && (line_landed[n] < 0 || line_landed[n] > cycle)) begin
        rd.required.push_back(n);
      end else if (line_take_cycle[n] == cycle || line_landed[n] == cycle) begin
        rd.optional.push_back(n);
      end
    end
    if (rd.required.size() > 0) reads_waited++;
    reads.push_back(rd);
  endtask

  task automatic take_mm_ar();
    read_t rd;
    rd = reads.pop_front();
    check(
        mm_ar_id == AXI_ID_W'(rd.request.id) && mm_ar_addr == ADDR_W'(rd.request.addr)
          && mm_ar_len == AXI_LEN_W'(rd.request.len) && mm_ar_size == AXI_SIZE_W'(rd.request.size)
          && mm_ar_burst == AXI_BURST_W'(rd.request.burst)
          && mm_ar_cache == AXI_CACHE_W'(rd.request.cache)
          && mm_ar_prot == AXI_PROT_W'(rd.request.prot),
        "AR to memory differs from the AR taken");
    foreach (rd.required[j]) begin
      check(line_landed[rd.required[j]] >= 0 && line_landed[rd.required[j]] < cycle, $sformatf(
            "AR of cycle %0d sent before line %0d landed", rd.cycle, rd.required[j]));
    end
    reads_issued++;
  endtask

  // The head AR must be offered soon after everything it may wait for landed.
  task automatic check_read_progress();
    int ready_from;
    if (reads.size() == 0) return;
    ready_from = reads[0].cycle + 3;
    foreach (reads[0].required[j]) begin
      if (line_landed[reads[0].required[j]] < 0) return;
      if (line_landed[reads[0].required[j]] + 1 > ready_from) begin
        ready_from = line_landed[reads[0].required[j]] + 1;
      end
    end
    foreach (reads[0].optional[j]) begin
      if (line_landed[reads[0].optional[j]] < 0) return;
      if (line_landed[reads[0].optional[j]] + 1 > ready_from) begin
        ready_from = line_landed[reads[0].optional[j]] + 1;
      end
    end
    if (cycle > ready_from + ReadBound) begin
      check(mm_ar_valid, $sformatf("AR of cycle %0d held with nothing to wait for", reads[0].cycle
            ));
    end
  endtask

  // DIRECTED READS
  // The first cases hold one write to the first line past the AR's range and
  // send the AR (ARSIZE 7, ARLEN 3) once the write is pending. For INCR and
  // WRAP the write lies inside the range that an unclamped 128-byte step
  // would reach. The AR must go out while the write is still held. The
  // other cases hold a write to the last of four lines that a narrow INCR
  // read covers, one case per ARSIZE below 6, and the AR must wait for it.
  function automatic request_t directed_request(input int number);
    request_t r;
    r.id    = 0;
    r.size  = 7;
    r.len   = 3;
    r.cache = 0;
    r.prot  = 0;
    r.user  = '0;
    if (number >= OutsideCases) begin
      r.size  = number - OutsideCases;
      r.len   = (256 >> r.size) - 1;
      r.burst = 1;
      r.addr  = page_base[0] + (12 + 4 * number) * 64;
      return r;
    end
    case (number)
      0: begin
        r.burst = 1;
        r.addr  = page_base[0] + 8 * 64;
      end
      1: begin
        r.burst = 2;
        r.addr  = page_base[0] + 34 * 64;
      end
      default: begin
        r.burst = 0;
        r.addr  = page_base[0] + 48 * 64;
      end
    endcase
    return r;
  endfunction

  task automatic drive_directed();
    request_t write;
    longint unsigned lowest;
    longint unsigned highest;
    case (directed_step)
      0: begin
        if (directed_case >= DirectedCases) return;
        directed_read = directed_request(directed_case);
        read_lines(directed_read, lowest, highest);
        write = directed_read;
        write.addr = (directed_case < OutsideCases) ? (highest + 1) << 6 : highest << 6;
        write.size = 6;
        write.len = 0;
        write.burst = 1;
        aw_plan.push_back(write);
        w_plan.push_back(1);
        hold_next_take = 1;
        held_line = -1;
        directed_step = 1;
      end
      1: begin
        if (held_line >= 0 && line_entry_cycle[held_line] >= 0
            && cycle >= line_entry_cycle[held_line] + 4) begin
          ar_plan.push_back(directed_read);
          directed_step = 2;
        end
      end
      default: begin
        if (line_landed[held_line] >= 0 && directed_case < OutsideCases) begin
          check(reads.size() == 0 && ar_plan.size() == 0, $sformatf(
                "directed AR %0d (burst %0d) waited for write line %0d outside its range",
                directed_case,
                directed_read.burst,
                held_line
                ));
          directed_case++;
          directed_step = 0;
        end else if (line_landed[held_line] >= 0) begin
          check(reads.size() > 0 && ar_plan.size() == 0, $sformatf(
                "directed AR %0d (ARSIZE %0d) did not wait for write line %0d inside its range",
                directed_case,
                directed_read.size,
                held_line
                ));
          directed_case++;
          directed_step = 0;
        end
      end
    endcase
  endtask

  // MAIN LOOP
  // Outputs are read before the edge updates them, and inputs are driven
  // with nonblocking assignments, so the model sees what the design saw.
  always @(posedge clk) begin
    bit aw_hs;
    bit w_hs;
    bit first;
    int unfinished;
    int chosen[$];
    int candidates[$];

    cycle++;
    if (!rst_n) begin
      reset_model();
      init_done <= 1'b0;
      s_axi_awvalid <= 1'b0;
      s_axi_wvalid <= 1'b0;
      s_axi_arvalid <= 1'b0;
      free_valid <= 1'b0;
      retire <= '0;
      retire_pulse <= '0;
      pending <= '0;
    end else begin
      check(!(s_axi_awready || s_axi_wready || s_axi_arready) || init_done,
            "ready before init_done");
      aw_hs = s_axi_awvalid && s_axi_awready;
      w_hs = s_axi_wvalid && s_axi_wready;

      // Queue occupancy and W acceptance.
      unfinished = bursts.size() - first_unfinished;
      check(s_axi_awready == (init_done && unfinished < AW_QUEUE_DEPTH), $sformatf(
            "AWREADY %0b with %0d bursts unfinished", s_axi_awready, unfinished));
      check(s_axi_arready == (init_done && reads.size() < AR_QUEUE_DEPTH), $sformatf(
            "ARREADY %0b with %0d reads queued", s_axi_arready, reads.size()));
      first = (beat_in_burst == 0);
      if (s_axi_wready) begin
        check(hold_empty && (unfinished > 0 || aw_hs) && (!first || records_held < NUM_RECORDS),
              "WREADY without an AW, an empty holding register or a record");
      end else if (init_done && hold_empty && (unfinished > 0 || aw_hs)
                   && (!first || records_held < NUM_RECORDS - 3)) begin
        check(0, $sformatf("WREADY low with %0d records held", records_held));
      end
      if (first && records_held >= NUM_RECORDS - 1 && s_axi_wvalid && !s_axi_wready) begin
        records_exhausted_cycles++;
      end

      // Write path.
      check(hold_empty == (waiting.size() == 0), $sformatf(
            "hold empty %0b with %0d lines waiting", hold_empty, waiting.size()));
      check_c1();
      if (aw_hs) take_aw();
      if (w_hs) take_w(aw_hs && unfinished == 0);
      take_c0();
      check(waiting.size() <= 1, $sformatf("%0d accepted lines wait for C0", waiting.size()));
      check_b_cadence();
      if (s_axi_bvalid && s_axi_bready) take_b();
      check_b_progress();
      if (w_hs && one_id()) one_id_takes++;

      // Retirements driven in this cycle.
      for (int e = 0; e < 2; e++) begin
        if (retire[e].valid && retire[e].port == '0) begin
          int k;
          k = record_owner[retire[e].record];
          if (k >= 0) begin
            bursts[k].lines_retired++;
            bursts[k].resp = worse(bursts[k].resp, int'(retire[e].resp));
            if (bursts[k].lines_retired == int'(bursts[k].request.len) + 1) begin
              bursts[k].landed_cycle = cycle;
            end
          end
        end
      end
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        if (retire_pulse[i]) begin
          line_landed[entry_line[i]] = cycle;
          clear_next[i] = 1;
        end
      end

      // Read path.
      if (s_axi_arvalid && s_axi_arready) take_ar();
      check_read_progress();
      if (mm_ar_valid && mm_ar_ready) begin
        if (reads.size() == 0) check(0, "AR to memory with none taken");
        else take_mm_ar();
      end

      // DRIVE THE NEXT CYCLE
      init_done <= (cycle > InitCycles && cycle < ResetCycle) || (cycle > ResetCycle + InitCycles);
      if ($urandom_range(99) < 2) active_bank <= ~active_bank;

      // AW channel.
      if (cycle < StimulusEnd) begin
        if (cycle == CrossingCycle) begin
          for (int n = 0; n < CrossingCases; n++) begin
            request_t r;
            r = crossing_request(n);
            aw_plan.push_back(r);
            w_plan.push_back(int'(r.len) + 1);
          end
        end
        while (aw_plan.size() < 6) begin
          request_t r;
          r = random_request(1);
          aw_plan.push_back(r);
          w_plan.push_back(int'(r.len) + 1);
        end
        while (ar_plan.size() < 2 && $urandom_range(
            99
        ) < 20) begin
          ar_plan.push_back(random_request(0));
        end
      end else if (cycle >= DirectedStart) begin
        drive_directed();
      end
      if (!s_axi_awvalid || aw_hs) begin
        if (aw_plan.size() > 0 && (one_id() || $urandom_range(99) < (few_ids() ? 15 : 70))) begin
          s_axi_awvalid <= 1'b1;
          s_axi_awid <= AXI_ID_W'(aw_plan[0].id);
          s_axi_awaddr <= ADDR_W'(aw_plan[0].addr);
          s_axi_awlen <= AXI_LEN_W'(aw_plan[0].len);
          s_axi_awsize <= AXI_SIZE_W'(aw_plan[0].size);
          s_axi_awburst <= AXI_BURST_W'(aw_plan[0].burst);
          s_axi_awcache <= AXI_CACHE_W'(aw_plan[0].cache);
          s_axi_awprot <= AXI_PROT_W'(aw_plan[0].prot);
          s_axi_awuser <= aw_plan[0].user;
          s_axi_awlock <= 1'($urandom_range(1));
        end else begin
          s_axi_awvalid <= 1'b0;
        end
      end

      // W channel, beats in AW order.
      if (w_hs) w_beats_left--;
      if (!s_axi_wvalid || w_hs) begin
        if (w_beats_left == 0 && w_plan.size() > 0) begin
          w_beats_left = w_plan.pop_front();
        end
        if (w_beats_left > 0 && (one_id() || $urandom_range(99) < 85)) begin
          s_axi_wvalid <= 1'b1;
          for (int word = 0; word < DATA_W / 32; word++) s_axi_wdata[32*word+:32] <= $urandom;
          s_axi_wstrb <= {$urandom, $urandom};
          s_axi_wlast <= (w_beats_left == 1);
        end else begin
          s_axi_wvalid <= 1'b0;
        end
      end

      // B channel.
      if (cycle >= BStallStart && cycle < BStallEnd) s_axi_bready <= 1'b0;
      else if (cycle >= StimulusEnd || one_id()) s_axi_bready <= 1'b1;
      else if (few_ids()) s_axi_bready <= ($urandom_range(99) < 95);
      else s_axi_bready <= ($urandom_range(99) < 75);

      // AR channel and memory side.
      if (!s_axi_arvalid || (s_axi_arvalid && s_axi_arready)) begin
        if (ar_plan.size() > 0 && $urandom_range(99) < 60) begin
          s_axi_arvalid <= 1'b1;
          s_axi_arid <= AXI_ID_W'(ar_plan[0].id);
          s_axi_araddr <= ADDR_W'(ar_plan[0].addr);
          s_axi_arlen <= AXI_LEN_W'(ar_plan[0].len);
          s_axi_arsize <= AXI_SIZE_W'(ar_plan[0].size);
          s_axi_arburst <= AXI_BURST_W'(ar_plan[0].burst);
          s_axi_arcache <= AXI_CACHE_W'(ar_plan[0].cache);
          s_axi_arprot <= AXI_PROT_W'(ar_plan[0].prot);
          s_axi_arlock <= 1'b0;
        end else begin
          s_axi_arvalid <= 1'b0;
        end
      end
      mm_ar_ready <= ($urandom_range(99) < 70);

      // Tracker: pending from C2, retirements, and the free offer.
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        if (clear_next[i]) begin
          clear_next[i] = 0;
          entry_busy[i] = 0;
          pending[i] <= 1'b0;
        end
      end
      if (line_c1.valid) begin
        pending[line_c1.index] <= 1'b1;
        pending_line_addr[line_c1.index] <= line_c1.line_addr;
      end
      chosen.delete();
      for (int i = 0; i < NUM_ENTRIES && chosen.size() < 2; i++) begin
        if (entry_busy[i] && entry_c1_seen[i] && !clear_next[i]
            && (entry_retire_at[i] <= cycle + 1 || (cycle >= StimulusEnd + 600 && !entry_held[i])))
            begin
          chosen.push_back(i);
        end
      end
      chosen.shuffle();
      retire <= '0;
      retire_pulse <= '0;
      foreach (chosen[j]) begin
        int choice;
        choice = $urandom_range(99);
        retire[j].valid <= 1'b1;
        retire[j].record <= RECORD_W'(bursts[entry_burst[chosen[j]]].record);
        retire[j].resp <= axi_resp_e'((choice < 88) ? 0 : (choice < 91) ? 1
            : (choice < 96) ? 2 : 3);
        retire_pulse[chosen[j]] <= 1'b1;
        entry_c1_seen[chosen[j]] = 0;
      end
      if (chosen.size() == 2 && entry_burst[chosen[0]] == entry_burst[chosen[1]]) begin
        same_record_retires++;
      end
      // The other port's retirements name records of port 0 that are in use.
      for (int j = chosen.size(); j < 2; j++) begin
        if ($urandom_range(99) < 30) begin
          retire[j].valid <= 1'b1;
          retire[j].port <= PORT_W'(1);
          retire[j].record <= RECORD_W'(bursts.size() > 0 ? bursts[$urandom_range(
              bursts.size()-1
          )].record : 0);
          retire[j].resp <= RESP_SLVERR;
          other_port_retires++;
        end
      end

      if (take_valid_c0 || !free_valid) begin
        candidates.delete();
        for (int i = 0; i < NUM_ENTRIES; i++) begin
          if (!entry_busy[i] && !clear_next[i]) candidates.push_back(i);
        end
        candidates.shuffle();
        if (no_free_cycles > 0) no_free_cycles--;
        else if ($urandom_range(99) < 2) no_free_cycles = $urandom_range(1, 8);
        if (candidates.size() > 0 && no_free_cycles == 0) begin
          free_valid <= 1'b1;
          free_index <= INDEX_W'(candidates[0]);
        end else begin
          free_valid <= 1'b0;
        end
      end
    end
  end

  // RESULT
  initial begin
    repeat (MaxCycles) @(posedge clk);
    #1;
    foreach (bursts[k]) begin
      check(bursts[k].answered, $sformatf(
            "burst %0d of ID %0d never got its B", k, bursts[k].request.id));
    end
    check(reads.size() == 0, $sformatf("%0d reads never sent", reads.size()));
    check(records_exhausted_cycles > 0, "records never ran out while BREADY was low");
    check(one_id_back_to_back > (OneIdEnd - OneIdStart) / 2, $sformatf(
          "only %0d back-to-back B responses in the one-ID stream", one_id_back_to_back));
    check(reads_waited > 10 && reads_issued > 100, $sformatf(
          "only %0d reads waited of %0d", reads_waited, reads_issued));
    check(directed_case == DirectedCases, $sformatf(
          "only %0d of %0d directed reads finished", directed_case, DirectedCases));
    check(
        same_record_retires > 0 && bypass_takes > 0 && narrow_beats > 0 && wrap_beats > 0
          && other_port_retires > 0 && held_takes > 0,
        "a traffic case was never seen");
    begin
      int crossing_lines;
      request_t r;
      crossing_lines = 0;
      for (int n = 0; n < CrossingCases; n++) begin
        r = crossing_request(n);
        crossing_lines += r.lines.size();
      end
      check(crossing_lines_checked == crossing_lines, $sformatf(
            "%0d of %0d beats of the directed crossing writes checked",
            crossing_lines_checked,
            crossing_lines
            ));
    end
    check(crossing_line_beats > 0 && crossing_narrow_beats > 0, $sformatf(
          "%0d line beats and %0d narrow beats wrapped in their page",
          crossing_line_beats,
          crossing_narrow_beats
          ));
    $display("bursts %0d, reads %0d (%0d waited), record stall cycles %0d, bypass takes %0d",
             bursts.size(), reads_issued, reads_waited, records_exhausted_cycles, bypass_takes);
    $display("held lines %0d, other port's retirements %0d", held_takes, other_port_retires);
    $display("beats wrapped in their page: %0d lines, %0d narrow", crossing_line_beats,
             crossing_narrow_beats);
    $display("one-ID stream: %0d takes in %0d cycles, %0d back-to-back B responses checked",
             one_id_takes, OneIdEnd - OneIdStart, one_id_back_to_back);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_ingress failed");
    end
    $finish;
  end

endmodule
