// Classify pipeline from the registered line to the steering decision.
module bss_classify
  import bss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // The line's burst record is only for the tracker and stays unread here.
    /* verilator lint_off UNUSEDSIGNAL */
    input line_t                          ing_cls_line_c1,
    /* verilator lint_on UNUSEDSIGNAL */
    input bank_cfg_t [     NUM_BANKS-1:0] rgs_cls_bank_cfg,
    input logic                           rcf_cls_active_bank,
    input logic                           ing_cls_next_epoch,
    input logic                           rcf_cls_shadow_locked,
    input logic      [NUM_PARTITIONS-1:0] rcf_cls_shrink,

    // TABLE ACCESS FROM APB
    input  tcam_access_t                  rgs_cls_tcam_access,
    output logic         [APB_DATA_W-1:0] cls_rgs_tcam_rdata,
    input  tag_access_t                   rgs_cls_tag_access,
    output logic         [APB_DATA_W-1:0] cls_rgs_tag_rdata,
    output logic                          cls_rgs_tag_uncorrectable,

    // CREDIT RETURNS
    input logic          [NUM_SLICES-1:0]                  slice_credit_valid,
    input logic          [NUM_SLICES-1:0][PARTITION_W-1:0] slice_credit_partition,
    input part_event_t   [NUM_SLICES-1:0]                  trk_cls_nack_credit,
    input credit_event_t                                   trk_cls_redirect_credit,

    output logic                             cls_all_init_done,
    output decision_t                        cls_trk_decision_c5,
    output part_event_t                      cls_rgs_fallback,
    output part_event_t                      cls_rgs_throttle,
    output logic        [NUM_PARTITIONS-1:0] cls_rgs_regulator_empty,
    output err_event_t                       cls_evt_sideband,
    output err_event_t                       cls_evt_entry,
    output err_event_t  [    NUM_SLICES-1:0] cls_evt_credit,

    // TAG-TABLE ECC
    output ecc_event_t        cls_rgs_ecc,
    output ecc_status_t       cls_rgs_ecc_status,
    input  logic        [1:0] rgs_cls_ecc_clear,   // [0] CORRECTED, [1] UNCORRECTABLE

    // SCOPE ERRORS
    output logic         [NUM_SCOPES-1:0] cls_rgs_scope_error,
    input  logic         [NUM_SCOPES-1:0] rgs_cls_scope_error_clear,
    output scope_event_t                  cls_rgs_scope_count
);

  typedef struct packed {
    logic [INDEX_W-1:0]     index;
    logic [PORT_W-1:0]      port;
    logic                   epoch;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [RID_W-1:0]       rid;
    logic                   tph;
    logic                   no_tph;     // TPH = 0 with PH or ST nonzero
    logic                   st_high;    // ST at or above 1,024
    logic [TAG_INDEX_W-1:0] st_index;
  } stage_c2_t;

  typedef struct packed {
    logic [INDEX_W-1:0]     index;
    logic [PORT_W-1:0]      port;
    logic                   epoch;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [RID_W-1:0]       rid;
    logic                   lookup;     // tag entry read for this line
    logic [TAG_INDEX_W-1:0] tag_index;
    err_cause_e             sideband;
    logic [SCOPE_W-1:0]     scope;
  } stage_c3_t;

  typedef struct packed {
    logic [INDEX_W-1:0]     index;
    logic [PORT_W-1:0]      port;
    logic                   epoch;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [RID_W-1:0]       rid;
    err_cause_e             sideband;
    logic [SCOPE_W-1:0]     scope;
    logic                   reserved;
    logic                   corrected;       // ECC events of a line that uses an entry
    logic                   uncorrectable;
    tag_ref_t               tag;
    logic                   stash;           // STASH_NEAR or STASH_HOME
    logic [SLICE_W-1:0]     slice;
    logic [PARTITION_W-1:0] partition;
    logic [WAY_W-1:0]       way_mask;
    logic                   way_mask_valid;
    logic [CREDIT_W-1:0]    limit;
    logic                   donor_enabled;   // DONOR fallback with a nonzero donor mask
    logic [PARTITION_W-1:0] donor;
    logic [WAY_W-1:0]       donor_way_mask;
    logic [CREDIT_W-1:0]    donor_limit;
  } stage_c4_t;

  awuser_t user_c1;
  class_key_t key_c1;

  logic valid_c2_q;
  stage_c2_t stage_c2_q;
  scope_sel_t scope_c2;
  logic rule_hit_c2;
  logic [TAG_INDEX_W-1:0] rule_tag_index_c2;
  logic window_hit_c2;
  logic [TAG_INDEX_W-1:0] window_tag_index_c2;
  logic lookup_c2;
  logic [TAG_INDEX_W-1:0] tag_index_c2;
  err_cause_e sideband_c2;

  logic valid_c3_q;
  stage_c3_t stage_c3_q;
  fallback_mode_e fallback_mode_c3;
  logic [PARTITION_W-1:0] donor_c3;
  partition_cfg_t [NUM_PARTITIONS-1:0] partitions_c3;
  tag_entry_t entry_c3;
  logic tag_corrected_c3;
  logic tag_uncorrectable_c3;
  logic corrected_c3;
  logic uncorrectable_c3;
  logic reserved_c3;
  logic stash_c3;
  tag_entry_t used_entry_c3;
  tag_action_e action_c3;
  logic [SLICE_W-1:0] slice_c3;
  logic [WAY_W-1:0] way_mask_c3;
  stage_c4_t stage_c4_next;
  logic [NUM_SLICES-1:0] slice_one_hot_c3;
  logic [NUM_PARTITIONS-1:0] partition_one_hot_c3;
  logic [NUM_PARTITIONS-1:0] donor_one_hot_c3;

  logic valid_c4_q;
  stage_c4_t stage_c4_q;
  logic [NUM_SLICES-1:0] slice_one_hot_c4_q;
  logic [NUM_PARTITIONS-1:0] partition_one_hot_c4_q;
  logic [NUM_PARTITIONS-1:0] donor_one_hot_c4_q;
  logic primary_shrink_c4;
  logic donor_shrink_c4;
  logic primary_available;
  logic donor_available;
  logic primary_allowed;
  logic donor_allowed;
  logic throttled_c4;
  logic old_locked_c4;
  logic primary_ok_c4;
  logic donor_ok_c4;
  logic stash_primary_c4;
  logic stash_donor_c4;
  decision_t decision_c4;
  part_event_t fallback_c4;
  part_event_t throttle_c4;
  logic scope_range_c4;
  logic scope_offer_c4;
  err_event_t sideband_event_c4;
  err_event_t entry_event_c4;
  ecc_event_t ecc_c4;
  logic held_uncorrectable_c4;

  logic read_corrected;
  tag_ref_t read_tag;
  ecc_status_t ecc_status_q;
  ecc_status_t ecc_status_next;
  logic ecc_status_update;

  // C1 KEY
  assign user_c1 = ing_cls_line_c1.user;

  assign key_c1 = '{
          line_addr: ing_cls_line_c1.line_addr,
          rid: user_c1.rid,
          pasid: user_c1.pasid,
          tph: user_c1.tph,
          ph: user_c1.ph,
          st: user_c1.st,
          awid: ing_cls_line_c1.awid,
          awprot: ing_cls_line_c1.awprot,
          awcache: ing_cls_line_c1.awcache
      };

  // C1 SCOPE AND RULES
  rule_class_e [NUM_RULES-1:0] rule_class_c1;
  logic [NUM_RULES-1:0][SCOPE_W-1:0] rule_scope_c1;
  logic [NUM_RULES-1:0] rule_applies_c1;

  bss_scope_match u_scope_match (
      .clk            (clk),
      .rst_n          (rst_n),
      .scopes         ({rgs_cls_bank_cfg[1].scopes, rgs_cls_bank_cfg[0].scopes}),
      .lookup_valid_c1(ing_cls_line_c1.valid),
      .lookup_epoch_c1(ing_cls_line_c1.epoch),
      .lookup_rid_c1  (user_c1.rid),
      .lookup_pasid_c1(user_c1.pasid),
      .rule_class_c1  (rule_class_c1),
      .rule_scope_c1  (rule_scope_c1),
      .rule_applies_c1(rule_applies_c1),
      .scope_c2       (scope_c2)
  );

  bss_rule_tcam u_rule_tcam (
      .clk                (clk),
      .rst_n              (rst_n),
      .active_bank        (rcf_cls_active_bank),
      .lookup_valid_c1    (ing_cls_line_c1.valid),
      .lookup_epoch_c1    (ing_cls_line_c1.epoch),
      .lookup_key_c1      (key_c1),
      .hit_c2             (rule_hit_c2),
      .tag_index_c2       (rule_tag_index_c2),
      .rule_class_c1      (rule_class_c1),
      .rule_scope_c1      (rule_scope_c1),
      .rule_applies_c1    (rule_applies_c1),
      .rgs_cls_tcam_access(rgs_cls_tcam_access),
      .cls_rgs_tcam_rdata (cls_rgs_tcam_rdata)
  );

  bss_window_match u_window_match (
      .clk            (clk),
      .rst_n          (rst_n),
      .windows        ({rgs_cls_bank_cfg[1].windows, rgs_cls_bank_cfg[0].windows}),
      .lookup_valid_c1(ing_cls_line_c1.valid),
      .lookup_epoch_c1(ing_cls_line_c1.epoch),
      .line_addr_c1   (ing_cls_line_c1.line_addr),
      .hit_c2         (window_hit_c2),
      .tag_index_c2   (window_tag_index_c2)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c2_q <= 1'b0;
    end else begin
      valid_c2_q <= ing_cls_line_c1.valid;
    end
  end

  // The scope is known only in C2, so C1 registers the ST checks as flags.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_c2_q <= '0;
    end else if (ing_cls_line_c1.valid) begin
      stage_c2_q <= '{
          index: ing_cls_line_c1.index,
          port: ing_cls_line_c1.port,
          epoch: ing_cls_line_c1.epoch,
          line_addr: ing_cls_line_c1.line_addr,
          rid: user_c1.rid,
          tph: user_c1.tph,
          no_tph: !user_c1.tph && (user_c1.ph != '0 || user_c1.st != '0),
          st_high: (user_c1.st[ST_W-1:TAG_INDEX_W] != '0),
          st_index: user_c1.st[TAG_INDEX_W-1:0]
      };
    end
  end

  // C2 TAG INDEX AND SIDEBAND
  bss_tag_index u_tag_index (
      .valid_c2           (valid_c2_q),
      .bank_steer_mode_c2 (rgs_cls_bank_cfg[stage_c2_q.epoch].mode.steer_mode),
      .scoped_c2          (scope_c2.scoped),
      .scope_steer_mode_c2(scope_c2.steer_mode),
      .tag_base_c2        (scope_c2.tag_base),
      .tag_size_c2        (scope_c2.tag_size),
      .tph_c2             (stage_c2_q.tph),
      .no_tph_c2          (stage_c2_q.no_tph),
      .st_high_c2         (stage_c2_q.st_high),
      .st_index_c2        (stage_c2_q.st_index),
      .rule_hit_c2        (rule_hit_c2),
      .rule_tag_index_c2  (rule_tag_index_c2),
      .window_hit_c2      (window_hit_c2),
      .window_tag_index_c2(window_tag_index_c2),
      .lookup_c2          (lookup_c2),
      .tag_index_c2       (tag_index_c2),
      .sideband_c2        (sideband_c2)
  );

  bss_tag_table u_tag_table (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .active_bank              (rcf_cls_active_bank),
      .lookup_valid_c2          (lookup_c2),
      .lookup_epoch_c2          (stage_c2_q.epoch),
      .lookup_index_c2          (tag_index_c2),
      .entry_c3                 (entry_c3),
      .corrected_c3             (tag_corrected_c3),
      .uncorrectable_c3         (tag_uncorrectable_c3),
      .rgs_cls_tag_access       (rgs_cls_tag_access),
      .cls_rgs_tag_rdata        (cls_rgs_tag_rdata),
      .cls_rgs_tag_uncorrectable(cls_rgs_tag_uncorrectable),
      .read_corrected           (read_corrected),
      .read_tag                 (read_tag),
      .cls_all_init_done        (cls_all_init_done)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c3_q <= 1'b0;
    end else begin
      valid_c3_q <= valid_c2_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_c3_q <= '0;
    end else if (valid_c2_q) begin
      stage_c3_q <= '{
          index: stage_c2_q.index,
          port: stage_c2_q.port,
          epoch: stage_c2_q.epoch,
          line_addr: stage_c2_q.line_addr,
          rid: stage_c2_q.rid,
          lookup: lookup_c2,
          tag_index: tag_index_c2,
          sideband: sideband_c2,
          scope: scope_c2.number
      };
    end
  end

  // C3 SLICE AND MASK
  assign fallback_mode_c3 = rgs_cls_bank_cfg[stage_c3_q.epoch].mode.fallback_mode;
  assign donor_c3 = rgs_cls_bank_cfg[stage_c3_q.epoch].mode.donor;
  assign partitions_c3 = rgs_cls_bank_cfg[stage_c3_q.epoch].partitions;
  assign used_entry_c3 = stage_c3_q.lookup ? entry_c3 : '0;
  assign action_c3 = used_entry_c3.action;

  // Only a line that uses an entry sees its word's ECC flags. An
  // uncorrectable word clears just the stash and reserved bits, which keeps
  // the late flag out of the slice and mask logic.
  assign corrected_c3 = stage_c3_q.lookup && tag_corrected_c3;
  assign uncorrectable_c3 = stage_c3_q.lookup && tag_uncorrectable_c3;
  assign reserved_c3 = (action_c3 == ACTION_RESERVED) && !uncorrectable_c3;
  assign stash_c3 = (action_c3 == ACTION_STASH_NEAR || action_c3 == ACTION_STASH_HOME)
      && !uncorrectable_c3;

  bss_slice_select u_slice_select (
      .entry      (used_entry_c3),
      .line_addr  (stage_c3_q.line_addr),
      .cluster_map(rgs_cls_bank_cfg[stage_c3_q.epoch].cluster_map),
      .partitions (partitions_c3),
      .slice      (slice_c3),
      .way_mask   (way_mask_c3)
  );

  always_comb begin
    stage_c4_next = '{
        index: stage_c3_q.index,
        port: stage_c3_q.port,
        epoch: stage_c3_q.epoch,
        line_addr: stage_c3_q.line_addr,
        rid: stage_c3_q.rid,
        sideband: stage_c3_q.sideband,
        scope: stage_c3_q.scope,
        reserved: reserved_c3,
        corrected: corrected_c3,
        uncorrectable: uncorrectable_c3,
        tag: '{bank: stage_c3_q.epoch, index: stage_c3_q.tag_index},
        stash: stash_c3,
        slice: slice_c3,
        partition: used_entry_c3.partition,
        way_mask: way_mask_c3,
        way_mask_valid: (way_mask_c3 != '0),
        limit: partitions_c3[used_entry_c3.partition].credit_limit,
        donor_enabled:
        (
        fallback_mode_c3 == FALLBACK_DONOR
        ) && (
        partitions_c3[donor_c3].way_mask != '0
        ),
        donor: donor_c3,
        donor_way_mask: partitions_c3[donor_c3].way_mask,
        donor_limit: partitions_c3[donor_c3].credit_limit
    };
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c4_q <= 1'b0;
    end else begin
      valid_c4_q <= valid_c3_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_c4_q <= '0;
    end else if (valid_c3_q) begin
      stage_c4_q <= stage_c4_next;
    end
  end

  // C4 CREDIT SELECTS
  // The slice, partition and donor of the C4 line are also held one-hot, so
  // the credit check and the counter update start from flops instead of a
  // decode behind one select bit. Reset sets bit 0, matching the zero that
  // the binary fields reset to.
  always_comb begin
    slice_one_hot_c3 = '0;
    partition_one_hot_c3 = '0;
    donor_one_hot_c3 = '0;
    slice_one_hot_c3[slice_c3] = 1'b1;
    partition_one_hot_c3[used_entry_c3.partition] = 1'b1;
    donor_one_hot_c3[donor_c3] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_one_hot_c4_q <= {{(NUM_SLICES - 1) {1'b0}}, 1'b1};
      partition_one_hot_c4_q <= {{(NUM_PARTITIONS - 1) {1'b0}}, 1'b1};
      donor_one_hot_c4_q <= {{(NUM_PARTITIONS - 1) {1'b0}}, 1'b1};
    end else if (valid_c3_q) begin
      slice_one_hot_c4_q <= slice_one_hot_c3;
      partition_one_hot_c4_q <= partition_one_hot_c3;
      donor_one_hot_c4_q <= donor_one_hot_c3;
    end
  end

  // C4 CREDIT CHECK
  bss_credit_tracker u_credit_tracker (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .check_slice_one_hot    (slice_one_hot_c4_q),
      .primary_one_hot        (partition_one_hot_c4_q),
      .primary_limit          (stage_c4_q.limit),
      .primary_available      (primary_available),
      .donor_one_hot          (donor_one_hot_c4_q),
      .donor_limit            (stage_c4_q.donor_limit),
      .donor_available        (donor_available),
      .consume_valid          (stash_primary_c4 || stash_donor_c4),
      .consume_donor          (stash_donor_c4),
      .slice_credit_valid     (slice_credit_valid),
      .slice_credit_partition (slice_credit_partition),
      .trk_cls_nack_credit    (trk_cls_nack_credit),
      .trk_cls_redirect_credit(trk_cls_redirect_credit),
      .cls_evt_credit         (cls_evt_credit)
  );

  // C4 REGULATOR CHECK
  // The bank register has no reader here, because the checker follows the
  // bank inside the regulator.
  /* verilator lint_off PINCONNECTEMPTY */
  bss_bw_regulator u_bw_regulator (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              ({rgs_cls_bank_cfg[1].regulator, rgs_cls_bank_cfg[0].regulator}),
      .next_bank        (ing_cls_next_epoch),
      .stage_valid      ({valid_c3_q, valid_c2_q}),
      .stage_epoch      ({stage_c3_q.epoch, stage_c2_q.epoch}),
      .primary_partition(stage_c4_q.partition),
      .donor_partition  (stage_c4_q.donor),
      .primary_allowed  (primary_allowed),
      .donor_allowed    (donor_allowed),
      .take_valid       (stash_primary_c4 || stash_donor_c4),
      .take_donor       (stash_donor_c4),
      .bank             (),
      .empty            (cls_rgs_regulator_empty)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A throttled line goes to memory in both fallback modes, so the donor
  // never carries the excess of a throttled partition.
  assign throttled_c4 = valid_c4_q && stage_c4_q.stash && !primary_allowed;

  // The shrink check follows the fallback choice, so a donor stash is held
  // back only when the donor partition itself lost a way.
  assign old_locked_c4 = rcf_cls_shadow_locked && (stage_c4_q.epoch != rcf_cls_active_bank);
  assign primary_ok_c4 = valid_c4_q && stage_c4_q.stash && stage_c4_q.way_mask_valid
      && primary_available;
  assign donor_ok_c4 = valid_c4_q && stage_c4_q.stash && !primary_ok_c4
      && stage_c4_q.donor_enabled && donor_available && donor_allowed;
  assign primary_shrink_c4 = |(rcf_cls_shrink & partition_one_hot_c4_q);
  assign donor_shrink_c4 = |(rcf_cls_shrink & donor_one_hot_c4_q);
  assign stash_primary_c4 = primary_ok_c4 && !throttled_c4 && !(old_locked_c4 && primary_shrink_c4);
  assign stash_donor_c4 = donor_ok_c4 && !throttled_c4 && !(old_locked_c4 && donor_shrink_c4);

  // C4 DECISION
  always_comb begin
    decision_c4 = '0;
    decision_c4.valid = valid_c4_q;
    decision_c4.index = stage_c4_q.index;
    decision_c4.epoch = stage_c4_q.epoch;
    if (stash_primary_c4) begin
      decision_c4.stash = 1'b1;
      decision_c4.slice = stage_c4_q.slice;
      decision_c4.partition = stage_c4_q.partition;
      decision_c4.way_mask = stage_c4_q.way_mask;
    end else if (stash_donor_c4) begin
      decision_c4.stash = 1'b1;
      decision_c4.slice = stage_c4_q.slice;
      decision_c4.partition = stage_c4_q.donor;
      decision_c4.way_mask = stage_c4_q.donor_way_mask;
    end
    if (!valid_c4_q) begin
      decision_c4 = '0;
    end
  end

  always_comb begin
    fallback_c4 = '0;
    if (valid_c4_q && stage_c4_q.stash && !stash_primary_c4 && !stash_donor_c4) begin
      fallback_c4.valid = 1'b1;
      fallback_c4.partition = stage_c4_q.partition;
    end
  end

  assign throttle_c4 = '{
          valid: throttled_c4,
          partition: throttled_c4 ? stage_c4_q.partition : '0
      };

  // C4 ECC EVENTS
  // The status register is updated at the end of C4, so the C4 line checks
  // the status that the line before it left, with no bypass. Any held
  // UNCORRECTABLE flag stops the log entry, whatever bank and index it names.
  assign ecc_c4 = '{
          corrected: valid_c4_q && stage_c4_q.corrected,
          uncorrectable: valid_c4_q && stage_c4_q.uncorrectable
      };
  assign held_uncorrectable_c4 = ecc_status_q.uncorrectable;

  // C4 SCOPE ERRORS
  assign scope_range_c4 = valid_c4_q && (stage_c4_q.sideband == ERR_SIDEBAND_SCOPE_RANGE);

  bss_scope_errors u_scope_errors (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .range_valid_c4           (scope_range_c4),
      .range_scope_c4           (stage_c4_q.scope),
      .offer_c4                 (scope_offer_c4),
      .rgs_cls_scope_error_clear(rgs_cls_scope_error_clear),
      .cls_rgs_scope_error      (cls_rgs_scope_error),
      .cls_rgs_scope_count      (cls_rgs_scope_count)
  );

  // C4 ERROR EVENTS
  // A line with bad sideband never reads the tag table, and an uncorrectable
  // word is never taken as a reserved action, so each line raises one event
  // at most.
  always_comb begin
    sideband_event_c4 = '0;
    entry_event_c4 = '0;
    if (valid_c4_q && stage_c4_q.sideband != ERR_NONE && (!scope_range_c4 || scope_offer_c4)) begin
      sideband_event_c4.valid = 1'b1;
      sideband_event_c4.cause = stage_c4_q.sideband;
      sideband_event_c4.port = stage_c4_q.port;
      sideband_event_c4.source = stage_c4_q.rid;
      sideband_event_c4.line_addr = stage_c4_q.line_addr;
      sideband_event_c4.scope = scope_range_c4 ? stage_c4_q.scope : '0;
    end
    if (valid_c4_q && stage_c4_q.reserved) begin
      entry_event_c4.valid = 1'b1;
      entry_event_c4.cause = ERR_RESERVED_ACTION;
      entry_event_c4.port = stage_c4_q.port;
      entry_event_c4.source = stage_c4_q.rid;
      entry_event_c4.line_addr = stage_c4_q.line_addr;
    end
    if (ecc_c4.uncorrectable && !held_uncorrectable_c4) begin
      entry_event_c4.valid = 1'b1;
      entry_event_c4.cause = ERR_TAG_ECC_UNCORRECTABLE;
      entry_event_c4.port = stage_c4_q.port;
      entry_event_c4.source = stage_c4_q.rid;
      entry_event_c4.line_addr = stage_c4_q.line_addr;
      entry_event_c4.tag = stage_c4_q.tag;
    end
  end

  // ECC STATUS
  // A lookup's error goes in after an APB read's error of the same cycle, and
  // any new error beats a clear.
  always_comb begin
    ecc_status_next = ecc_status_q;
    if (rgs_cls_ecc_clear[0]) begin
      ecc_status_next.corrected = 1'b0;
    end
    if (rgs_cls_ecc_clear[1]) begin
      ecc_status_next.uncorrectable = 1'b0;
    end
    if (read_corrected) begin
      ecc_status_next.corrected = 1'b1;
      ecc_status_next.corrected_tag = read_tag;
    end
    if (cls_rgs_tag_uncorrectable) begin
      ecc_status_next.uncorrectable = 1'b1;
      ecc_status_next.uncorrectable_tag = read_tag;
    end
    if (ecc_c4.corrected) begin
      ecc_status_next.corrected = 1'b1;
      ecc_status_next.corrected_tag = stage_c4_q.tag;
    end
    if (ecc_c4.uncorrectable) begin
      ecc_status_next.uncorrectable = 1'b1;
      ecc_status_next.uncorrectable_tag = stage_c4_q.tag;
    end
  end

  assign ecc_status_update = (rgs_cls_ecc_clear != '0) || read_corrected
      || cls_rgs_tag_uncorrectable || ecc_c4.corrected || ecc_c4.uncorrectable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_status_q <= '0;
    end else if (ecc_status_update) begin
      ecc_status_q <= ecc_status_next;
    end
  end

  assign cls_rgs_ecc_status = ecc_status_q;

  // C5 OUTPUTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cls_trk_decision_c5 <= '0;
      cls_rgs_fallback <= '0;
      cls_rgs_throttle <= '0;
      cls_evt_sideband <= '0;
      cls_evt_entry <= '0;
      cls_rgs_ecc <= '0;
    end else begin
      cls_trk_decision_c5 <= decision_c4;
      cls_rgs_fallback <= fallback_c4;
      cls_rgs_throttle <= throttle_c4;
      cls_evt_sideband <= sideband_event_c4;
      cls_evt_entry <= entry_event_c4;
      cls_rgs_ecc <= ecc_c4;
    end
  end

endmodule
