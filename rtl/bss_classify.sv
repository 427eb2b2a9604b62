// Classify pipeline from the registered line to the steering decision.
module bss_classify
  import bss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // The line's burst record is only for the tracker and stays unread here.
    /* verilator lint_off UNUSEDSIGNAL */
    input line_t ing_cls_line_c1,
    /* verilator lint_on UNUSEDSIGNAL */
    input bank_cfg_t [NUM_BANKS-1:0] rgs_cls_bank_cfg,
    input logic rcf_cls_active_bank,
    input logic ing_cls_next_epoch,
    input logic rcf_cls_shadow_locked,
    input logic [NUM_PARTITIONS-1:0] rcf_cls_shrink,
    input logic hgd_cls_match_c2,  // write line matched a hinted read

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

    output logic                                cls_all_init_done,
    output decision_t                           cls_trk_decision_c5,
    output read_decision_t                      cls_rgt_decision_c5,
    output logic           [     NUM_BANKS-1:0] cls_rcf_read_inflight,
    output part_event_t                         cls_rgs_fallback,
    output part_event_t                         cls_rgs_throttle,
    output logic           [NUM_PARTITIONS-1:0] cls_rgs_regulator_empty,
    output err_event_t                          cls_evt_sideband,
    output err_event_t                          cls_evt_entry,
    output err_event_t     [    NUM_SLICES-1:0] cls_evt_credit,

    // TAG-TABLE ECC
    output ecc_event_t        cls_rgs_ecc,
    output ecc_status_t       cls_rgs_ecc_status,
    input  logic        [1:0] rgs_cls_ecc_clear,   // [0] CORRECTED, [1] UNCORRECTABLE

    // SCOPE ERRORS
    output logic         [NUM_SCOPES-1:0] cls_rgs_scope_error,
    input  logic         [NUM_SCOPES-1:0] rgs_cls_scope_error_clear,
    output scope_event_t                  cls_rgs_scope_count
);

  // UNIT RESET
  logic rst_unit_n;

  bss_reset_stage u_reset_stage (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_unit_n(rst_unit_n)
  );

  localparam int LinesW = $clog2(READ_CHARGE_MAX) + 1;  // tokens of one take, 1 to 64

  typedef struct packed {
    logic [INDEX_W-1:0]     index;
    logic [PORT_W-1:0]      port;
    logic                   epoch;
    logic [AR_SLOT_W-1:0]   read_slot;
    logic [PAGE_LINE_W-1:0] read_span;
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
    logic [AR_SLOT_W-1:0]   read_slot;
    logic [PAGE_LINE_W-1:0] read_span;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [RID_W-1:0]       rid;
    logic                   lookup;     // tag entry read for this line
    logic [TAG_INDEX_W-1:0] tag_index;
    err_cause_e             sideband;
    logic                   scoped;
    logic [SCOPE_W-1:0]     scope;
    logic                   match;      // write line inside a hinted read's range
  } stage_c3_t;

  typedef struct packed {
    logic [INDEX_W-1:0]     index;
    logic [PORT_W-1:0]      port;
    logic                   epoch;
    logic [AR_SLOT_W-1:0]   read_slot;
    logic [LinesW-1:0]      lines;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [RID_W-1:0]       rid;
    err_cause_e             sideband;
    logic                   scoped;
    logic [SCOPE_W-1:0]     scope;
    logic                   match;
    logic                   reserved;
    logic                   corrected;       // ECC events of a line that uses an entry
    logic                   uncorrectable;
    tag_ref_t               tag;
    logic                   stash;           // STASH_NEAR or STASH_HOME
    logic                   home;            // STASH_HOME without a forced slice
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
  logic occupied_c1;
  logic hint_on_c1;

  logic write_c2_q;
  logic read_c2_q;
  logic busy_c2_q;  // a write line or an AR, one flop for the regulator's bank
  logic live_c2_q;  // a write line, or an AR whose bank has READ_HINT set
  stage_c2_t stage_c2_q;
  scope_sel_t scope_c2;
  logic rule_hit_c2;
  logic [TAG_INDEX_W-1:0] rule_tag_index_c2;
  logic window_hit_c2;
  logic [TAG_INDEX_W-1:0] window_tag_index_c2;
  logic lookup_c2;
  logic [TAG_INDEX_W-1:0] tag_index_c2;
  err_cause_e sideband_c2;

  logic write_c3_q;
  logic read_c3_q;
  logic busy_c3_q;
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
  logic home_c3;
  logic [SLICE_W-1:0] slice_c3;
  logic [WAY_W-1:0] way_mask_c3;
  stage_c4_t stage_c4_next;
  logic [NUM_SLICES-1:0] slice_one_hot_c3;
  logic [NUM_PARTITIONS-1:0] partition_one_hot_c3;
  logic [NUM_PARTITIONS-1:0] donor_one_hot_c3;

  logic write_c4_q;
  logic read_c4_q;
  stage_c4_t stage_c4_q;
  logic [NUM_SLICES-1:0] slice_one_hot_c4_q;
  logic [NUM_PARTITIONS-1:0] partition_one_hot_c4_q;
  logic [NUM_PARTITIONS-1:0] donor_one_hot_c4_q;
  logic old_locked_c4;  // old epoch while the old bank is locked
  logic primary_shrink_c4;
  logic donor_shrink_c4;
  logic primary_available;
  logic donor_available;
  logic primary_allowed;
  logic donor_allowed;
  logic consume_valid;
  logic consume_donor;
  logic take_valid;
  ecc_event_t ecc_c4;

  logic [NUM_BANKS-1:0] read_inflight_q;  // AR of the bank in C2 to C4

  logic read_corrected;
  tag_ref_t read_tag;

  // C1 KEY
  // An AR carries ARID, ARPROT, ARCACHE and ARUSER in the write fields.
  assign user_c1 = ing_cls_line_c1.user;
  assign occupied_c1 = ing_cls_line_c1.valid || ing_cls_line_c1.read;
  assign hint_on_c1 = rgs_cls_bank_cfg[ing_cls_line_c1.epoch].mode.read_hint;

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
      .rst_n          (rst_unit_n),
      .scopes         ({rgs_cls_bank_cfg[1].scopes, rgs_cls_bank_cfg[0].scopes}),
      .lookup_valid_c1(occupied_c1),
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
      .rst_n              (rst_unit_n),
      .active_bank        (rcf_cls_active_bank),
      .lookup_valid_c1    (occupied_c1),
      .lookup_read_c1     (ing_cls_line_c1.read),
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
      .rst_n          (rst_unit_n),
      .windows        ({rgs_cls_bank_cfg[1].windows, rgs_cls_bank_cfg[0].windows}),
      .lookup_valid_c1(occupied_c1),
      .lookup_read_c1 (ing_cls_line_c1.read),
      .lookup_epoch_c1(ing_cls_line_c1.epoch),
      .line_addr_c1   (ing_cls_line_c1.line_addr),
      .hit_c2         (window_hit_c2),
      .tag_index_c2   (window_tag_index_c2)
  );

  // An AR whose epoch's bank has READ_HINT clear is not live, so it reads
  // no tag entry and raises no event, yet still gets its empty decision.
  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      write_c2_q <= 1'b0;
      read_c2_q  <= 1'b0;
      busy_c2_q  <= 1'b0;
      live_c2_q  <= 1'b0;
    end else begin
      write_c2_q <= ing_cls_line_c1.valid;
      read_c2_q  <= ing_cls_line_c1.read;
      busy_c2_q  <= ing_cls_line_c1.valid || ing_cls_line_c1.read;
      live_c2_q  <= ing_cls_line_c1.valid || (ing_cls_line_c1.read && hint_on_c1);
    end
  end

  // The scope is known only in C2, so C1 registers the ST checks as flags.
  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      stage_c2_q <= '0;
    end else if (occupied_c1) begin
      stage_c2_q <= '{
          index: ing_cls_line_c1.index,
          port: ing_cls_line_c1.port,
          epoch: ing_cls_line_c1.epoch,
          read_slot: ing_cls_line_c1.read_slot,
          read_span: ing_cls_line_c1.read_span,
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
      .valid_c2           (live_c2_q),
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
      .rst_n                    (rst_unit_n),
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

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      write_c3_q <= 1'b0;
      read_c3_q  <= 1'b0;
      busy_c3_q  <= 1'b0;
    end else begin
      write_c3_q <= write_c2_q;
      read_c3_q  <= read_c2_q;
      busy_c3_q  <= busy_c2_q;
    end
  end

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      stage_c3_q <= '0;
    end else if (write_c2_q || read_c2_q) begin
      stage_c3_q <= '{
          index: stage_c2_q.index,
          port: stage_c2_q.port,
          epoch: stage_c2_q.epoch,
          read_slot: stage_c2_q.read_slot,
          read_span: stage_c2_q.read_span,
          line_addr: stage_c2_q.line_addr,
          rid: stage_c2_q.rid,
          lookup: lookup_c2,
          tag_index: tag_index_c2,
          sideband: live_c2_q ? sideband_c2 : ERR_NONE,
          scoped: scope_c2.scoped,
          scope: scope_c2.number,
          match: hgd_cls_match_c2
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
      .home       (home_c3),
      .way_mask   (way_mask_c3)
  );

  always_comb begin
    stage_c4_next = '{
        index: stage_c3_q.index,
        port: stage_c3_q.port,
        epoch: stage_c3_q.epoch,
        read_slot: stage_c3_q.read_slot,
        lines: read_c3_q ? LinesW'(stage_c3_q.read_span) + LinesW'(1) : LinesW'(1),
        line_addr: stage_c3_q.line_addr,
        rid: stage_c3_q.rid,
        sideband: stage_c3_q.sideband,
        scoped: stage_c3_q.scoped,
        scope: stage_c3_q.scope,
        match: stage_c3_q.match,
        reserved: reserved_c3,
        corrected: corrected_c3,
        uncorrectable: uncorrectable_c3,
        tag: '{bank: stage_c3_q.epoch, index: stage_c3_q.tag_index},
        stash: stash_c3,
        home: home_c3,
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

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      write_c4_q <= 1'b0;
      read_c4_q  <= 1'b0;
    end else begin
      write_c4_q <= write_c3_q;
      read_c4_q  <= read_c3_q;
    end
  end

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      stage_c4_q <= '0;
    end else if (write_c3_q || read_c3_q) begin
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

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      slice_one_hot_c4_q <= {{(NUM_SLICES - 1) {1'b0}}, 1'b1};
      partition_one_hot_c4_q <= {{(NUM_PARTITIONS - 1) {1'b0}}, 1'b1};
      donor_one_hot_c4_q <= {{(NUM_PARTITIONS - 1) {1'b0}}, 1'b1};
    end else if (write_c3_q || read_c3_q) begin
      slice_one_hot_c4_q <= slice_one_hot_c3;
      partition_one_hot_c4_q <= partition_one_hot_c3;
      donor_one_hot_c4_q <= donor_one_hot_c3;
    end
  end

  // C4 CREDIT CHECK
  bss_credit_tracker u_credit_tracker (
      .clk                    (clk),
      .rst_n                  (rst_unit_n),
      .check_slice_one_hot    (slice_one_hot_c4_q),
      .primary_one_hot        (partition_one_hot_c4_q),
      .primary_limit          (stage_c4_q.limit),
      .primary_available      (primary_available),
      .donor_one_hot          (donor_one_hot_c4_q),
      .donor_limit            (stage_c4_q.donor_limit),
      .donor_available        (donor_available),
      .consume_valid          (consume_valid),
      .consume_donor          (consume_donor),
      .slice_credit_valid     (slice_credit_valid),
      .slice_credit_partition (slice_credit_partition),
      .trk_cls_nack_credit    (trk_cls_nack_credit),
      .trk_cls_redirect_credit(trk_cls_redirect_credit),
      .cls_evt_credit         (cls_evt_credit)
  );

  // C4 REGULATOR CHECK
  // ARs count as lines for the regulator's bank, because they reach C4 in
  // epoch order with the lines. The bank register has no reader here,
  // because the checker follows the bank inside the regulator.
  /* verilator lint_off PINCONNECTEMPTY */
  bss_bw_regulator u_bw_regulator (
      .clk              (clk),
      .rst_n            (rst_unit_n),
      .cfg              ({rgs_cls_bank_cfg[1].regulator, rgs_cls_bank_cfg[0].regulator}),
      .next_bank        (ing_cls_next_epoch),
      .stage_valid      ({busy_c3_q, busy_c2_q}),
      .stage_epoch      ({stage_c3_q.epoch, stage_c2_q.epoch}),
      .primary_partition(stage_c4_q.partition),
      .donor_partition  (stage_c4_q.donor),
      .primary_allowed  (primary_allowed),
      .donor_allowed    (donor_allowed),
      .take_valid       (take_valid),
      .take_donor       (consume_donor),
      .take_lines       (stage_c4_q.lines),
      .bank             (),
      .empty            (cls_rgs_regulator_empty)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // C4 SHRINK
  assign old_locked_c4 = rcf_cls_shadow_locked && (stage_c4_q.epoch != rcf_cls_active_bank);
  assign primary_shrink_c4 = |(rcf_cls_shrink & partition_one_hot_c4_q);
  assign donor_shrink_c4 = |(rcf_cls_shrink & donor_one_hot_c4_q);

  // C4 DECISION AND EVENTS
  bss_classify_decide u_decide (
      .clk                      (clk),
      .rst_n                    (rst_unit_n),
      .write_valid_c4           (write_c4_q),
      .read_valid_c4            (read_c4_q),
      .index_c4                 (stage_c4_q.index),
      .port_c4                  (stage_c4_q.port),
      .epoch_c4                 (stage_c4_q.epoch),
      .read_slot_c4             (stage_c4_q.read_slot),
      .line_addr_c4             (stage_c4_q.line_addr),
      .rid_c4                   (stage_c4_q.rid),
      .sideband_c4              (stage_c4_q.sideband),
      .scoped_c4                (stage_c4_q.scoped),
      .scope_c4                 (stage_c4_q.scope),
      .match_c4                 (stage_c4_q.match),
      .reserved_c4              (stage_c4_q.reserved),
      .ecc_c4                   (ecc_c4),
      .tag_c4                   (stage_c4_q.tag),
      .stash_c4                 (stage_c4_q.stash),
      .home_c4                  (stage_c4_q.home),
      .slice_c4                 (stage_c4_q.slice),
      .partition_c4             (stage_c4_q.partition),
      .way_mask_c4              (stage_c4_q.way_mask),
      .way_mask_valid_c4        (stage_c4_q.way_mask_valid),
      .donor_enabled_c4         (stage_c4_q.donor_enabled),
      .donor_c4                 (stage_c4_q.donor),
      .donor_way_mask_c4        (stage_c4_q.donor_way_mask),
      .old_locked_c4            (old_locked_c4),
      .primary_shrink_c4        (primary_shrink_c4),
      .donor_shrink_c4          (donor_shrink_c4),
      .primary_available        (primary_available),
      .donor_available          (donor_available),
      .primary_allowed          (primary_allowed),
      .donor_allowed            (donor_allowed),
      .consume_valid            (consume_valid),
      .consume_donor            (consume_donor),
      .take_valid               (take_valid),
      .read_corrected           (read_corrected),
      .read_uncorrectable       (cls_rgs_tag_uncorrectable),
      .read_tag                 (read_tag),
      .rgs_cls_ecc_clear        (rgs_cls_ecc_clear),
      .cls_rgs_ecc              (cls_rgs_ecc),
      .cls_rgs_ecc_status       (cls_rgs_ecc_status),
      .rgs_cls_scope_error_clear(rgs_cls_scope_error_clear),
      .cls_rgs_scope_error      (cls_rgs_scope_error),
      .cls_rgs_scope_count      (cls_rgs_scope_count),
      .cls_trk_decision_c5      (cls_trk_decision_c5),
      .cls_rgt_decision_c5      (cls_rgt_decision_c5),
      .cls_rgs_fallback         (cls_rgs_fallback),
      .cls_rgs_throttle         (cls_rgs_throttle),
      .cls_evt_sideband         (cls_evt_sideband),
      .cls_evt_entry            (cls_evt_entry)
  );

  // READS IN FLIGHT
  // The flops cover C2 to C4 and the C1 line register adds C1, so the old
  // bank stays locked from the cycle after an AR's entry until its decision.
  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      read_inflight_q <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        read_inflight_q[bank] <= (ing_cls_line_c1.read && ing_cls_line_c1.epoch == 1'(bank))
            || (read_c2_q && stage_c2_q.epoch == 1'(bank))
            || (read_c3_q && stage_c3_q.epoch == 1'(bank));
      end
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_read_inflight
    assign cls_rcf_read_inflight[bank] = read_inflight_q[bank]
        || (ing_cls_line_c1.read && ing_cls_line_c1.epoch == 1'(bank));
  end

  // C4 ECC EVENTS
  // Only a live line or AR reads an entry, so its flags need no other gate.
  assign ecc_c4 = '{
          corrected: (write_c4_q || read_c4_q) && stage_c4_q.corrected,
          uncorrectable: (write_c4_q || read_c4_q) && stage_c4_q.uncorrectable
      };

endmodule
