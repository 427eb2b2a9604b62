// Formal harness for bss_rr_arbiter with free requests and advance.
module bss_rr_arbiter_harness #(
    parameter int NUM = 4
) (
    input logic           clk,
    input logic           rst_n,
    input logic [NUM-1:0] request,
    input logic           advance
);

  logic [NUM-1:0] grant;
  logic grant_valid;
  logic [$clog2(NUM)-1:0] grant_index;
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

  bss_rr_arbiter #(
      .NUM(NUM)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (advance),
      .grant      (grant),
      .grant_valid(grant_valid),
      .grant_index(grant_index)
  );

endmodule
