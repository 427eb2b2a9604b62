// Macro access and ECC assertions for bss_tag_table.
module bss_tag_table_checker
  import bss_pkg::*;
#(
    parameter int NUM_MACROS = 16,
    parameter int NUM_REQUESTERS = 3
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               init_done_q,
    input logic                                               active_bank,
    input logic                                               lookup_valid_c2,
    input logic        [NUM_MACROS-1:0]                       lookup_hit,
    input logic        [NUM_MACROS-1:0]                       access_hit,
    input tag_access_t                                        access,
    input logic        [NUM_MACROS-1:0][  NUM_REQUESTERS-1:0] macro_request,
    input logic        [NUM_MACROS-1:0]                       macro_write,
    input logic        [NUM_MACROS-1:0][TAG_MACRO_ADDR_W-1:0] macro_address,
    input logic        [TAG_WORD_W-1:0]                       macro_write_data,
    input tag_entry_t                                         entry_c3,
    input logic                                               corrected_c3,
    input logic                                               uncorrectable_c3,
    input logic                                               read_uncorrectable,
    input logic                                               read_corrected,
    input tag_ref_t                                           read_tag
);

  // Written out, so that a wrong inversion constant in the package fails
  localparam logic [TAG_WORD_W-1:0] ResetWord = 39'h03_0000_0000;

  logic read_issued_q;
  logic lookup_issued_q;
  tag_ref_t expected_read_tag_q;

  // APB READ HISTORY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_issued_q   <= 1'b0;
      lookup_issued_q <= 1'b0;
    end else begin
      read_issued_q   <= access.valid && !access.write;
      lookup_issued_q <= lookup_valid_c2;
    end
  end

  always_ff @(posedge clk) begin
    expected_read_tag_q <= '{bank: !active_bank, index: access.index};
  end

  // ONE ACCESS PER MACRO
  // Lookups use the line's bank and APB only the unlocked shadow bank, so the
  // two never meet on one macro.
  for (genvar macro = 0; macro < NUM_MACROS; macro++) begin : g_macro
    lookup_and_apb_apart :
    assert property (@(posedge clk) disable iff (!rst_n) !(lookup_hit[macro] && access_hit[macro]))
    else $error("macro %0d sees a lookup and an APB access in one cycle", macro);

    sweep_writes_reset_word :
    assert property (@(posedge clk) disable iff (!rst_n)
        !init_done_q |-> macro_request[macro] != '0 && macro_write[macro]
        && macro_write_data == ResetWord)
    else $error("macro %0d is not written with the reset word during the sweep", macro);

    request_follows_hit :
    assert property (@(posedge clk) disable iff (!rst_n)
        init_done_q |-> (macro_request[macro] != '0) == (lookup_hit[macro] || access_hit[macro]))
    else
      $error(
          "macro %0d request %b, lookup %0b, APB %0b",
          macro,
          macro_request[macro],
          lookup_hit[macro],
          access_hit[macro]
      );

    apb_write_word :
    assert property (@(posedge clk) disable iff (!rst_n)
        init_done_q && access_hit[macro] && access.write
        |-> macro_write[macro] && macro_write_data == access.word
        && macro_address[macro] == access.index[TAG_MACRO_ADDR_W-1:0])
    else $error("macro %0d written with %h, access word %h", macro, macro_write_data, access.word);

    apb_read_address :
    assert property (@(posedge clk) disable iff (!rst_n)
        init_done_q && access_hit[macro] && !access.write
        |-> !macro_write[macro] && macro_address[macro] == access.index[TAG_MACRO_ADDR_W-1:0])
    else $error("macro %0d does not read index %0d for APB", macro, access.index);

    lookup_reads :
    assert property (@(posedge clk) disable iff (!rst_n) lookup_hit[macro] |-> !macro_write[macro])
    else $error("macro %0d does not read for a lookup", macro);
  end

  // SWEEP
  sweep_ignores_flip :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done_q |-> macro_write_data == ResetWord)
  else $error("sweep word %h is not the reset word", macro_write_data);

  no_apb_during_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) access.valid |-> init_done_q)
  else $error("tag-table APB access before the sweep ended");

  no_lookup_during_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid_c2 |-> init_done_q)
  else $error("tag-table lookup before the sweep ended");

  init_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) init_done_q |=> init_done_q)
  else $error("init done fell without a reset");

  // DECODED READS
  lookup_flags_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_issued_q |-> !$isunknown(
      {entry_c3, corrected_c3, uncorrectable_c3}
  ) && !(corrected_c3 && uncorrectable_c3))
  else $error("lookup read is unknown or both corrected and uncorrectable");

  read_flags_follow_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_corrected || read_uncorrectable |-> read_issued_q)
  else $error("APB read ECC flag without a read");

  read_flags_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_corrected && read_uncorrectable))
  else $error("APB read both corrected and uncorrectable");

  read_names_shadow_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_issued_q |-> read_tag == expected_read_tag_q)
  else $error("APB read reports bank %0d index %0d", read_tag.bank, read_tag.index);

  controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {lookup_valid_c2, access.valid, read_corrected, read_uncorrectable}
  ))
  else $error("tag-table lookup, access or read flag is unknown");

endmodule
