// Handshake assertions for bss_skid.
module bss_skid_checker #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  logic armed_q;
  logic stalled_q;
  logic [WIDTH-1:0] out_data_q;

  // PREVIOUS CYCLE
  // Copies are kept in flops rather than sampled with $stable, because $stable
  // under disable iff makes the linter see rst_n as a synchronous reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else begin
      armed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    stalled_q  <= out_valid && !out_ready;
    out_data_q <= out_data;
  end

  // OUTPUT HELD UNDER BACKPRESSURE
  output_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q && stalled_q |-> out_valid && out_data == out_data_q)
  else $error("output changed while stalled");

  // SKID ENTRY ONLY BEHIND A FULL OUTPUT
  skid_behind_output :
  assert property (@(posedge clk) disable iff (!rst_n) !in_ready |-> out_valid)
  else $error("skid entry full with output empty");

  accept_fills_output :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_ready |=> out_valid)
  else $error("accepted data did not reach the output");

  // KNOWN CONTROLS
  controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {in_valid, in_ready, out_valid, out_ready}
  ))
  else $error("handshake signal is unknown");

  data_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_ready |-> !$isunknown(
      in_data
  ))
  else $error("accepted data is unknown");

endmodule
