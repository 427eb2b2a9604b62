// Directed and random testbench for bss_window_match against a window-list model.
module tb_bss_window_match;
  import bss_pkg::*;

  localparam int Batches = 300;
  localparam int LookupsPerBatch = 100;

  logic clk;
  logic rst_n;
  int passed;
  int failed;
  int cycle;

  window_t [NUM_BANKS-1:0][NUM_WINDOWS-1:0] windows;
  logic lookup_valid_c1;
  logic lookup_epoch_c1;
  logic lookup_read_c1;
  logic [LINE_ADDR_W-1:0] line_addr_c1;
  logic hit_c2;
  logic [TAG_INDEX_W-1:0] tag_index_c2;

  bss_window_match u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .windows        (windows),
      .lookup_valid_c1(lookup_valid_c1),
      .lookup_epoch_c1(lookup_epoch_c1),
      .lookup_read_c1 (lookup_read_c1),
      .line_addr_c1   (line_addr_c1),
      .hit_c2         (hit_c2),
      .tag_index_c2   (tag_index_c2)
  );

  // MODEL
  window_t model[NUM_BANKS][NUM_WINDOWS];

  bit expect_valid;
  bit expect_hit;
  logic [TAG_INDEX_W-1:0] expect_tag;

  // Cases met
  int kind_hits[2];  // write, read
  int skipped_by_direction;  // a lower window held the line without the enable of its kind
  int bound_hits;  // lines on a base or a limit
  int misses;

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (Batches * (LookupsPerBatch + 10) + 10000) @(posedge clk);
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

  // The lowest valid window that holds the line and takes its kind
  function automatic int model_first(input bit bank, input bit read,
                                     input logic [LINE_ADDR_W-1:0] line_addr,
                                     output bit skipped_direction);
    skipped_direction = 1'b0;
    for (int window = 0; window < NUM_WINDOWS; window++) begin
      window_t entry;
      entry = model[bank][window];
      if (entry.valid && entry.base <= line_addr && line_addr <= entry.limit) begin
        if (read ? entry.read_enable : entry.write_enable) return window;
        skipped_direction = 1'b1;
      end
    end
    return -1;
  endfunction

  // ONE CYCLE
  // Inputs are driven after the rising edge and the registered result is
  // checked at the falling edge of the next cycle. The tag index is read in
  // C2, so the windows change only after an idle cycle.
  task automatic step(input bit valid, input bit epoch, input bit read,
                      input logic [LINE_ADDR_W-1:0] line_addr);
    int first;
    bit skipped_direction;

    @(posedge clk);
    cycle++;
    lookup_valid_c1 <= valid;
    lookup_epoch_c1 <= epoch;
    lookup_read_c1 <= read;
    line_addr_c1 <= line_addr;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int window = 0; window < NUM_WINDOWS; window++)
      windows[bank][window] <= model[bank][window];
    end

    @(negedge clk);
    if (expect_valid) begin
      check(hit_c2 == expect_hit, $sformatf("hit %0b, expected %0b", hit_c2, expect_hit));
      if (expect_hit) begin
        check(tag_index_c2 == expect_tag, $sformatf(
              "tag index %0d, expected %0d", tag_index_c2, expect_tag));
      end
    end
    first = model_first(epoch, read, line_addr, skipped_direction);
    expect_valid = rst_n;
    expect_hit = valid && first >= 0;
    expect_tag = (first >= 0) ? model[epoch][first].tag_index : '0;
    if (valid) begin
      if (skipped_direction) skipped_by_direction++;
      if (first >= 0) begin
        kind_hits[read]++;
        if (line_addr == model[epoch][first].base || line_addr == model[epoch][first].limit) begin
          bound_hits++;
        end
      end else begin
        misses++;
      end
    end
  endtask

  function automatic logic [LINE_ADDR_W-1:0] random_line();
    return {$urandom, $urandom};
  endfunction

  function automatic void set_window(input bit bank, input int window,
                                     input logic [LINE_ADDR_W-1:0] base,
                                     input logic [LINE_ADDR_W-1:0] limit, input bit write,
                                     input bit read, input logic [TAG_INDEX_W-1:0] tag);
    model[bank][window].valid = 1'b1;
    model[bank][window].base = base;
    model[bank][window].limit = limit;
    model[bank][window].write_enable = write;
    model[bank][window].read_enable = read;
    model[bank][window].tag_index = tag;
  endfunction

  // Windows overlap around one region, so lines meet several of them.
  function automatic void random_windows(input logic [LINE_ADDR_W-1:0] center);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int window = 0; window < NUM_WINDOWS; window++) begin
        logic [LINE_ADDR_W-1:0] base;
        base = center - LINE_ADDR_W'($urandom_range(200));
        set_window(bank, window, base, base + LINE_ADDR_W'($urandom_range(300)), $urandom_range(3
                   ) != 0, $urandom_range(1), TAG_INDEX_W'($urandom));
        model[bank][window].valid = $urandom_range(7) != 0;
      end
    end
  endfunction

  // A line on a bound of a window, next to one, or anywhere near the region
  function automatic logic [LINE_ADDR_W-1:0] line_near(input bit bank,
                                                       input logic [LINE_ADDR_W-1:0] center);
    window_t entry;
    entry = model[bank][$urandom_range(NUM_WINDOWS-1)];
    case ($urandom_range(
        5
    ))
      0: return entry.base;
      1: return entry.limit;
      2: return entry.base - 1'b1;
      3: return entry.limit + 1'b1;
      default:
      return center - LINE_ADDR_W'($urandom_range(250)) + LINE_ADDR_W'($urandom_range(350));
    endcase
  endfunction

  // TEST SEQUENCE
  initial begin
    logic [LINE_ADDR_W-1:0] center;

    passed = 0;
    failed = 0;
    cycle = 0;
    rst_n = 1'b0;
    windows = '0;
    lookup_valid_c1 = 1'b0;
    lookup_epoch_c1 = 1'b0;
    lookup_read_c1 = 1'b0;
    line_addr_c1 = '0;
    expect_valid = 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int window = 0; window < NUM_WINDOWS; window++) model[bank][window] = '0;
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // ENABLES OF ONE WINDOW
    // Window 3 of bank 0 covers lines 100 to 200 with each enable setting,
    // and window 9 below the same lines takes writes only.
    for (int setting = 0; setting < 4; setting++) begin
      set_window(1'b0, 3, 42'd100, 42'd200, setting[0], setting[1], 10'd33);
      step(1'b0, 1'b0, 1'b0, '0);
      step(1'b1, 1'b0, 1'b0, 42'd100);
      step(1'b1, 1'b0, 1'b1, 42'd100);
      step(1'b1, 1'b0, 1'b0, 42'd200);
      step(1'b1, 1'b0, 1'b1, 42'd200);
      step(1'b1, 1'b0, 1'b1, 42'd201);
      step(1'b1, 1'b1, 1'b1, 42'd150);
      step(1'b0, 1'b0, 1'b1, 42'd150);
    end
    set_window(1'b0, 9, 42'd0, 42'd1000, 1'b1, 1'b0, 10'd99);
    step(1'b0, 1'b0, 1'b0, '0);
    step(1'b1, 1'b0, 1'b0, 42'd150);
    step(1'b1, 1'b0, 1'b1, 42'd150);
    step(1'b1, 1'b0, 1'b1, 42'd500);

    // RANDOM WINDOWS AND LINES
    for (int batch = 0; batch < Batches; batch++) begin
      step(1'b0, 1'b0, 1'b0, '0);
      center = random_line();
      random_windows(center);
      step(1'b0, 1'b0, 1'b0, '0);
      for (int lookup = 0; lookup < LookupsPerBatch; lookup++) begin
        bit epoch;
        epoch = 1'($urandom);
        step($urandom_range(7) != 0, epoch, 1'($urandom), line_near(epoch, center));
      end
    end
    step(1'b0, 1'b0, 1'b0, '0);
    step(1'b0, 1'b0, 1'b0, '0);

    // RESULT
    check(kind_hits[0] > 1000 && kind_hits[1] > 1000, $sformatf(
          "only %0d write and %0d read hits", kind_hits[0], kind_hits[1]));
    check(skipped_by_direction > 1000, $sformatf(
          "only %0d lookups passed over a window by its enable", skipped_by_direction));
    check(bound_hits > 500, $sformatf("only %0d hits on a bound", bound_hits));
    check(misses > 500, $sformatf("only %0d misses", misses));
    $display("write hits %0d, read hits %0d, skipped by enable %0d, bound hits %0d, misses %0d",
             kind_hits[0], kind_hits[1], skipped_by_direction, bound_hits, misses);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_bss_window_match failed");
    end
    $finish;
  end

endmodule
