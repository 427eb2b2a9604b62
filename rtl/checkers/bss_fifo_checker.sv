// Handshake and occupancy assertions for bss_fifo.
module bss_fifo_checker #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           in_valid,
    input logic                           in_ready,
    input logic [              WIDTH-1:0] in_data,
    input logic                           out_valid,
    input logic                           out_ready,
    input logic [              WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH + 1) - 1:0] count
);

  localparam int CountWidth = $clog2(DEPTH + 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(DEPTH);

  logic push;
  logic pop;
  logic armed_q;
  logic stalled_q;
  logic [WIDTH-1:0] out_data_q;
  logic [CountWidth-1:0] count_expected_q;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // PREVIOUS CYCLE
  // Copies are kept in flops rather than sampled with $past, because $past
  // under disable iff makes the linter see rst_n as a synchronous reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else begin
      armed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    stalled_q <= out_valid && !out_ready;
    out_data_q <= out_data;
    count_expected_q <= count + CountWidth'(push) - CountWidth'(pop);
  end

  // OCCUPANCY
  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= DEPTH)
  else $error("count %0d above depth %0d", count, DEPTH);

  count_tracks_handshakes :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q |-> count == count_expected_q)
  else $error("count did not follow push and pop");

  // NO PUSH WHEN FULL, NO POP WHEN EMPTY
  ready_low_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (count != FullCount))
  else $error("in_ready disagrees with count %0d", count);

  valid_low_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != '0))
  else $error("out_valid disagrees with count %0d", count);

  // OUTPUT HELD UNDER BACKPRESSURE
  output_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q && stalled_q |-> out_valid && out_data == out_data_q)
  else $error("output changed while stalled");

  // KNOWN CONTROLS
  controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {in_valid, in_ready, out_valid, out_ready}
  ))
  else $error("handshake signal is unknown");

  data_known :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !$isunknown(in_data))
  else $error("pushed data is unknown");

endmodule
