// Access and lookup assertions for bss_rule_tcam.
module bss_rule_tcam_checker
  import bss_pkg::*;
#(
    parameter int NUM_GROUPS = 8
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          lookup_valid_c1,
    input logic                          lookup_epoch_c1,
    input logic                          lookup_valid_c2_q,
    input logic                          hit_c2,
    input logic         [NUM_GROUPS-1:0] first_one_hot,
    input logic         [ NUM_RULES-1:0] match_c1,
    input logic         [ NUM_RULES-1:0] rule_applies_c1,
    input logic                          lookup_read_c1,
    input logic         [ NUM_RULES-1:0] kind_enable_c1,
    input tcam_access_t                  rgs_cls_tcam_access
);

  word_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rgs_cls_tcam_access.valid |-> rgs_cls_tcam_access.word <= 4'd9)
  else $error("TCAM access to word %0d", rgs_cls_tcam_access.word);

  hit_only_for_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) hit_c2 |-> lookup_valid_c2_q)
  else $error("TCAM hit without a lookup");

  first_match_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(first_one_hot))
  else $error("priority encoder picked more than one rule group");

  match_only_where_applies :
  assert property (@(posedge clk) disable iff (!rst_n) (match_c1 & ~rule_applies_c1) == '0)
  else $error("rules %h match without applying", $sampled(match_c1 & ~rule_applies_c1));

  match_only_for_its_kind :
  assert property (@(posedge clk) disable iff (!rst_n) (match_c1 & ~kind_enable_c1) == '0)
  else
    $error(
        "rules %h match a %s without its enable",
        $sampled(
            match_c1 & ~kind_enable_c1
        ),
        lookup_read_c1 ? "read" : "write"
    );

  controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {lookup_valid_c1, rgs_cls_tcam_access.valid}
  ))
  else $error("TCAM lookup or access valid is unknown");

  lookup_known :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid_c1 |-> !$isunknown(
      {lookup_epoch_c1, lookup_read_c1}
  ))
  else $error("TCAM lookup epoch or kind is unknown");

  access_known :
  assert property (@(posedge clk) disable iff (!rst_n) rgs_cls_tcam_access.valid |-> !$isunknown(
      rgs_cls_tcam_access
  ))
  else $error("TCAM access fields are unknown");

endmodule
