// Directed and random testbench for bss_hint_guard against a range model.
module tb_hint_guard;
  import bss_pkg::*;

  localparam int NumGateEntries = NUM_PORTS * AR_QUEUE_DEPTH;
  localparam int NumRanges = NumGateEntries + NUM_HINT_SLOTS;
  localparam int LinesPerPage = 1 << PAGE_LINE_W;
  localparam int RandomCycles = 40000;
  localparam int NumPages = 4;  // random ranges and lines share a few pages

  logic clk;
  logic rst_n;
  int passed;
  int failed;
  int cycle;

  line_t ing_hgd_line_c1;
  logic [NUM_PORTS-1:0][AR_QUEUE_DEPTH-1:0] rgt_hgd_watch;
  line_range_t [NUM_PORTS-1:0][AR_QUEUE_DEPTH-1:0] rgt_hgd_range;
  logic [NUM_HINT_SLOTS-1:0] mm_hgd_slot_busy;
  line_range_t [NUM_HINT_SLOTS-1:0] mm_hgd_slot_range;
  logic hgd_cls_match_c2;

  bss_hint_guard u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ing_hgd_line_c1  (ing_hgd_line_c1),
      .rgt_hgd_watch    (rgt_hgd_watch),
      .rgt_hgd_range    (rgt_hgd_range),
      .mm_hgd_slot_busy (mm_hgd_slot_busy),
      .mm_hgd_slot_range(mm_hgd_slot_range),
      .hgd_cls_match_c2 (hgd_cls_match_c2)
  );

  // STIMULUS OF ONE CYCLE
  // Range r is gate entry r (port r / 8, entry r % 8) below 16, else hint
  // slot r - 16.
  bit line_valid;
  logic [LINE_ADDR_W-1:0] line_addr;
  bit watched[NumRanges];
  logic [PAGE_W-1:0] range_page[NumRanges];
  int range_first[NumRanges];
  int range_last[NumRanges];

  bit expect_valid;  // an expectation for the next check
  bit expect_match;

  // Cases met
  int hits;
  int misses;
  int hits_by_range[NumRanges];
  int first_line_hits;
  int last_line_hits;
  int outside_by_one;  // the line next to a bound, outside it
  int page_off_by_one_bit;
  int several_ranges;  // lines inside two or more ranges

  logic [PAGE_W-1:0] pages[NumPages];

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (RandomCycles + 100000) @(posedge clk);
    $fatal(1, "watchdog: no result");
  end

  function automatic void check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  // MODEL
  function automatic bit model_inside(input int range, input logic [LINE_ADDR_W-1:0] address);
    int index;
    index = int'(address[PAGE_LINE_W-1:0]);
    return watched[range] && address[LINE_ADDR_W-1:PAGE_LINE_W] == range_page[range]
        && range_first[range] <= index && index <= range_last[range];
  endfunction

  function automatic int model_count(input logic [LINE_ADDR_W-1:0] address);
    int count;
    count = 0;
    for (int range = 0; range < NumRanges; range++) count += int'(model_inside(range, address));
    return count;
  endfunction

  function automatic void clear_ranges();
    for (int range = 0; range < NumRanges; range++) begin
      watched[range] = 1'b0;
      range_page[range] = '0;
      range_first[range] = 0;
      range_last[range] = 0;
    end
  endfunction

  function automatic void set_range(input int range, input logic [PAGE_W-1:0] page, input int first,
                                    input int last);
    watched[range] = 1'b1;
    range_page[range] = page;
    range_first[range] = first;
    range_last[range] = last;
  endfunction

  function automatic logic [PAGE_W-1:0] random_page();
    return {$urandom, $urandom};
  endfunction

  // ONE CYCLE
  // The inputs are driven after the rising edge and the registered match is
  // checked at the falling edge of the next cycle.
  task automatic step();
    int count;

    @(posedge clk);
    cycle++;
    count = model_count(line_addr);
    ing_hgd_line_c1 <= '0;
    ing_hgd_line_c1.valid <= line_valid;
    ing_hgd_line_c1.line_addr <= line_addr;
    // The fields that the guard ignores carry noise.
    ing_hgd_line_c1.read <= 1'($urandom);
    ing_hgd_line_c1.awid <= AXI_ID_W'($urandom);
    ing_hgd_line_c1.index <= INDEX_W'($urandom);
    for (int range = 0; range < NumRanges; range++) begin
      line_range_t value;
      value.page  = range_page[range];
      value.first = PAGE_LINE_W'(range_first[range]);
      value.last  = PAGE_LINE_W'(range_last[range]);
      if (range < NumGateEntries) begin
        rgt_hgd_watch[range/AR_QUEUE_DEPTH][range%AR_QUEUE_DEPTH] <= watched[range];
        rgt_hgd_range[range/AR_QUEUE_DEPTH][range%AR_QUEUE_DEPTH] <= value;
      end else begin
        mm_hgd_slot_busy[range-NumGateEntries]  <= watched[range];
        mm_hgd_slot_range[range-NumGateEntries] <= value;
      end
    end

    @(negedge clk);
    if (expect_valid) begin
      check(hgd_cls_match_c2 == expect_match, $sformatf(
            "match %0b, expected %0b", hgd_cls_match_c2, expect_match));
    end
    expect_valid = rst_n;
    expect_match = line_valid && count != 0;
    if (expect_match) begin
      hits++;
      if (count > 1) several_ranges++;
      for (int range = 0; range < NumRanges; range++) begin
        if (model_inside(range, line_addr)) hits_by_range[range]++;
      end
    end else if (line_valid) begin
      misses++;
    end
  endtask

  task automatic drive_line(input bit valid, input logic [LINE_ADDR_W-1:0] address);
    line_valid = valid;
    line_addr  = address;
    step();
  endtask

  function automatic logic [LINE_ADDR_W-1:0] address_of(input logic [PAGE_W-1:0] page,
                                                        input int index);
    return {page, PAGE_LINE_W'(index)};
  endfunction

  // Lines at and next to both bounds, inside and outside, and a page one bit
  // away, with the range alone in the guard.
  task automatic probe_range(input int range);
    logic [PAGE_W-1:0] page;
    int first;
    int last;
    int bit_index;

    page  = range_page[range];
    first = range_first[range];
    last  = range_last[range];
    drive_line(1'b1, address_of(page, first));
    first_line_hits++;
    drive_line(1'b1, address_of(page, last));
    last_line_hits++;
    drive_line(1'b1, address_of(page, $urandom_range(last, first)));
    if (first > 0) begin
      drive_line(1'b1, address_of(page, first - 1));
      outside_by_one++;
    end
    if (last < LinesPerPage - 1) begin
      drive_line(1'b1, address_of(page, last + 1));
      outside_by_one++;
    end
    bit_index = $urandom_range(PAGE_W - 1);
    drive_line(1'b1, address_of(page ^ (PAGE_W'(1) << bit_index), first));
    page_off_by_one_bit++;
    drive_line(1'b0, address_of(page, first));
    watched[range] = 1'b0;
    drive_line(1'b1, address_of(page, first));
    watched[range] = 1'b1;
  endtask

  task automatic reset_block(input int cycles);
    bit held;
    @(posedge clk);
    rst_n <= 1'b0;
    expect_valid = 1'b0;

    // A line inside a watched range is held through the reset, so a guard
    // that leaves reset early shows a match.
    held = 1'b0;
    for (int range = 0; range < NumRanges && !held; range++) begin
      if (watched[range]) begin
        ing_hgd_line_c1.valid <= 1'b1;
        ing_hgd_line_c1.line_addr <= address_of(range_page[range], range_first[range]);
        held = 1'b1;
      end
    end
    check(held, "no watched range for the line held through reset");

    repeat (cycles) begin
      @(negedge clk);
      check(!hgd_cls_match_c2, "match during reset");
      @(posedge clk);
    end
    rst_n <= 1'b1;

    // The guard stays in reset until the next edge, so a line that it sees
    // in this cycle must not show as a match in the next.
    expect_valid = 1'b1;
    expect_match = 1'b0;
  endtask

  // TEST SEQUENCE
  initial begin
    logic [PAGE_W-1:0] page;

    passed = 0;
    failed = 0;
    cycle = 0;
    hits = 0;
    misses = 0;
    first_line_hits = 0;
    last_line_hits = 0;
    outside_by_one = 0;
    page_off_by_one_bit = 0;
    several_ranges = 0;
    for (int range = 0; range < NumRanges; range++) hits_by_range[range] = 0;
    rst_n = 1'b0;
    ing_hgd_line_c1 = '0;
    rgt_hgd_watch = '0;
    rgt_hgd_range = '0;
    mm_hgd_slot_busy = '0;
    mm_hgd_slot_range = '0;
    line_valid = 1'b0;
    line_addr = '0;
    expect_valid = 1'b0;
    expect_match = 1'b0;
    clear_ranges();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // FIRST CYCLE OUT OF RESET
    // Every range watches line 0 of page 0, so a line there matches at once.
    for (int range = 0; range < NumRanges; range++) set_range(range, '0, 0, 0);
    drive_line(1'b1, '0);
    drive_line(1'b1, address_of('0, 1));
    drive_line(1'b1, '0);

    // EVERY ENTRY AND SLOT ALONE
    // Each range alone, first with a random span, then a whole page, one
    // line, the first line only and the last line only.
    for (int range = 0; range < NumRanges; range++) begin
      int first;
      int last;

      clear_ranges();
      first = $urandom_range(LinesPerPage - 1);
      last  = $urandom_range(LinesPerPage - 1, first);
      set_range(range, random_page(), first, last);
      probe_range(range);
      set_range(range, random_page(), 0, LinesPerPage - 1);
      probe_range(range);
      first = $urandom_range(LinesPerPage - 1);
      set_range(range, random_page(), first, first);
      probe_range(range);
      set_range(range, random_page(), 0, 0);
      probe_range(range);
      set_range(range, random_page(), LinesPerPage - 1, LinesPerPage - 1);
      probe_range(range);
    end

    // PAGE ONE BIT AWAY, EVERY BIT
    clear_ranges();
    page = random_page();
    set_range(NumRanges - 1, page, 0, LinesPerPage - 1);
    set_range(0, page, 0, LinesPerPage - 1);
    for (int bit_index = 0; bit_index < PAGE_W; bit_index++) begin
      drive_line(1'b1, address_of(page ^ (PAGE_W'(1) << bit_index), 0));
      page_off_by_one_bit++;
      drive_line(1'b1, address_of(page, $urandom_range(LinesPerPage - 1)));
    end

    // A RANGE WITH FIRST ABOVE LAST
    // The gates never send one, and it holds no line.
    clear_ranges();
    page = random_page();
    set_range(5, page, 40, 20);
    for (int index = 0; index < LinesPerPage; index += 7) drive_line(1'b1, address_of(page, index));

    // RANDOM RANGES AND LINES
    // Ranges and lines share a few pages, whose numbers differ in one bit or
    // are random, so lines fall inside, beside and outside the ranges.
    pages[0] = random_page();
    pages[1] = pages[0] ^ (PAGE_W'(1) << $urandom_range(PAGE_W - 1));
    pages[2] = pages[0] ^ PAGE_W'(1);
    pages[3] = random_page();
    clear_ranges();
    for (int count = 0; count < RandomCycles; count++) begin
      int changes;

      changes = $urandom_range(3);
      repeat (changes) begin
        int range;
        int first;
        range = $urandom_range(NumRanges - 1);
        if ($urandom_range(2) == 0) begin
          watched[range] = 1'b0;
        end else begin
          first = $urandom_range(LinesPerPage - 1);
          set_range(range, pages[$urandom_range(NumPages-1)], first, ($urandom_range(3
                    ) == 0) ? first : $urandom_range(LinesPerPage - 1, first));
        end
      end
      drive_line($urandom_range(7) != 0, address_of(
                 pages[$urandom_range(NumPages-1)], $urandom_range(LinesPerPage - 1)));
      if (count == RandomCycles / 2) begin
        reset_block(2);
        drive_line(1'b1, address_of(pages[0], 0));
      end
    end
    drive_line(1'b0, '0);
    drive_line(1'b0, '0);

    // RESULT
    check(hits > 5000, $sformatf("only %0d hits", hits));
    check(misses > 5000, $sformatf("only %0d misses", misses));
    check(several_ranges > 500, $sformatf("only %0d lines in several ranges", several_ranges));
    for (int range = 0; range < NumRanges; range++) begin
      check(hits_by_range[range] > 20, $sformatf(
            "range %0d matched only %0d lines", range, hits_by_range[range]));
    end
    $display("hits %0d, misses %0d, in several ranges %0d", hits, misses, several_ranges);
    $display("first lines %0d, last lines %0d, one line outside %0d, page one bit away %0d",
             first_line_hits, last_line_hits, outside_by_one, page_off_by_one_bit);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_hint_guard failed");
    end
    $finish;
  end

endmodule
