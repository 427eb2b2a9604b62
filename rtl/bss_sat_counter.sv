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

  localparam logic [WIDTH-1:0] LastStep = {{(WIDTH - 1) {1'b1}}, 1'b0};  // one below the maximum

  logic [WIDTH-1:0] count_q;
  logic             full_q;  // count_q holds the maximum
  logic [WIDTH-1:0] count_sum;
  logic [WIDTH-1:0] count_kept;

  // The stop is taken from a flag that is set one event ahead, because the
  // carry out of the increment, fanned out to every bit, was the slowest path
  // of the register block. An event in the cycle of a clear is counted after
  // it, so the clear loses no event.
  assign count_sum  = count_q + 1'b1;
  assign count_kept = full_q ? count_q : count_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      full_q  <= 1'b0;
    end else if (count_valid || clear) begin
      count_q <= clear ? WIDTH'(count_valid) : count_kept;
      full_q  <= !clear && (full_q || count_q == LastStep);
    end
  end

  assign count = count_q;

endmodule
