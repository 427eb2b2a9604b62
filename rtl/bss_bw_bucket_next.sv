// Next token count and empty flag of one bucket, with and without the take.
module bss_bw_bucket_next
  import bss_pkg::*;
#(
    parameter int COUNT_W = TOKEN_W + 1,  // signed count
    parameter int LINES_W = 7
) (
    input regulator_part_t               settings,   // of the regulator's next bank
    input logic signed     [  COUNT_W:0] headroom,   // its BURST minus RATE
    input logic                          load,       // turned on by the switch
    input logic                          add,        // refill
    input logic signed     [COUNT_W-1:0] count,
    input logic            [LINES_W-1:0] take_lines,

    output logic signed [COUNT_W-1:0] kept_count,
    output logic                      kept_empty,
    output logic signed [COUNT_W-1:0] taken_count,
    output logic                      taken_empty
);

  localparam int WideW = COUNT_W + 1;  // a count plus RATE fits

  logic signed [WideW-1:0] burst;
  logic burst_empty;
  logic signed [WideW-1:0] start[2];  // kept, taken
  logic signed [WideW-1:0] result[2];
  logic [1:0] result_empty;

  // A count never exceeds BURST of the regulator's bank, so limiting every
  // result to BURST of the next bank is the switch limit and changes nothing
  // without a switch. A negative count stays below the limit. The refill
  // limit compares the count with BURST minus RATE rather than the sum with
  // BURST, so the sum is not ahead of the compare.
  assign burst = $signed({{(WideW - TOKEN_W) {1'b0}}, settings.burst});
  assign burst_empty = (settings.burst == '0);

  assign start[0] = WideW'(count);
  assign start[1] = WideW'(count) - $signed({{(WideW - LINES_W) {1'b0}}, take_lines});

  for (genvar kind = 0; kind < 2; kind++) begin : g_kind
    logic signed [WideW-1:0] sum;
    logic limit_held;
    logic limit_added;
    logic empty_held;
    logic empty_added;

    assign sum = start[kind] + $signed({{(WideW - TOKEN_W) {1'b0}}, settings.rate});

    // WITHOUT REFILL
    assign limit_held = load || (start[kind] > burst);
    assign empty_held = limit_held ? burst_empty : (start[kind] <= 0);

    // WITH REFILL
    assign limit_added = load || (start[kind] > headroom);
    assign empty_added = limit_added ? burst_empty : (sum <= 0);

    assign result[kind] = add ? (limit_added ? burst : sum) : (limit_held ? burst : start[kind]);
    assign result_empty[kind] = settings.enable && (add ? empty_added : empty_held);
  end

  assign kept_count  = COUNT_W'(result[0]);
  assign kept_empty  = result_empty[0];
  assign taken_count = COUNT_W'(result[1]);
  assign taken_empty = result_empty[1];

endmodule
