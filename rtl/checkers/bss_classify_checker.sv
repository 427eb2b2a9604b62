// Pipeline and decision assertions for bss_classify.
module bss_classify_checker
  import bss_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                line_valid_c1,
    input logic                                line_read_c1,
    input logic           [       INDEX_W-1:0] line_index_c1,
    input logic                                line_epoch_c1,
    input logic           [        PORT_W-1:0] line_port_c1,
    input logic           [     AR_SLOT_W-1:0] line_read_slot_c1,
    input logic           [   LINE_ADDR_W-1:0] line_addr_c1,
    input logic           [         RID_W-1:0] line_rid_c1,
    input logic                                line_tph_c1,
    input logic           [          PH_W-1:0] line_ph_c1,
    input logic           [          ST_W-1:0] line_st_c1,
    input steer_mode_e                         bank0_steer_mode,
    input steer_mode_e                         bank1_steer_mode,
    input logic                                bank0_read_hint,
    input logic                                bank1_read_hint,
    input logic                                rcf_cls_shadow_locked,
    input logic                                rcf_cls_active_bank,
    input logic           [NUM_PARTITIONS-1:0] rcf_cls_shrink,
    input logic                                hgd_cls_match_c2,
    input logic                                read_c4,
    input logic                                reserved_c4,
    input logic                                consume_valid,
    input logic                                take_valid,
    input decision_t                           cls_trk_decision_c5,
    input read_decision_t                      cls_rgt_decision_c5,
    input logic           [     NUM_BANKS-1:0] cls_rcf_read_inflight,
    input logic                                fallback_valid,
    input logic           [   PARTITION_W-1:0] fallback_partition,
    input part_event_t                         throttle,
    input err_event_t                          sideband,
    input err_event_t                          entry,
    input scope_sel_t                          scope_c2,
    input err_cause_e                          sideband_c2,
    input logic                                lookup_c2,
    input logic           [   TAG_INDEX_W-1:0] tag_index_c2,
    input tag_ref_t                            tag_c4,
    input ecc_event_t                          ecc_c4,
    input logic                                read_corrected,
    input logic                                read_uncorrectable,
    input tag_ref_t                            read_tag,
    input logic           [               1:0] ecc_clear,
    input ecc_event_t                          cls_rgs_ecc,
    input ecc_status_t                         cls_rgs_ecc_status,
    input logic           [    NUM_SCOPES-1:0] cls_rgs_scope_error,
    input logic           [    NUM_SCOPES-1:0] rgs_cls_scope_error_clear,
    input scope_event_t                        cls_rgs_scope_count
);

  localparam int Depth = 4;  // C1 to C5

  logic [Depth-1:0] valid_q;
  logic [Depth-1:0] read_q;
  logic [Depth-1:0] live_q;  // write line, or AR of a bank with READ_HINT set
  logic [Depth-1:0][INDEX_W-1:0] index_q;
  logic [Depth-1:0] epoch_q;
  logic [Depth-1:0][PORT_W-1:0] port_q;
  logic [Depth-1:0][AR_SLOT_W-1:0] slot_q;
  logic [Depth-1:0][LINE_ADDR_W-1:0] line_addr_q;
  logic [Depth-1:0][RID_W-1:0] rid_q;
  logic [2:0] lookup_q;  // C3 to C5
  logic [2:0] match_q;
  logic lookup_corrected_q;
  logic lookup_uncorrectable_q;
  logic read_corrected_q;  // without a lookup error of the same kind
  logic read_uncorrectable_q;
  logic corrected_set_q;
  logic uncorrectable_set_q;
  logic [1:0] clear_q;
  tag_ref_t tag_c5_q;
  tag_ref_t read_tag_q;
  ecc_status_t status_q;
  logic held_c5_q;  // UNCORRECTABLE held before the line
  logic locked_c5_q;  // lock, bank and shrink seen by the C4 decision
  logic active_c5_q;
  logic [NUM_PARTITIONS-1:0] shrink_c5_q;
  logic reserved_c5_q;
  logic read_take_c5_q;

  logic tph_c2_q;
  logic [PH_W-1:0] ph_c2_q;
  logic [ST_W-1:0] st_c2_q;
  int scope_limit_c2;
  logic st_over_c2;
  err_cause_e expected_cause_c2;
  logic [2:0][3:0] cause_q;  // expected sideband cause, C3 to C5
  logic [2:0] scoped_q;
  logic [2:0][SCOPE_W-1:0] scope_q;
  logic filtered_c5;
  logic offered_c5;
  logic [NUM_SCOPES-1:0] scope_error_q;
  logic [NUM_SCOPES-1:0] scope_clear_q;
  logic [NUM_SCOPES-1:0] scope_set_c5;
  logic [NUM_BANKS-1:0] expected_inflight;

  // LINE HISTORY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      read_q  <= '0;
      live_q  <= '0;
    end else begin
      valid_q <= {valid_q[Depth-2:0], line_valid_c1};
      read_q <= {read_q[Depth-2:0], line_read_c1};
      live_q <= {
        live_q[Depth-2:0],
        line_valid_c1 || (line_read_c1 && (line_epoch_c1 ? bank1_read_hint : bank0_read_hint))
      };
    end
  end

  always_ff @(posedge clk) begin
    index_q <= {index_q[Depth-2:0], line_index_c1};
    epoch_q <= {epoch_q[Depth-2:0], line_epoch_c1};
    port_q <= {port_q[Depth-2:0], line_port_c1};
    slot_q <= {slot_q[Depth-2:0], line_read_slot_c1};
    line_addr_q <= {line_addr_q[Depth-2:0], line_addr_c1};
    rid_q <= {rid_q[Depth-2:0], line_rid_c1};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_q <= '0;
      match_q  <= '0;
    end else begin
      lookup_q <= {lookup_q[1:0], lookup_c2};
      match_q  <= {match_q[1:0], valid_q[0] && hgd_cls_match_c2};
    end
  end

  // DECISION HISTORY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_c5_q <= 1'b0;
      active_c5_q <= 1'b0;
      shrink_c5_q <= '0;
      reserved_c5_q <= 1'b0;
      read_take_c5_q <= 1'b0;
    end else begin
      locked_c5_q <= rcf_cls_shadow_locked;
      active_c5_q <= rcf_cls_active_bank;
      shrink_c5_q <= rcf_cls_shrink;
      reserved_c5_q <= reserved_c4 && (valid_q[2] || read_q[2]);
      read_take_c5_q <= read_c4 && take_valid;
    end
  end

  // ECC HISTORY
  // Each flop holds a C4 value for the checks in the next cycle, where the
  // outputs of that line appear.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_corrected_q <= 1'b0;
      lookup_uncorrectable_q <= 1'b0;
      read_corrected_q <= 1'b0;
      read_uncorrectable_q <= 1'b0;
      corrected_set_q <= 1'b0;
      uncorrectable_set_q <= 1'b0;
      clear_q <= '0;
    end else begin
      lookup_corrected_q <= ecc_c4.corrected;
      lookup_uncorrectable_q <= ecc_c4.uncorrectable;
      read_corrected_q <= read_corrected && !ecc_c4.corrected;
      read_uncorrectable_q <= read_uncorrectable && !ecc_c4.uncorrectable;
      corrected_set_q <= ecc_c4.corrected || read_corrected;
      uncorrectable_set_q <= ecc_c4.uncorrectable || read_uncorrectable;
      clear_q <= ecc_clear;
    end
  end

  always_ff @(posedge clk) begin
    tag_c5_q   <= tag_c4;
    read_tag_q <= read_tag;
    status_q   <= cls_rgs_ecc_status;
    held_c5_q  <= cls_rgs_ecc_status.uncorrectable;
  end

  // SCOPE HISTORY
  always_ff @(posedge clk) begin
    tph_c2_q <= line_tph_c1;
    ph_c2_q  <= line_ph_c1;
    st_c2_q  <= line_st_c1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cause_q <= '0;
      scoped_q <= '0;
      scope_q <= '0;
      scope_error_q <= '0;
      scope_clear_q <= '0;
    end else begin
      cause_q <= {cause_q[1:0], live_q[0] ? expected_cause_c2 : ERR_NONE};
      scoped_q <= {scoped_q[1:0], scope_c2.scoped};
      scope_q <= {scope_q[1:0], scope_c2.number};
      scope_error_q <= cls_rgs_scope_error;
      scope_clear_q <= rgs_cls_scope_error_clear;
    end
  end

  // EXPECTED SIDEBAND CAUSE
  // The whole ST is compared with the size as integers, a different form
  // from the design's flags and its bit 10 test.
  always_comb begin
    steer_mode_e mode;
    mode = scope_c2.scoped ? scope_c2.steer_mode : epoch_q[0] ? bank1_steer_mode : bank0_steer_mode;
    scope_limit_c2 = NUM_TAGS;
    if (scope_c2.scoped && int'(scope_c2.tag_size) < NUM_TAGS) begin
      scope_limit_c2 = int'(scope_c2.tag_size);
    end
    st_over_c2 = int'(st_c2_q) >= scope_limit_c2;
    expected_cause_c2 = ERR_NONE;
    if (!tph_c2_q && (ph_c2_q != '0 || st_c2_q != '0)) begin
      expected_cause_c2 = ERR_SIDEBAND_NO_TPH;
    end else if (tph_c2_q && mode == STEER_TPH && st_over_c2) begin
      expected_cause_c2 = scope_c2.scoped ? ERR_SIDEBAND_SCOPE_RANGE : ERR_SIDEBAND_ST_RANGE;
    end
  end

  // EXPECTED SCOPE FILTER
  assign filtered_c5 = scoped_q[2] && (cause_q[2] == 4'(ERR_SIDEBAND_SCOPE_RANGE)
      || cause_q[2] == 4'(ERR_SIDEBAND_NO_TPH) || reserved_c5_q);
  assign offered_c5 = (sideband.valid && sideband.scoped) || (entry.valid && entry.scoped);

  always_comb begin
    scope_set_c5 = '0;
    scope_set_c5[cls_rgs_scope_count.scope] = cls_rgs_scope_count.valid && offered_c5;
  end

  // READS IN FLIGHT
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      expected_inflight[bank] = (line_read_c1 && line_epoch_c1 == 1'(bank));
      for (int stage = 0; stage < Depth - 1; stage++) begin
        expected_inflight[bank] |= read_q[stage] && epoch_q[stage] == 1'(bank);
      end
    end
  end

  // DECISION TIMING
  decision_five_cycles_after_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_trk_decision_c5.valid == valid_q[Depth-1])
  else
    $error(
        "decision valid %0b, line register valid four cycles earlier %0b",
        cls_trk_decision_c5.valid,
        valid_q[Depth-1]
    );

  decision_names_its_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_trk_decision_c5.valid |-> cls_trk_decision_c5.index == index_q[Depth-1]
      && cls_trk_decision_c5.epoch == epoch_q[Depth-1])
  else $error("decision for index %0d, expected %0d", cls_trk_decision_c5.index, index_q[Depth-1]);

  // READ DECISIONS
  read_never_with_line :
  assert property (@(posedge clk) disable iff (!rst_n) !(line_valid_c1 && line_read_c1))
  else $error("C1 register holds a write line and an AR at once");

  read_decision_five_cycles_after_entry :
  assert property (@(posedge clk) disable iff (!rst_n) cls_rgt_decision_c5.valid == read_q[Depth-1])
  else
    $error(
        "read decision valid %0b, AR in the line register four cycles earlier %0b",
        cls_rgt_decision_c5.valid,
        read_q[Depth-1]
    );

  read_decision_names_its_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_rgt_decision_c5.valid |-> cls_rgt_decision_c5.port == port_q[Depth-1]
      && cls_rgt_decision_c5.slot == slot_q[Depth-1]
      && cls_rgt_decision_c5.epoch == epoch_q[Depth-1])
  else
    $error(
        "read decision for port %0d slot %0d, expected port %0d slot %0d",
        cls_rgt_decision_c5.port,
        cls_rgt_decision_c5.slot,
        port_q[Depth-1],
        slot_q[Depth-1]
    );

  no_tracker_decision_for_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_q[Depth-1] |-> !cls_trk_decision_c5.valid)
  else $error("tracker decision for an AR");

  no_credit_for_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_c4 |-> !consume_valid)
  else $error("AR in C4 consumes a credit");

  read_takes_tokens_only_with_hint :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_q[Depth-1] |-> read_take_c5_q == cls_rgt_decision_c5.hint.valid)
  else $error("AR took tokens %0b, hint %0b", read_take_c5_q, cls_rgt_decision_c5.hint.valid);

  hint_has_ways :
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_rgt_decision_c5.hint.valid |-> cls_rgt_decision_c5.hint.way_mask != '0)
  else $error("hint with an empty way mask");

  hint_zero_when_none :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cls_rgt_decision_c5.hint.valid |-> cls_rgt_decision_c5.hint == '0)
  else $error("hint fields %h without a hint", cls_rgt_decision_c5.hint);

  hint_only_with_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_rgt_decision_c5.hint.valid |-> cls_rgt_decision_c5.valid)
  else $error("hint without a read decision");

  quiet_read_raises_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_q[Depth-1] && !live_q[Depth-1]
      |-> !cls_rgt_decision_c5.hint.valid && !sideband.valid && !entry.valid && !throttle.valid
      && !fallback_valid && cls_rgs_ecc == '0 && !cls_rgs_scope_count.valid && !read_take_c5_q)
  else $error("AR of a bank with READ_HINT clear raised an event, a token or a hint");

  matched_write_never_stashed :
  assert property (@(posedge clk) disable iff (!rst_n)
      match_q[2] |-> cls_trk_decision_c5.valid && !cls_trk_decision_c5.stash)
  else $error("write line inside a hinted read's range stashed");

  read_inflight_from_stages :
  assert property (@(posedge clk) disable iff (!rst_n) cls_rcf_read_inflight == expected_inflight)
  else
    $error(
        "reads in flight %b, ARs in C1 to C4 by bank %b", cls_rcf_read_inflight, expected_inflight
    );

  // DECISION CONTENT
  stash_has_ways :
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_trk_decision_c5.valid && cls_trk_decision_c5.stash |-> cls_trk_decision_c5.way_mask != '0)
  else $error("stash decided with an empty way mask");

  no_stash_to_shrunk_partition :
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_trk_decision_c5.valid && cls_trk_decision_c5.stash && locked_c5_q
      && cls_trk_decision_c5.epoch != active_c5_q
      |-> !shrink_c5_q[cls_trk_decision_c5.partition])
  else $error("old-epoch stash decided for shrinking partition %0d", cls_trk_decision_c5.partition);

  no_hint_to_shrunk_partition :
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_rgt_decision_c5.hint.valid && locked_c5_q && cls_rgt_decision_c5.epoch != active_c5_q
      |-> !shrink_c5_q[cls_rgt_decision_c5.hint.partition])
  else $error("old-epoch hint for shrinking partition %0d", cls_rgt_decision_c5.hint.partition);

  // EVENTS
  fallback_goes_to_memory :
  assert property (@(posedge clk) disable iff (!rst_n)
      fallback_valid |-> cls_trk_decision_c5.valid && !cls_trk_decision_c5.stash)
  else $error("fallback counted for a line that was stashed or for an AR");

  throttle_goes_to_memory :
  assert property (@(posedge clk) disable iff (!rst_n)
      throttle.valid
      |-> (cls_trk_decision_c5.valid && !cls_trk_decision_c5.stash
      && fallback_valid && fallback_partition == throttle.partition)
      || (cls_rgt_decision_c5.valid && !cls_rgt_decision_c5.hint.valid && !fallback_valid))
  else
    $error(
        "throttled line or AR of partition %0d stashed, hinted or miscounted", throttle.partition
    );

  errors_go_to_memory :
  assert property (@(posedge clk) disable iff (!rst_n)
      sideband.valid || entry.valid
      |-> (cls_trk_decision_c5.valid && !cls_trk_decision_c5.stash && !fallback_valid)
      || (cls_rgt_decision_c5.valid && !cls_rgt_decision_c5.hint.valid))
  else $error("error event on a line that was stashed or counted, or on a hinted AR");

  one_error_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !(sideband.valid && entry.valid))
  else $error("sideband and tag-entry events in one cycle");

  // An AR's event carries its RID and the line of its start address.
  sideband_names_its_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      sideband.valid |-> sideband.port == port_q[Depth-1] && sideband.read == read_q[Depth-1]
      && sideband.source == rid_q[Depth-1] && sideband.line_addr == line_addr_q[Depth-1]
      && sideband.tag == '0)
  else $error("sideband event names port %0d read %0b", sideband.port, sideband.read);

  entry_names_its_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry.valid |-> entry.port == port_q[Depth-1] && entry.read == read_q[Depth-1]
      && entry.source == rid_q[Depth-1] && entry.line_addr == line_addr_q[Depth-1])
  else $error("tag-entry event names port %0d read %0b", entry.port, entry.read);

  sideband_cause_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      sideband.valid |->
      sideband.cause inside {ERR_SIDEBAND_ST_RANGE, ERR_SIDEBAND_NO_TPH, ERR_SIDEBAND_SCOPE_RANGE})
  else $error("sideband event with cause %0d", sideband.cause);

  entry_cause_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry.valid |-> entry.cause inside {ERR_RESERVED_ACTION, ERR_TAG_ECC_UNCORRECTABLE})
  else $error("tag-entry event with cause %0d", entry.cause);

  reserved_has_no_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry.valid && entry.cause == ERR_RESERVED_ACTION |-> entry.tag == '0)
  else $error("reserved-action event carries a tag");

  // Every unfiltered sideband error is raised, the filtered ones as the
  // scope checks below allow.
  unfiltered_sideband_raised :
  assert property (@(posedge clk) disable iff (!rst_n)
      cause_q[2] != 4'(ERR_NONE) && !filtered_c5
      |-> sideband.valid && 4'(sideband.cause) == cause_q[2] && !sideband.scoped)
  else $error("sideband cause %0d of an unscoped line not raised", cause_q[2]);

  // SCOPES IN C2
  // The TPH index add takes TAG_BASE without a select on the scoped bit.
  unscoped_fields_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (valid_q[0] || read_q[0]) && !scope_c2.scoped |-> scope_c2 == '0)
  else $error("unscoped line carries scope fields %h", scope_c2);

  sideband_cause_in_c2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[0] || read_q[0] |-> sideband_c2 == expected_cause_c2)
  else $error("C2 sideband cause %0d, expected %0d", sideband_c2, expected_cause_c2);

  scoped_tph_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_c2 && scope_c2.scoped && scope_c2.steer_mode == STEER_TPH
      |-> tag_index_c2 == TAG_INDEX_W'(int'(scope_c2.tag_base) + int'(st_c2_q)))
  else $error("scoped tag index %0d, base %0d, ST %0d", tag_index_c2, scope_c2.tag_base, st_c2_q);

  quiet_read_no_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_c2 |-> live_q[0])
  else $error("tag entry read for an AR of a bank with READ_HINT clear");

  // SCOPE ERRORS
  scope_count_every_filtered_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_rgs_scope_count.valid == filtered_c5
      && (!filtered_c5 || cls_rgs_scope_count.scope == scope_q[2]))
  else
    $error(
        "scope count %0b for scope %0d, filtered error %0b of scope %0d",
        cls_rgs_scope_count.valid,
        cls_rgs_scope_count.scope,
        filtered_c5,
        scope_q[2]
    );

  filtered_offered_while_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_rgs_scope_count.valid |-> offered_c5 == !scope_error_q[cls_rgs_scope_count.scope])
  else
    $error(
        "filtered error of scope %0d offered %0b with its bit at %0b",
        cls_rgs_scope_count.scope,
        offered_c5,
        scope_error_q[cls_rgs_scope_count.scope]
    );

  filtered_raises_no_plain_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_rgs_scope_count.valid
      |-> !(sideband.valid && !sideband.scoped) && !(entry.valid && !entry.scoped))
  else $error("filtered error raised an event without its scope");

  scoped_event_has_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sideband.valid && sideband.scoped |-> cls_rgs_scope_count.valid
      && sideband.scope == cls_rgs_scope_count.scope
      && sideband.cause inside {ERR_SIDEBAND_SCOPE_RANGE, ERR_SIDEBAND_NO_TPH})
      and (entry.valid && entry.scoped |-> cls_rgs_scope_count.valid
      && entry.scope == cls_rgs_scope_count.scope && entry.cause == ERR_RESERVED_ACTION))
  else $error("scoped event without its count, or of a cause that is not filtered");

  unscoped_event_has_no_scope :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sideband.valid && !sideband.scoped |-> sideband.scope == '0)
      and (entry.valid && !entry.scoped |-> entry.scope == '0))
  else $error("unscoped event carries scope %0d or %0d", sideband.scope, entry.scope);

  scope_range_always_filtered :
  assert property (@(posedge clk) disable iff (!rst_n)
      sideband.valid && sideband.cause == ERR_SIDEBAND_SCOPE_RANGE |-> sideband.scoped)
  else $error("SCOPE_RANGE event raised unfiltered");

  filtered_goes_to_memory :
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_rgs_scope_count.valid
      |-> ((cls_trk_decision_c5.valid && !cls_trk_decision_c5.stash && !fallback_valid)
      || (cls_rgt_decision_c5.valid && !cls_rgt_decision_c5.hint.valid))
      && !throttle.valid && !cls_rgs_ecc.uncorrectable)
  else $error("line or AR with a filtered error stashed, hinted or counted");

  // Only an offered error sets its bit, and a set in the cycle of a clear
  // wins.
  scope_error_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_rgs_scope_error == ((scope_error_q & ~scope_clear_q) | scope_set_c5))
  else
    $error(
        "SCOPE_ERROR %h, previous %h, clear %h, set %h",
        cls_rgs_scope_error,
        scope_error_q,
        scope_clear_q,
        scope_set_c5
    );

  // ECC EVENTS
  ecc_needs_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_rgs_ecc.corrected || cls_rgs_ecc.uncorrectable |-> lookup_q[2])
  else $error("ECC event for a line that used no tag entry");

  ecc_with_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_rgs_ecc.corrected || cls_rgs_ecc.uncorrectable
      |-> cls_trk_decision_c5.valid || cls_rgt_decision_c5.valid)
  else $error("ECC event without a decision");

  ecc_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(cls_rgs_ecc.corrected && cls_rgs_ecc.uncorrectable))
  else $error("line both corrected and uncorrectable");

  uncorrectable_goes_to_memory :
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_rgs_ecc.uncorrectable
      |-> !cls_trk_decision_c5.stash && !cls_rgt_decision_c5.hint.valid && !fallback_valid
      && !(entry.valid && entry.cause == ERR_RESERVED_ACTION))
  else $error("uncorrectable line stashed, hinted, counted or logged as a reserved action");

  uncorrectable_event_is_own_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry.valid && entry.cause == ERR_TAG_ECC_UNCORRECTABLE
      |-> cls_rgs_ecc.uncorrectable && entry.tag == tag_c5_q && !entry.scoped)
  else $error("uncorrectable event without an uncorrectable line, with another tag or scoped");

  // The log check reads the status in the line's decision cycle, which the
  // line before it has already updated.
  uncorrectable_logged_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_rgs_ecc.uncorrectable |-> entry.valid == !held_c5_q)
  else
    $error(
        "uncorrectable line on bank %0d index %0d logged %0b with held status %0b",
        tag_c5_q.bank,
        tag_c5_q.index,
        entry.valid,
        held_c5_q
    );

  // ECC STATUS
  lookup_sets_corrected :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_corrected_q
      |-> cls_rgs_ecc_status.corrected && cls_rgs_ecc_status.corrected_tag == tag_c5_q)
  else $error("corrected lookup not shown in the status");

  lookup_sets_uncorrectable :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_uncorrectable_q
      |-> cls_rgs_ecc_status.uncorrectable && cls_rgs_ecc_status.uncorrectable_tag == tag_c5_q)
  else $error("uncorrectable lookup not shown in the status");

  read_sets_corrected :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_corrected_q
      |-> cls_rgs_ecc_status.corrected && cls_rgs_ecc_status.corrected_tag == read_tag_q)
  else $error("corrected APB read not shown in the status");

  read_sets_uncorrectable :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_uncorrectable_q
      |-> cls_rgs_ecc_status.uncorrectable && cls_rgs_ecc_status.uncorrectable_tag == read_tag_q)
  else $error("uncorrectable APB read not shown in the status");

  corrected_follows_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      !corrected_set_q |-> cls_rgs_ecc_status.corrected == (status_q.corrected && !clear_q[0]))
  else $error("CORRECTED changed without an error or a clear");

  uncorrectable_follows_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      !uncorrectable_set_q
      |-> cls_rgs_ecc_status.uncorrectable == (status_q.uncorrectable && !clear_q[1]))
  else $error("UNCORRECTABLE changed without an error or a clear");

  corrected_tag_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !corrected_set_q |-> cls_rgs_ecc_status.corrected_tag == status_q.corrected_tag)
  else $error("CORR bank and index changed without an error");

  uncorrectable_tag_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !uncorrectable_set_q |-> cls_rgs_ecc_status.uncorrectable_tag == status_q.uncorrectable_tag)
  else $error("UNC bank and index changed without an error");

  // KNOWN CONTROLS
  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        cls_trk_decision_c5.valid,
        cls_rgt_decision_c5.valid,
        cls_rcf_read_inflight,
        fallback_valid,
        throttle.valid,
        sideband.valid,
        entry.valid,
        cls_rgs_ecc,
        cls_rgs_ecc_status,
        cls_rgs_scope_error,
        cls_rgs_scope_count
      }
  ))
  else $error("classify output valid is unknown");

  decision_known :
  assert property (@(posedge clk) disable iff (!rst_n) (cls_trk_decision_c5.valid |-> !$isunknown(
      cls_trk_decision_c5
  )) and(cls_rgt_decision_c5.valid |-> !$isunknown(
      cls_rgt_decision_c5
  )))
  else $error("decision has unknown fields");

endmodule
