// C4 steering decision of a write line or a read hint, with its events.
module bss_classify_decide
  import bss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // LINE OR AR IN C4
    input logic                         write_valid_c4,
    input logic                         read_valid_c4,
    input logic       [    INDEX_W-1:0] index_c4,
    input logic       [     PORT_W-1:0] port_c4,
    input logic                         epoch_c4,
    input logic       [  AR_SLOT_W-1:0] read_slot_c4,
    input logic       [LINE_ADDR_W-1:0] line_addr_c4,
    input logic       [      RID_W-1:0] rid_c4,
    input err_cause_e                   sideband_c4,
    input logic                         scoped_c4,
    input logic       [    SCOPE_W-1:0] scope_c4,
    input logic                         match_c4,        // inside a hinted read's range
    input logic                         reserved_c4,
    input ecc_event_t                   ecc_c4,
    input tag_ref_t                     tag_c4,

    // ENTRY RESULT
    input logic                   stash_c4,
    input logic                   home_c4,
    input logic [    SLICE_W-1:0] slice_c4,
    input logic [PARTITION_W-1:0] partition_c4,
    input logic [      WAY_W-1:0] way_mask_c4,
    input logic                   way_mask_valid_c4,
    input logic                   donor_enabled_c4,
    input logic [PARTITION_W-1:0] donor_c4,
    input logic [      WAY_W-1:0] donor_way_mask_c4,

    // RECONFIGURATION
    input logic old_locked_c4,      // old epoch while the old bank is locked
    input logic primary_shrink_c4,  // entry partition lost a way at the commit
    input logic donor_shrink_c4,

    // CREDITS AND TOKENS
    input  logic primary_available,
    input  logic donor_available,
    input  logic primary_allowed,
    input  logic donor_allowed,
    output logic consume_valid,
    output logic consume_donor,
    output logic take_valid,

    // TAG-TABLE ECC
    input  logic              read_corrected,      // APB read of the shadow bank
    input  logic              read_uncorrectable,
    input  tag_ref_t          read_tag,
    input  logic        [1:0] rgs_cls_ecc_clear,   // [0] CORRECTED, [1] UNCORRECTABLE
    output ecc_event_t        cls_rgs_ecc,
    output ecc_status_t       cls_rgs_ecc_status,

    // SCOPE ERRORS
    input  logic         [NUM_SCOPES-1:0] rgs_cls_scope_error_clear,
    output logic         [NUM_SCOPES-1:0] cls_rgs_scope_error,
    output scope_event_t                  cls_rgs_scope_count,

    // C5 OUTPUTS
    output decision_t      cls_trk_decision_c5,
    output read_decision_t cls_rgt_decision_c5,
    output part_event_t    cls_rgs_fallback,
    output part_event_t    cls_rgs_throttle,
    output err_event_t     cls_evt_sideband,
    output err_event_t     cls_evt_entry
);

  logic occupied_c4;
  logic throttled_c4;
  logic primary_ok_c4;
  logic donor_ok_c4;
  logic stash_primary_c4;
  logic stash_donor_c4;
  logic hinted_c4;
  decision_t decision_c4;
  read_decision_t read_decision_c4;
  part_event_t fallback_c4;
  part_event_t throttle_c4;
  logic filtered_c4;
  logic offer_c4;
  logic logged_c4;
  err_event_t sideband_event_c4;
  err_event_t entry_event_c4;
  ecc_status_t ecc_status_q;
  ecc_status_t ecc_status_next;
  logic ecc_status_update;

  assign occupied_c4 = write_valid_c4 || read_valid_c4;

  // REGULATOR CHECK
  // The regulator check comes first, so a line is counted as throttled even
  // where a shrink or a hinted read's range would keep it from the slice.
  assign throttled_c4 = occupied_c4 && stash_c4 && !primary_allowed;

  // WRITE STASH
  // The shrink check follows the fallback choice, so a donor stash is held
  // back only when the donor partition itself lost a way. A throttled line
  // goes to memory in both fallback modes, so the donor never carries the
  // excess of a throttled partition.
  assign primary_ok_c4 = write_valid_c4 && stash_c4 && way_mask_valid_c4 && !match_c4
      && primary_available;
  assign donor_ok_c4 = write_valid_c4 && stash_c4 && !primary_ok_c4 && donor_enabled_c4
      && donor_available && donor_allowed;
  assign stash_primary_c4 = primary_ok_c4 && !throttled_c4 && !(old_locked_c4 && primary_shrink_c4);
  assign stash_donor_c4 = donor_ok_c4 && !throttled_c4 && !match_c4
      && !(old_locked_c4 && donor_shrink_c4);

  // READ HINT
  // A hint takes no credit and has no donor. Its tokens may take the count
  // below zero, so only the registered allowed flag is checked.
  assign hinted_c4 = read_valid_c4 && stash_c4 && way_mask_valid_c4 && !throttled_c4
      && !(old_locked_c4 && primary_shrink_c4);

  assign consume_valid = stash_primary_c4 || stash_donor_c4;
  assign consume_donor = stash_donor_c4;
  assign take_valid = stash_primary_c4 || stash_donor_c4 || hinted_c4;

  // DECISIONS
  always_comb begin
    decision_c4 = '0;
    decision_c4.valid = write_valid_c4;
    decision_c4.index = index_c4;
    decision_c4.epoch = epoch_c4;
    if (stash_primary_c4) begin
      decision_c4.stash = 1'b1;
      decision_c4.slice = slice_c4;
      decision_c4.partition = partition_c4;
      decision_c4.way_mask = way_mask_c4;
    end else if (stash_donor_c4) begin
      decision_c4.stash = 1'b1;
      decision_c4.slice = slice_c4;
      decision_c4.partition = donor_c4;
      decision_c4.way_mask = donor_way_mask_c4;
    end
    if (!write_valid_c4) begin
      decision_c4 = '0;
    end
  end

  always_comb begin
    read_decision_c4 = '0;
    if (read_valid_c4) begin
      read_decision_c4.valid = 1'b1;
      read_decision_c4.port  = port_c4;
      read_decision_c4.slot  = read_slot_c4;
      read_decision_c4.epoch = epoch_c4;
    end
    if (hinted_c4) begin
      read_decision_c4.hint = '{
          valid: 1'b1,
          home: home_c4,
          slice: slice_c4,
          partition: partition_c4,
          way_mask: way_mask_c4
      };
    end
  end

  // COUNTER EVENTS
  always_comb begin
    fallback_c4 = '0;
    if (write_valid_c4 && stash_c4 && !stash_primary_c4 && !stash_donor_c4) begin
      fallback_c4.valid = 1'b1;
      fallback_c4.partition = partition_c4;
    end
  end

  assign throttle_c4 = '{valid: throttled_c4, partition: throttled_c4 ? partition_c4 : '0};

  // SCOPE FILTER
  // A line with bad sideband never reads the tag table, so a scoped line
  // or AR raises one filtered error at most.
  assign filtered_c4 = occupied_c4 && scoped_c4 && (sideband_c4 == ERR_SIDEBAND_SCOPE_RANGE
      || sideband_c4 == ERR_SIDEBAND_NO_TPH || reserved_c4);

  bss_scope_errors u_scope_errors (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .error_valid_c4           (filtered_c4),
      .error_scope_c4           (scope_c4),
      .offer_c4                 (offer_c4),
      .rgs_cls_scope_error_clear(rgs_cls_scope_error_clear),
      .cls_rgs_scope_error      (cls_rgs_scope_error),
      .cls_rgs_scope_count      (cls_rgs_scope_count)
  );

  assign logged_c4 = !filtered_c4 || offer_c4;

  // ERROR EVENTS
  // An uncorrectable word is never taken as a reserved action, so each line
  // raises one event at most. The UNCORRECTABLE flag of the status register
  // already holds the update of the line before, and any held flag stops
  // the log entry, whatever bank and index it names.
  always_comb begin
    sideband_event_c4 = '0;
    entry_event_c4 = '0;
    if (occupied_c4 && sideband_c4 != ERR_NONE && logged_c4) begin
      sideband_event_c4.valid = 1'b1;
      sideband_event_c4.cause = sideband_c4;
    end
    if (occupied_c4 && reserved_c4 && logged_c4) begin
      entry_event_c4.valid = 1'b1;
      entry_event_c4.cause = ERR_RESERVED_ACTION;
    end
    if (ecc_c4.uncorrectable && !ecc_status_q.uncorrectable) begin
      entry_event_c4.valid = 1'b1;
      entry_event_c4.cause = ERR_TAG_ECC_UNCORRECTABLE;
      entry_event_c4.tag   = tag_c4;
    end
    if (sideband_event_c4.valid) begin
      sideband_event_c4.port = port_c4;
      sideband_event_c4.source = rid_c4;
      sideband_event_c4.line_addr = line_addr_c4;
      sideband_event_c4.scoped = filtered_c4;
      sideband_event_c4.scope = filtered_c4 ? scope_c4 : '0;
      sideband_event_c4.read = read_valid_c4;
    end
    if (entry_event_c4.valid) begin
      entry_event_c4.port = port_c4;
      entry_event_c4.source = rid_c4;
      entry_event_c4.line_addr = line_addr_c4;
      entry_event_c4.scoped = filtered_c4;
      entry_event_c4.scope = filtered_c4 ? scope_c4 : '0;
      entry_event_c4.read = read_valid_c4;
    end
  end

  // ECC STATUS
  // The status register is updated at the end of C4, so back-to-back lines
  // need no bypass. A lookup's error goes in after an APB read's error of
  // the same cycle, and any new error beats a clear.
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
    if (read_uncorrectable) begin
      ecc_status_next.uncorrectable = 1'b1;
      ecc_status_next.uncorrectable_tag = read_tag;
    end
    if (ecc_c4.corrected) begin
      ecc_status_next.corrected = 1'b1;
      ecc_status_next.corrected_tag = tag_c4;
    end
    if (ecc_c4.uncorrectable) begin
      ecc_status_next.uncorrectable = 1'b1;
      ecc_status_next.uncorrectable_tag = tag_c4;
    end
  end

  assign ecc_status_update = (rgs_cls_ecc_clear != '0) || read_corrected || read_uncorrectable
      || ecc_c4.corrected || ecc_c4.uncorrectable;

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
      cls_rgt_decision_c5 <= '0;
      cls_rgs_fallback <= '0;
      cls_rgs_throttle <= '0;
      cls_evt_sideband <= '0;
      cls_evt_entry <= '0;
      cls_rgs_ecc <= '0;
    end else begin
      cls_trk_decision_c5 <= decision_c4;
      cls_rgt_decision_c5 <= read_decision_c4;
      cls_rgs_fallback <= fallback_c4;
      cls_rgs_throttle <= throttle_c4;
      cls_evt_sideband <= sideband_event_c4;
      cls_evt_entry <= entry_event_c4;
      cls_rgs_ecc <= ecc_c4;
    end
  end

endmodule
