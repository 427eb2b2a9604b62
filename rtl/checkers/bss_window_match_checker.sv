// Lookup assertions for bss_window_match.
module bss_window_match_checker
  import bss_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   lookup_valid_c1,
    input logic                   lookup_valid_c2_q,
    input logic                   hit_c2,
    input logic [NUM_WINDOWS-1:0] first_one_hot
);

  hit_only_for_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) hit_c2 |-> lookup_valid_c2_q)
  else $error("window hit without a lookup");

  first_window_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(first_one_hot))
  else $error("priority encoder picked more than one window");

  lookup_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(lookup_valid_c1))
  else $error("window lookup valid is unknown");

endmodule
