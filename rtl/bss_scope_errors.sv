// Sticky SCOPE_ERROR flags, the log filter and the count of filtered errors.
module bss_scope_errors
  import bss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic               error_valid_c4,  // filtered error of a scoped line or AR
    input  logic [SCOPE_W-1:0] error_scope_c4,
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
  assign offer_c4 = error_valid_c4 && !error_q[error_scope_c4];

  // STICKY FLAGS
  // Only an offered error sets its bit. An error held back finds the bit
  // already set, so a W1C clear in its cycle still takes effect, while an
  // offered error in the cycle of a clear leaves the bit set.
  always_comb begin
    set_one_hot = '0;
    set_one_hot[error_scope_c4] = offer_c4;
  end

  assign error_update = offer_c4 || (rgs_cls_scope_error_clear != '0);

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
          valid: error_valid_c4,
          scope: error_valid_c4 ? error_scope_c4 : '0
      };
    end
  end

endmodule
