// Reset flop of one unit, released a clock after the block's synchronizer.
module bss_reset_stage (
    input  logic clk,
    input  logic rst_n,
    output logic rst_unit_n
);

  logic release_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= 1'b0;
    end else begin
      release_q <= 1'b1;
    end
  end

  assign rst_unit_n = release_q;

endmodule
