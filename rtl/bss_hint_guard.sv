// Compares each C1 write line with the line ranges of hinted reads.
module bss_hint_guard
  import bss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Only valid and the line address of the shared C1 line are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input line_t ing_hgd_line_c1,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic        [     NUM_PORTS-1:0][AR_QUEUE_DEPTH-1:0] rgt_hgd_watch,
    input line_range_t [     NUM_PORTS-1:0][AR_QUEUE_DEPTH-1:0] rgt_hgd_range,
    input logic        [NUM_HINT_SLOTS-1:0]                     mm_hgd_slot_busy,
    input line_range_t [NUM_HINT_SLOTS-1:0]                     mm_hgd_slot_range,

    output logic hgd_cls_match_c2
);

  // UNIT RESET
  logic rst_unit_n;

  bss_reset_stage u_reset_stage (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_unit_n(rst_unit_n)
  );

  localparam int NumGateEntries = NUM_PORTS * AR_QUEUE_DEPTH;
  localparam int NumRanges = NumGateEntries + NUM_HINT_SLOTS;

  logic [PAGE_W-1:0] page_c1;
  logic [PAGE_LINE_W-1:0] line_index_c1;
  logic [NumRanges-1:0] watched;
  line_range_t [NumRanges-1:0] ranges;
  logic [NumRanges-1:0] inside_c1;
  logic match_c1;
  logic match_c2_q;

  assign page_c1 = ing_hgd_line_c1.line_addr[LINE_ADDR_W-1:PAGE_LINE_W];
  assign line_index_c1 = ing_hgd_line_c1.line_addr[PAGE_LINE_W-1:0];

  // GATE ENTRIES, THEN HINT SLOTS
  assign watched = {mm_hgd_slot_busy, rgt_hgd_watch};
  assign ranges = {mm_hgd_slot_range, rgt_hgd_range};

  // C1 RANGE COMPARE
  // Each range is checked with three compares side by side, the 36-bit page
  // equality and the two 6-bit index bounds, and the 48 results meet in one
  // OR tree ahead of the flop. Every input comes from a register, so the
  // path is about a dozen gate levels after the fan-out of the line address.
  for (genvar range = 0; range < NumRanges; range++) begin : g_range
    logic same_page;
    logic from_first;
    logic to_last;

    assign same_page = (ranges[range].page == page_c1);
    assign from_first = (ranges[range].first <= line_index_c1);
    assign to_last = (line_index_c1 <= ranges[range].last);
    assign inside_c1[range] = watched[range] && same_page && from_first && to_last;
  end

  assign match_c1 = ing_hgd_line_c1.valid && (inside_c1 != '0);

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      match_c2_q <= 1'b0;
    end else begin
      match_c2_q <= match_c1;
    end
  end

  assign hgd_cls_match_c2 = match_c2_q;

endmodule
