// Saturating counter at a narrow width and at 32 bits, against a model.
module tb_sat_counter;

  localparam int NarrowWidth = 3;
  localparam int WideWidth = 32;
  localparam int RandomCycles = 4000;
  localparam int MaxCycles = 20000;
  localparam logic [WideWidth-1:0] WidePreset = 32'hFFFF_FFF0;

  // CLOCK, RESET AND WATCHDOG
  logic clk;
  logic rst_n;
  int   passed;
  int   failed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $fatal(1, "watchdog: no result after %0d cycles", MaxCycles);
  end

  function automatic void check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("%s", message);
    end
  endfunction

  // DESIGNS
  logic narrow_valid;
  logic narrow_clear;
  logic [NarrowWidth-1:0] narrow_count;
  logic wide_valid;
  logic wide_clear;
  logic [WideWidth-1:0] wide_count;

  bss_sat_counter #(
      .WIDTH(NarrowWidth)
  ) u_narrow (
      .clk        (clk),
      .rst_n      (rst_n),
      .count_valid(narrow_valid),
      .clear      (narrow_clear),
      .count      (narrow_count)
  );

  bss_sat_counter #(
      .WIDTH(WideWidth)
  ) u_wide (
      .clk        (clk),
      .rst_n      (rst_n),
      .count_valid(wide_valid),
      .clear      (wide_clear),
      .count      (wide_count)
  );

  // MODEL
  // An event in the cycle of a clear counts after the clear.
  longint narrow_expected;
  longint wide_expected;
  int narrow_saturated_events;
  int narrow_clears_with_event;
  int wide_saturated_events;

  function automatic longint next_count(input longint count, input bit valid, input bit clear,
                                        input int width);
    longint maximum = (longint'(1) << width) - 1;
    if (clear) return longint'(valid);
    if (valid && count < maximum) return count + 1;
    return count;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      narrow_expected <= 0;
      wide_expected   <= 0;
    end else begin
      check(longint'(narrow_count) == narrow_expected, $sformatf(
            "narrow count %0d, expected %0d", narrow_count, narrow_expected));
      check(longint'(wide_count) == wide_expected, $sformatf(
            "wide count %h, expected %h", wide_count, wide_expected));
      if (narrow_valid && !narrow_clear && narrow_expected == (1 << NarrowWidth) - 1) begin
        narrow_saturated_events++;
      end
      if (narrow_valid && narrow_clear) narrow_clears_with_event++;
      if (wide_valid && !wide_clear && wide_expected == 64'hFFFF_FFFF) wide_saturated_events++;
      narrow_expected <= next_count(narrow_expected, narrow_valid, narrow_clear, NarrowWidth);
      wide_expected   <= next_count(wide_expected, wide_valid, wide_clear, WideWidth);
    end
  end

  // STIMULUS
  task automatic drive(input bit valid, input bit clear);
    #1;
    wide_valid = valid;
    wide_clear = clear;
    @(posedge clk);
  endtask

  initial begin
    rst_n = 1'b0;
    narrow_valid = 1'b0;
    narrow_clear = 1'b0;
    wide_valid = 1'b0;
    wide_clear = 1'b0;
    repeat (3) @(posedge clk);

    // The 32-bit counter starts near its maximum, so saturation needs no 2^32
    // events. The value is written into the counter flop from here, after the
    // last clock edge in reset, and the reset then ends before the next edge.
    // The flop keeps it, because it only clears on an edge in reset. The
    // design itself has no preset input.
    #1;
    u_wide.count_q = WidePreset;
    wide_expected = longint'(WidePreset);
    rst_n = 1'b1;
    @(posedge clk);
    check(wide_count == WidePreset, $sformatf("wide preset reads %h", wide_count));

    // 32 BITS: up to the maximum, held there, then cleared
    repeat (15) drive(1'b1, 1'b0);
    drive(1'b0, 1'b0);
    check(wide_count == 32'hFFFF_FFFF, $sformatf("wide count %h after 15 events", wide_count));
    repeat (20) drive(1'b1, 1'b0);
    drive(1'b0, 1'b0);
    check(wide_count == 32'hFFFF_FFFF, $sformatf("wide count %h past saturation", wide_count));
    drive(1'b0, 1'b1);
    drive(1'b0, 1'b0);
    check(wide_count == '0, $sformatf("wide count %h after a clear", wide_count));
    drive(1'b1, 1'b1);
    drive(1'b0, 1'b0);
    check(wide_count == 32'd1, $sformatf("wide count %h after a clear with an event", wide_count));
    repeat (20) drive(1'($urandom), 1'($urandom_range(7) == 0));
    drive(1'b0, 1'b0);

    // NARROW: random events and clears, mostly events, so the count often
    // reaches its maximum of 7 and is cleared from it
    for (int cycle = 0; cycle < RandomCycles; cycle++) begin
      #1;
      narrow_valid = $urandom_range(9) != 0;
      narrow_clear = $urandom_range(15) == 0;
      @(posedge clk);
    end
    #1;
    narrow_valid = 1'b0;
    narrow_clear = 1'b0;

    // Reset in the middle of counting
    narrow_valid = 1'b1;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b0;
    @(posedge clk);
    #1 rst_n = 1'b1;
    narrow_valid = 1'b0;
    @(posedge clk);
    check(narrow_count == '0 && wide_count == '0, "counts not zero after reset");
    repeat (2) @(posedge clk);

    check(narrow_saturated_events >= 100, $sformatf(
          "only %0d narrow events at saturation", narrow_saturated_events));
    check(narrow_clears_with_event >= 20, $sformatf(
          "only %0d narrow clears with an event", narrow_clears_with_event));
    check(wide_saturated_events >= 20, $sformatf(
          "only %0d wide events at saturation", wide_saturated_events));
    $display(
        "narrow events at saturation %0d, clears with an event %0d, wide events at saturation %0d",
        narrow_saturated_events, narrow_clears_with_event, wide_saturated_events);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_sat_counter failed");
    end
    $finish;
  end

endmodule
