// Round-robin arbiter that starts the search after the last winner.
module bss_rr_arbiter #(
    parameter int NUM = 4
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [        NUM-1:0] request,
    input  logic                   advance,
    output logic [        NUM-1:0] grant,
    output logic                   grant_valid,
    output logic [$clog2(NUM)-1:0] grant_index
);

  localparam int IndexWidth = $clog2(NUM);

  if (NUM < 2) begin : g_num_check
    $error("bss_rr_arbiter needs NUM of at least 2");
  end

  logic [NUM-1:0] above_winner_q;  // requesters after the last winner
  logic [NUM-1:0] request_above;
  logic [NUM-1:0] grant_above;
  logic [NUM-1:0] grant_any;
  logic [NUM-1:0] grant_and_below;

  // LOWEST SET BIT OF BOTH HALVES
  // The masked copy stands for the upper half of a doubled request vector, so
  // two short carry chains run side by side instead of one of 2*NUM bits.
  assign request_above = request & above_winner_q;
  assign grant_above = request_above & (~request_above + 1'b1);
  assign grant_any = request & (~request + 1'b1);

  assign grant_valid = |request;
  assign grant = (|request_above) ? grant_above : grant_any;

  // INDEX ENCODE
  always_comb begin
    grant_index = '0;
    for (int slot = 0; slot < NUM; slot++) begin
      grant_index |= grant[slot] ? IndexWidth'(slot) : '0;
    end
  end

  // POINTER
  assign grant_and_below = grant | (grant - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_winner_q <= '1;
    end else if (advance && grant_valid) begin
      above_winner_q <= ~grant_and_below;
    end
  end

endmodule
