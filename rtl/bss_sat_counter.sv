// Event counter that stops at its maximum and clears on request.
module bss_sat_counter #(
    parameter int WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             count_valid,  // one event
    input  logic             clear,
    output logic [WIDTH-1:0] count
);

  logic [WIDTH-1:0] count_q;
  logic [  WIDTH:0] count_sum;
  logic [WIDTH-1:0] count_kept;

  // An event in the cycle of a clear is counted after it, so the clear loses
  // no event. Both outcomes are formed ahead of the late clear.
  assign count_sum  = {1'b0, count_q} + (WIDTH + 1)'(1);
  assign count_kept = count_sum[WIDTH] ? count_q : count_sum[WIDTH-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (count_valid || clear) begin
      count_q <= clear ? WIDTH'(count_valid) : count_kept;
    end
  end

  assign count = count_q;

endmodule
