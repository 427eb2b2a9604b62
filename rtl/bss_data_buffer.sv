// Line data and strobe storage, one slot per tracker entry.
module bss_data_buffer
  import bss_pkg::*;
(
    input logic clk,

    // The buffer holds no control state. The reset is kept so every unit
    // shows the same clock and reset ports, and the checker samples it.
    /* verilator lint_off UNUSEDSIGNAL */
    (* unused *) input logic rst_n,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                       ing_dbuf_write_valid,
    input  logic         [INDEX_W-1:0] ing_dbuf_write_index,
    input  buffer_word_t               ing_dbuf_write_word,
    input  logic                       trk_dbuf_read_valid,
    input  logic         [INDEX_W-1:0] trk_dbuf_read_index,
    output buffer_word_t               dbuf_all_read_word_c7
);

  bss_ram_1r1w #(
      .ADDR_WIDTH(INDEX_W),
      .DATA_WIDTH(BUFFER_W)
  ) u_ram (
      .clk          (clk),
      .write_enable (ing_dbuf_write_valid),
      .write_address(ing_dbuf_write_index),
      .write_data   (ing_dbuf_write_word),
      .read_enable  (trk_dbuf_read_valid),
      .read_address (trk_dbuf_read_index),
      .read_data    (dbuf_all_read_word_c7)
  );

endmodule
