// Match assertions for bss_hint_guard.
module bss_hint_guard_checker
  import bss_pkg::*;
(
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 line_valid_c1,
    input logic        [   LINE_ADDR_W-1:0]                     line_addr_c1,
    input logic        [     NUM_PORTS-1:0][AR_QUEUE_DEPTH-1:0] rgt_hgd_watch,
    input line_range_t [     NUM_PORTS-1:0][AR_QUEUE_DEPTH-1:0] rgt_hgd_range,
    input logic        [NUM_HINT_SLOTS-1:0]                     mm_hgd_slot_busy,
    input line_range_t [NUM_HINT_SLOTS-1:0]                     mm_hgd_slot_range,
    input logic                                                 hgd_cls_match_c2
);

  logic expected_c1;
  logic expected_c2_q;
  logic valid_c2_q;

  // A range is the span of whole line addresses from its first to its last
  // line, which the unit splits into page and index compares.
  function automatic logic covers(input line_range_t range,
                                  input logic [LINE_ADDR_W-1:0] line_addr);
    return {range.page, range.first} <= line_addr && line_addr <= {range.page, range.last};
  endfunction

  always_comb begin
    expected_c1 = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int entry = 0; entry < AR_QUEUE_DEPTH; entry++) begin
        expected_c1 |= rgt_hgd_watch[port][entry] &&
            covers(rgt_hgd_range[port][entry], line_addr_c1);
      end
    end
    for (int slot = 0; slot < NUM_HINT_SLOTS; slot++) begin
      expected_c1 |= mm_hgd_slot_busy[slot] && covers(mm_hgd_slot_range[slot], line_addr_c1);
    end
    expected_c1 &= line_valid_c1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_c2_q <= 1'b0;
      valid_c2_q <= 1'b0;
    end else begin
      expected_c2_q <= expected_c1;
      valid_c2_q <= line_valid_c1;
    end
  end

  match_only_for_write_line :
  assert property (@(posedge clk) disable iff (!rst_n) hgd_cls_match_c2 |-> valid_c2_q)
  else $error("hint guard match without a write line in C1");

  match_follows_ranges :
  assert property (@(posedge clk) disable iff (!rst_n) hgd_cls_match_c2 == expected_c2_q)
  else $error("hint guard match %0b, expected %0b", hgd_cls_match_c2, expected_c2_q);

  line_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(line_valid_c1))
  else $error("hint guard line valid is unknown");

  watch_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rgt_hgd_watch, mm_hgd_slot_busy}
  ))
  else $error("hint guard watch or busy bits are unknown");

  match_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(hgd_cls_match_c2))
  else $error("hint guard match is unknown");

endmodule
