// Pipeline and decision assertions for bss_classify.
module bss_classify_checker
  import bss_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              line_valid_c1,
    input logic         [       INDEX_W-1:0] line_index_c1,
    input logic                              line_epoch_c1,
    input logic         [        PORT_W-1:0] line_port_c1,
    input logic                              line_tph_c1,
    input logic         [          PH_W-1:0] line_ph_c1,
    input logic         [          ST_W-1:0] line_st_c1,
    input steer_mode_e                       bank0_steer_mode,
    input steer_mode_e                       bank1_steer_mode,
    input logic                              rcf_cls_shadow_locked,
    input logic                              rcf_cls_active_bank,
    input logic         [NUM_PARTITIONS-1:0] rcf_cls_shrink,
    input logic                              stash_c4,
    input logic                              epoch_c4,
    input logic         [   PARTITION_W-1:0] partition_c4,
    input decision_t                         cls_trk_decision_c5,
    input logic                              fallback_valid,
    input logic         [   PARTITION_W-1:0] fallback_partition,
    input part_event_t                       throttle,
    input logic                              sideband_valid,
    input err_cause_e                        sideband_cause,
    input logic         [        PORT_W-1:0] sideband_port,
    input logic         [       SCOPE_W-1:0] sideband_scope,
    input logic                              entry_valid,
    input err_cause_e                        entry_cause,
    input logic         [        PORT_W-1:0] entry_port,
    input tag_ref_t                          entry_tag,
    input logic         [       SCOPE_W-1:0] entry_scope,
    input scope_sel_t                        scope_c2,
    input err_cause_e                        sideband_c2,
    input logic                              lookup_c2,
    input logic         [   TAG_INDEX_W-1:0] tag_index_c2,
    input tag_ref_t                          tag_c4,
    input ecc_event_t                        ecc_c4,
    input logic                              read_corrected,
    input logic                              read_uncorrectable,
    input tag_ref_t                          read_tag,
    input logic         [               1:0] ecc_clear,
    input ecc_event_t                        cls_rgs_ecc,
    input ecc_status_t                       cls_rgs_ecc_status,
    input logic         [    NUM_SCOPES-1:0] cls_rgs_scope_error,
    input logic         [    NUM_SCOPES-1:0] rgs_cls_scope_error_clear,
    input scope_event_t                      cls_rgs_scope_count
);

  localparam int Depth = 4;  // C1 to C5

  logic [Depth-1:0] valid_q;
  logic [Depth-1:0][INDEX_W-1:0] index_q;
  logic [Depth-1:0] epoch_q;
  logic [Depth-1:0][PORT_W-1:0] port_q;
  logic [2:0] lookup_q;  // C3 to C5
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

  logic tph_c2_q;
  logic [PH_W-1:0] ph_c2_q;
  logic [ST_W-1:0] st_c2_q;
  int scope_limit_c2;
  logic st_over_c2;
  err_cause_e expected_cause_c2;
  logic [2:0] range_q;  // C3 to C5
  logic [2:0][SCOPE_W-1:0] range_scope_q;
  logic [NUM_SCOPES-1:0] scope_error_q;
  logic [NUM_SCOPES-1:0] scope_clear_q;
  logic [NUM_SCOPES-1:0] scope_set_c5;

  // LINE HISTORY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Depth-2:0], line_valid_c1};
    end
  end

  always_ff @(posedge clk) begin
    index_q <= {index_q[Depth-2:0], line_index_c1};
    epoch_q <= {epoch_q[Depth-2:0], line_epoch_c1};
    port_q  <= {port_q[Depth-2:0], line_port_c1};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_q <= '0;
    end else begin
      lookup_q <= {lookup_q[1:0], lookup_c2};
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
      range_q <= '0;
      range_scope_q <= '0;
      scope_error_q <= '0;
      scope_clear_q <= '0;
    end else begin
      range_q <= {range_q[1:0], valid_q[0] && expected_cause_c2 == ERR_SIDEBAND_SCOPE_RANGE};
      range_scope_q <= {range_scope_q[1:0], scope_c2.number};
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

  always_comb begin
    scope_set_c5 = '0;
    scope_set_c5[cls_rgs_scope_count.scope] = cls_rgs_scope_count.valid;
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

  // DECISION CONTENT
  stash_has_ways :
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_trk_decision_c5.valid && cls_trk_decision_c5.stash |-> cls_trk_decision_c5.way_mask != '0)
  else $error("stash decided with an empty way mask");

  no_stash_to_shrunk_partition :
  assert property (@(posedge clk) disable iff (!rst_n)
      stash_c4 && rcf_cls_shadow_locked && epoch_c4 != rcf_cls_active_bank
      |-> !rcf_cls_shrink[partition_c4])
  else $error("old-epoch stash decided for shrinking partition %0d", partition_c4);

  // EVENTS
  fallback_goes_to_memory :
  assert property (@(posedge clk) disable iff (!rst_n)
      fallback_valid |-> cls_trk_decision_c5.valid && !cls_trk_decision_c5.stash)
  else $error("fallback counted for a line that was stashed");

  throttle_goes_to_memory :
  assert property (@(posedge clk) disable iff (!rst_n)
      throttle.valid
      |-> cls_trk_decision_c5.valid && !cls_trk_decision_c5.stash
      && fallback_valid && fallback_partition == throttle.partition)
  else $error("throttled line of partition %0d stashed or not counted", throttle.partition);

  errors_go_to_memory :
  assert property (@(posedge clk) disable iff (!rst_n)
      sideband_valid || entry_valid
      |-> cls_trk_decision_c5.valid && !cls_trk_decision_c5.stash && !fallback_valid)
  else $error("error event on a line that was stashed or counted");

  one_error_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !(sideband_valid && entry_valid))
  else $error("sideband and tag-entry events in one cycle");

  sideband_names_its_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      sideband_valid |-> sideband_port == port_q[Depth-1])
  else $error("sideband event names port %0d, line from port %0d", sideband_port, port_q[Depth-1]);

  entry_names_its_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_valid |-> entry_port == port_q[Depth-1])
  else $error("tag-entry event names port %0d, line from port %0d", entry_port, port_q[Depth-1]);

  sideband_cause_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      sideband_valid |->
      sideband_cause inside {ERR_SIDEBAND_ST_RANGE, ERR_SIDEBAND_NO_TPH, ERR_SIDEBAND_SCOPE_RANGE})
  else $error("sideband event with cause %0d", sideband_cause);

  entry_cause_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_valid |-> entry_cause inside {ERR_RESERVED_ACTION, ERR_TAG_ECC_UNCORRECTABLE})
  else $error("tag-entry event with cause %0d", entry_cause);

  reserved_has_no_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_valid && entry_cause == ERR_RESERVED_ACTION |-> entry_tag == '0)
  else $error("reserved-action event carries a tag");

  // SCOPES IN C2
  // The TPH index add takes TAG_BASE without a select on the scoped bit.
  unscoped_fields_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[0] && !scope_c2.scoped |-> scope_c2 == '0)
  else $error("unscoped line carries scope fields %h", scope_c2);

  sideband_cause_in_c2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[0] |-> sideband_c2 == expected_cause_c2)
  else $error("C2 sideband cause %0d, expected %0d", sideband_c2, expected_cause_c2);

  scoped_tph_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_c2 && scope_c2.scoped && scope_c2.steer_mode == STEER_TPH
      |-> tag_index_c2 == TAG_INDEX_W'(int'(scope_c2.tag_base) + int'(st_c2_q)))
  else $error("scoped tag index %0d, base %0d, ST %0d", tag_index_c2, scope_c2.tag_base, st_c2_q);

  // SCOPE ERRORS
  scope_count_every_range_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_rgs_scope_count.valid == range_q[2]
      && (!range_q[2] || cls_rgs_scope_count.scope == range_scope_q[2]))
  else
    $error(
        "scope count %0b for scope %0d, SCOPE_RANGE line %0b of scope %0d",
        cls_rgs_scope_count.valid,
        cls_rgs_scope_count.scope,
        range_q[2],
        range_scope_q[2]
    );

  scope_range_offered_while_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_rgs_scope_count.valid |-> sideband_valid == !scope_error_q[cls_rgs_scope_count.scope])
  else
    $error(
        "SCOPE_RANGE of scope %0d offered %0b with its bit at %0b",
        cls_rgs_scope_count.scope,
        sideband_valid,
        scope_error_q[cls_rgs_scope_count.scope]
    );

  scope_range_event_names_scope :
  assert property (@(posedge clk) disable iff (!rst_n)
      sideband_valid && sideband_cause == ERR_SIDEBAND_SCOPE_RANGE
      |-> cls_rgs_scope_count.valid && sideband_scope == cls_rgs_scope_count.scope)
  else $error("SCOPE_RANGE event for scope %0d without its count", sideband_scope);

  sideband_scope_only_for_scope_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      sideband_valid && sideband_cause != ERR_SIDEBAND_SCOPE_RANGE |-> sideband_scope == '0)
  else $error("sideband event of cause %0d carries scope %0d", sideband_cause, sideband_scope);

  entry_has_no_scope :
  assert property (@(posedge clk) disable iff (!rst_n) entry_valid |-> entry_scope == '0)
  else $error("tag-entry event carries scope %0d", entry_scope);

  scope_range_goes_to_memory :
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_rgs_scope_count.valid
      |-> cls_trk_decision_c5.valid && !cls_trk_decision_c5.stash && !fallback_valid
      && !throttle.valid && !entry_valid && !lookup_q[2])
  else $error("SCOPE_RANGE line stashed, counted or given a tag entry");

  // A set in the cycle of a clear wins.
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
      cls_rgs_ecc.corrected || cls_rgs_ecc.uncorrectable |-> cls_trk_decision_c5.valid)
  else $error("ECC event without a decision");

  ecc_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(cls_rgs_ecc.corrected && cls_rgs_ecc.uncorrectable))
  else $error("line both corrected and uncorrectable");

  uncorrectable_goes_to_memory :
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_rgs_ecc.uncorrectable
      |-> !cls_trk_decision_c5.stash && !fallback_valid
      && !(entry_valid && entry_cause == ERR_RESERVED_ACTION))
  else $error("uncorrectable line stashed, counted or logged as a reserved action");

  uncorrectable_event_is_own_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_valid && entry_cause == ERR_TAG_ECC_UNCORRECTABLE
      |-> cls_rgs_ecc.uncorrectable && entry_tag == tag_c5_q)
  else $error("uncorrectable event without an uncorrectable line or with another tag");

  // The log check reads the status in the line's decision cycle, which the
  // line before it has already updated.
  uncorrectable_logged_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_rgs_ecc.uncorrectable |-> entry_valid == !held_c5_q)
  else
    $error(
        "uncorrectable line on bank %0d index %0d logged %0b with held status %0b",
        tag_c5_q.bank,
        tag_c5_q.index,
        entry_valid,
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
        fallback_valid,
        throttle.valid,
        sideband_valid,
        entry_valid,
        cls_rgs_ecc,
        cls_rgs_ecc_status,
        cls_rgs_scope_error,
        cls_rgs_scope_count
      }
  ))
  else $error("classify output valid is unknown");

  decision_known :
  assert property (@(posedge clk) disable iff (!rst_n) cls_trk_decision_c5.valid |-> !$isunknown(
      cls_trk_decision_c5
  ))
  else $error("decision has unknown fields");

endmodule
