// Macro access assertions for bss_tag_table.
module bss_tag_table_checker
  import bss_pkg::*;
#(
    parameter int NUM_MACROS = 8
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  init_done_q,
    input logic                  lookup_valid_c2,
    input logic [NUM_MACROS-1:0] lookup_hit,
    input logic [NUM_MACROS-1:0] access_hit,
    input logic                  access_valid
);

  // ONE ACCESS PER MACRO
  // Lookups use the line's bank and APB only the unlocked shadow bank, so the
  // two never meet on one macro.
  for (genvar macro = 0; macro < NUM_MACROS; macro++) begin : g_macro
    lookup_and_apb_apart :
    assert property (@(posedge clk) disable iff (!rst_n) !(lookup_hit[macro] && access_hit[macro]))
    else $error("macro %0d sees a lookup and an APB access in one cycle", macro);
  end

  // SWEEP
  no_apb_during_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) access_valid |-> init_done_q)
  else $error("tag-table APB access before the sweep ended");

  no_lookup_during_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid_c2 |-> init_done_q)
  else $error("tag-table lookup before the sweep ended");

  init_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) init_done_q |=> init_done_q)
  else $error("init done fell without a reset");

  controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({lookup_valid_c2, access_valid}))
  else $error("tag-table lookup or access valid is unknown");

endmodule
