// Control assertions for bss_ram_1rw.
module bss_ram_1rw_checker #(
    parameter int ADDR_WIDTH = 7,
    parameter int DATA_WIDTH = 39
) (
    input logic                  clk,
    input logic                  enable,
    input logic                  write,
    input logic [ADDR_WIDTH-1:0] address,
    input logic [DATA_WIDTH-1:0] write_data
);

  // The wrapper has no reset, so enable is expected to be known from the
  // first clock edge, which holds when it comes from reset flops.
  enable_known :
  assert property (@(posedge clk) !$isunknown(enable))
  else $error("enable is unknown");

  controls_known :
  assert property (@(posedge clk) enable |-> !$isunknown({write, address}))
  else $error("write or address is unknown while enabled");

  write_data_known :
  assert property (@(posedge clk) enable && write |-> !$isunknown(write_data))
  else $error("write data is unknown");

endmodule
