// Reset synchronizer with asynchronous assertion and synchronous release.
module bss_reset_sync (
    input  logic clk,
    input  logic rst_async_n,
    output logic rst_sync_n
);

  logic stage_first_q;
  logic stage_second_q;

  always_ff @(posedge clk or negedge rst_async_n) begin
    if (!rst_async_n) begin
      stage_first_q  <= 1'b0;
      stage_second_q <= 1'b0;
    end else begin
      stage_first_q  <= 1'b1;
      stage_second_q <= stage_first_q;
    end
  end

  assign rst_sync_n = stage_second_q;

endmodule
