// Lookup assertions for bss_window_match.
module bss_window_match_checker
  import bss_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   lookup_valid_c1,
    input logic                   lookup_read_c1,
    input logic [NUM_WINDOWS-1:0] kind_enable_c1,
    input logic [NUM_WINDOWS-1:0] inside_c1,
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

  inside_only_for_its_kind :
  assert property (@(posedge clk) disable iff (!rst_n) (inside_c1 & ~kind_enable_c1) == '0)
  else $error("windows %h hit without the enable of the line's kind", $sampled(inside_c1));

  lookup_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(lookup_valid_c1))
  else $error("window lookup valid is unknown");

  kind_known :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid_c1 |-> !$isunknown(
      lookup_read_c1
  ))
  else $error("window lookup kind is unknown");

endmodule
