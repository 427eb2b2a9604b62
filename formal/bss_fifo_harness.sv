// Formal harness for bss_fifo with a free producer and consumer.
module bss_fifo_harness #(
    parameter int WIDTH = 2,
    parameter int DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready
);

  logic in_ready;
  logic out_valid;
  logic [WIDTH-1:0] out_data;
  logic [$clog2(DEPTH + 1) - 1:0] count;
  logic started_q = 1'b0;

  // RESET AT THE START
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  bss_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

endmodule
