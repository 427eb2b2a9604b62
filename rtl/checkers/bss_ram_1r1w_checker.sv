// Port assertions for bss_ram_1r1w.
module bss_ram_1r1w_checker #(
    parameter int ADDR_WIDTH = 7,
    parameter int DATA_WIDTH = 576
) (
    input logic                  clk,
    input logic                  write_enable,
    input logic [ADDR_WIDTH-1:0] write_address,
    input logic [DATA_WIDTH-1:0] write_data,
    input logic                  read_enable,
    input logic [ADDR_WIDTH-1:0] read_address
);

  // Read data of a row written in the same cycle is undefined in the macro.
  no_read_during_write :
  assert property (@(posedge clk) !(write_enable && read_enable && write_address == read_address))
  else $error("read and write of row %0d in one cycle", read_address);

  // KNOWN CONTROLS
  enables_known :
  assert property (@(posedge clk) !$isunknown({write_enable, read_enable}))
  else $error("enable is unknown");

  write_known :
  assert property (@(posedge clk) write_enable |-> !$isunknown({write_address, write_data}))
  else $error("write address or data is unknown");

  read_known :
  assert property (@(posedge clk) read_enable |-> !$isunknown(read_address))
  else $error("read address is unknown");

endmodule
