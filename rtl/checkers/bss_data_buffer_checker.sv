// Slot use assertions for bss_data_buffer.
module bss_data_buffer_checker
  import bss_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               ing_dbuf_write_valid,
    input logic [INDEX_W-1:0] ing_dbuf_write_index,
    input logic               trk_dbuf_read_valid,
    input logic [INDEX_W-1:0] trk_dbuf_read_index
);

  logic [NUM_ENTRIES-1:0] written_q;

  // SLOTS WRITTEN SINCE RESET
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (ing_dbuf_write_valid) begin
      written_q[ing_dbuf_write_index] <= 1'b1;
    end
  end

  // A line is written at C1 and read no earlier than C5, so a read of a slot
  // never written since reset is a tracker fault.
  read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_dbuf_read_valid |-> written_q[trk_dbuf_read_index])
  else $error("data buffer slot %0d read before it was written", $sampled(trk_dbuf_read_index));

  // KNOWN CONTROLS
  controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {ing_dbuf_write_valid, trk_dbuf_read_valid}
  ))
  else $error("data buffer enable is unknown");

  write_index_known :
  assert property (@(posedge clk) disable iff (!rst_n) ing_dbuf_write_valid |-> !$isunknown(
      ing_dbuf_write_index
  ))
  else $error("data buffer write index is unknown");

  read_index_known :
  assert property (@(posedge clk) disable iff (!rst_n) trk_dbuf_read_valid |-> !$isunknown(
      trk_dbuf_read_index
  ))
  else $error("data buffer read index is unknown");

endmodule
