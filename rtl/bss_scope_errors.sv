// Sticky SCOPE_ERROR flags, the log filter and the count of SCOPE_RANGE lines.
module bss_scope_errors
  import bss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic               range_valid_c4,  // SCOPE_RANGE line in C4
    input  logic [SCOPE_W-1:0] range_scope_c4,
    output logic               offer_c4,

    input  logic         [NUM_SCOPES-1:0] rgs_cls_scope_error_clear,
    output logic         [NUM_SCOPES-1:0] cls_rgs_scope_error,
    output scope_event_t                  cls_rgs_scope_count
);

  logic [NUM_SCOPES-1:0] error_q;
  logic [NUM_SCOPES-1:0] set_one_hot;
  logic error_update;

  // LOG FILTER
  // The flags are updated at the end of C4, so a line reads the flags that
  // the line before it left and back-to-back lines need no bypass.
  assign offer_c4 = range_valid_c4 && !error_q[range_scope_c4];

  // STICKY FLAGS
  // A set in the cycle of a W1C clear of the same bit wins.
  always_comb begin
    set_one_hot = '0;
    set_one_hot[range_scope_c4] = range_valid_c4;
  end

  assign error_update = range_valid_c4 || (rgs_cls_scope_error_clear != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= '0;
    end else if (error_update) begin
      error_q <= (error_q & ~rgs_cls_scope_error_clear) | set_one_hot;
    end
  end

  assign cls_rgs_scope_error = error_q;

  // COUNT EVENT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cls_rgs_scope_count <= '0;
    end else begin
      cls_rgs_scope_count <= '{
          valid: range_valid_c4,
          scope: range_valid_c4 ? range_scope_c4 : '0
      };
    end
  end

endmodule
