// Control assertions for bss_ram_1rw.
module bss_ram_1rw_checker #(
    parameter int ADDR_WIDTH = 7,
    parameter int DATA_WIDTH = 39,
    parameter int NUM_REQUESTERS = 1
) (
    input logic                      clk,
    input logic [NUM_REQUESTERS-1:0] request,
    input logic                      enable,
    input logic                      write,
    input logic [    ADDR_WIDTH-1:0] address,
    input logic [    DATA_WIDTH-1:0] write_data
);

  // The wrapper has no reset, so the requests are expected to be known from
  // the first clock edge, which holds when they come from reset flops.
  requests_known :
  assert property (@(posedge clk) !$isunknown(request))
  else $error("request %b is unknown", request);

  one_access_per_cycle :
  assert property (@(posedge clk) $onehot0(request))
  else $error("requests %b meet on the one port", request);

  controls_known :
  assert property (@(posedge clk) enable |-> !$isunknown({write, address}))
  else $error("write or address is unknown while enabled");

  write_data_known :
  assert property (@(posedge clk) enable && write |-> !$isunknown(write_data))
  else $error("write data is unknown");

endmodule
