// APB, lock, table-access and regulator register assertions for bss_regs.
module bss_regs_checker
  import bss_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              apb_psel,
    input logic                              apb_penable,
    input logic                              apb_pwrite,
    input logic         [    APB_ADDR_W-1:0] apb_paddr,
    input logic                              apb_pready,
    input logic                              apb_pslverr,
    input logic         [    APB_DATA_W-1:0] apb_prdata,
    input logic         [    APB_DATA_W-1:0] apb_pwdata,
    input logic                              init_done,
    input logic                              rcf_rgs_active_bank,
    input logic                              rcf_rgs_shadow_locked,
    input logic                              rgs_rcf_commit,
    input bank_cfg_t    [     NUM_BANKS-1:0] rgs_all_bank_cfg,
    input logic                              rgs_cls_tcam_valid,
    input logic         [               3:0] rgs_cls_tcam_word,
    input logic                              rgs_cls_tag_valid,
    input logic                              rgs_cls_tag_write,
    input logic         [   TAG_INDEX_W-1:0] rgs_cls_tag_index,
    input logic         [    TAG_WORD_W-1:0] rgs_cls_tag_word,
    input logic                              cls_rgs_tag_uncorrectable,
    input logic         [    TAG_WORD_W-1:0] inject_mask,
    input logic         [               1:0] rgs_cls_ecc_clear,
    input logic                              rgs_evt_pop,
    input logic                              rgs_evt_clear_lost,
    input logic                              irq,
    input part_event_t                       cls_rgs_throttle,
    input logic         [NUM_PARTITIONS-1:0] cls_rgs_regulator_empty,
    input logic         [    NUM_SCOPES-1:0] rgs_cls_scope_error_clear,
    input scope_event_t                      cls_rgs_scope_count,
    input logic                              event_count_clear,
    input logic         [    APB_ADDR_W-1:0] event_count_offset,
    input logic                              mm_rgs_hint_drain,
    input logic                              mm_rgs_hint_dropped,
    input part_event_t                       mm_rgs_read_hint
);

  localparam logic [APB_DATA_W-1:0] VersionValue = 32'h0001_0500;
  localparam int EmptyHistory = 4;  // a read shows one of the cycles a-3 to a
  localparam logic [APB_ADDR_W-1:0] AddrScopeError = 16'h0038;
  localparam logic [APB_ADDR_W-1:0] AddrStatus = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] AddrErrlogInfo = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] AddrHintDropped = 16'h0078;
  localparam int StatusHintDrainBit = 3;

  // Fields of the scope words and RULE_CTRL, the rest reads 0
  localparam logic [APB_DATA_W-1:0] ScopeRidMask = 32'hFFFF_FFFF;
  localparam logic [APB_DATA_W-1:0] ScopePasidMask = 32'h000F_FFFF;
  localparam logic [APB_DATA_W-1:0] ScopeCtrlMask = 32'hB7FF_03FF;
  localparam logic [APB_DATA_W-1:0] RuleCtrlMask = 32'h81F3_03FF;
  localparam logic [APB_DATA_W-1:0] DirMask = 32'h0000_0003;

  logic armed_q;
  logic locked_q;
  bank_cfg_t [NUM_BANKS-1:0] bank_cfg_q;
  logic access_done;
  logic table_address;
  logic table_issued_q;  // table access made by the transfer under way
  logic [EmptyHistory-1:1][NUM_PARTITIONS-1:0] empty_history_q;  // [k] is k cycles back
  logic empty_read;
  logic scope_write;
  logic scope_write_q;
  logic [SCOPE_W-1:0] scope_write_entry_q;
  logic [NUM_SCOPES-1:0] other_scope_changed;
  logic scope_read;
  logic [APB_DATA_W-1:0] scope_field_mask;
  logic rule_ctrl_read;
  logic direction_read;
  logic event_count_address;
  logic info_read;
  logic transfer_open_q;  // a transfer has been taken and not answered
  logic transfer_start;
  logic tag_start;
  logic [TAG_WORD_W-1:0] expected_word;
  logic tag_expected_q;  // set up and not yet issued
  logic tag_write_q;
  logic [TAG_INDEX_W-1:0] tag_index_q;
  logic [TAG_WORD_W-1:0] tag_word_q;
  logic tag_read_issued_q;

  assign access_done = apb_psel && apb_penable && apb_pready;

  // PREVIOUS CYCLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else begin
      armed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    locked_q   <= rcf_rgs_shadow_locked;
    bank_cfg_q <= rgs_all_bank_cfg;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      empty_history_q <= '0;
    end else begin
      empty_history_q <= {empty_history_q[EmptyHistory-2:1], cls_rgs_regulator_empty};
    end
  end

  // RESET
  // Sampled without disable iff, because the check is about the reset itself.
  no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_pready)
  else $error("apb_pready high during reset");

  // COMMIT
  commit_is_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      rgs_rcf_commit |-> init_done && !rcf_rgs_shadow_locked)
  else $error("commit raised while locked or before init_done");

  commit_in_access_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      rgs_rcf_commit |-> access_done && apb_pwrite && !apb_pslverr)
  else $error("commit raised outside an error-free write access phase");

  // TABLE ACCESSES
  tcam_access_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      rgs_cls_tcam_valid |-> rgs_cls_tcam_word <= 4'd9)
  else $error("TCAM access to word %0d", rgs_cls_tcam_word);

  tcam_access_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      rgs_cls_tcam_valid |-> !rcf_rgs_shadow_locked)
  else $error("TCAM access while the shadow bank is locked");

  tag_access_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      rgs_cls_tag_valid |-> init_done && !rcf_rgs_shadow_locked)
  else $error("tag-table access while locked or before init_done");

  // TAG-TABLE ACCESS TIMING
  // A transfer is taken in its first cycle with PSEL high. The access it sets
  // up is issued from a register in the first later cycle with init_done,
  // unless a new transfer is taken first.
  assign transfer_start = apb_psel && !transfer_open_q;
  assign tag_start = transfer_start && apb_paddr[1:0] == 2'b00 && apb_paddr[15:12] == 4'h4
      && !rcf_rgs_shadow_locked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      transfer_open_q <= 1'b0;
    end else if (transfer_start || access_done || !apb_psel) begin
      transfer_open_q <= transfer_start;
    end
  end

  // Check bits written out from the mask rows, apart from the encoder, with
  // C0 and C1 inverted.
  always_comb begin
    expected_word = {ECC_CHECK_INVERT, apb_pwdata};
    for (int row = 0; row < ECC_CHECK_W; row++) begin
      for (int column = 0; column < TAG_ENTRY_W; column++) begin
        if (ECC_DATA_MASK[row][column]) begin
          expected_word[TAG_ENTRY_W+row] ^= apb_pwdata[column];
        end
      end
    end
    expected_word ^= inject_mask;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_expected_q <= 1'b0;
      tag_write_q <= 1'b0;
      tag_index_q <= '0;
      tag_word_q <= '0;
      tag_read_issued_q <= 1'b0;
    end else begin
      if (tag_start) begin
        tag_expected_q <= 1'b1;
        tag_write_q <= apb_pwrite;
        tag_index_q <= apb_paddr[TAG_INDEX_W+1:2];
        tag_word_q <= expected_word;
      end else if (rgs_cls_tag_valid || transfer_start) begin
        tag_expected_q <= 1'b0;
      end
      tag_read_issued_q <= rgs_cls_tag_valid && !rgs_cls_tag_write;
    end
  end

  tag_access_from_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
      rgs_cls_tag_valid |-> tag_expected_q && rgs_cls_tag_write == tag_write_q
      && rgs_cls_tag_index == tag_index_q && (!tag_write_q || rgs_cls_tag_word == tag_word_q))
  else $error("tag-table access write %0b index %0d word %h, set up as write %0b index %0d word %h",
              rgs_cls_tag_write, rgs_cls_tag_index, rgs_cls_tag_word, tag_write_q, tag_index_q,
              tag_word_q);

  tag_access_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_expected_q && init_done |-> rgs_cls_tag_valid)
  else $error("tag-table access set up at index %0d not issued with init_done high", tag_index_q);

  tag_write_completes_at_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      rgs_cls_tag_write && apb_psel && apb_penable |-> apb_pready)
  else $error("tag-table write issued without completing");

  tag_read_completes_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      rgs_cls_tag_valid && !rgs_cls_tag_write |-> !apb_pready)
  else $error("tag-table read completed in its issue cycle");

  tag_read_data_in_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_read_issued_q && apb_psel && apb_penable |-> apb_pready)
  else $error("tag-table read not completed in the cycle after its issue");

  tag_waits_for_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_expected_q && !(rgs_cls_tag_valid && rgs_cls_tag_write) |-> !apb_pready)
  else $error("tag-table transfer completed before its access was issued");

  // A table transfer that ends without PSLVERR must have issued its access.
  // After a reset the issue can fall in an access-phase cycle, because the
  // setup phase may have been in reset.
  assign table_address = (apb_paddr[15:12] == 4'h1) || (apb_paddr[15:12] == 4'h4);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_issued_q <= 1'b0;
    end else if (access_done || rgs_cls_tcam_valid || rgs_cls_tag_valid) begin
      table_issued_q <= !access_done;
    end
  end

  // A tag-table write is issued in the cycle it completes.
  table_access_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_done && !apb_pslverr && table_address |-> table_issued_q || rgs_cls_tag_write)
  else $error("table transfer at %h completed without a table access", apb_paddr);

  // TAG-TABLE ECC
  tag_write_only_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rgs_cls_tag_write |-> rgs_cls_tag_valid)
  else $error("tag-table write without valid");

  mask_cleared_by_tag_write :
  assert property (@(posedge clk) disable iff (!rst_n) rgs_cls_tag_write |=> inject_mask == '0)
  else $error("injection mask %h kept after the tag-table write", inject_mask);

  uncorrectable_read_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_done && !apb_pwrite && apb_paddr[15:12] == 4'h4 && cls_rgs_tag_uncorrectable
      |-> apb_pslverr && apb_prdata == '0)
  else $error("uncorrectable tag word at %h read without PSLVERR", apb_paddr);

  ecc_clear_in_access_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      rgs_cls_ecc_clear != '0 |-> access_done && apb_pwrite && apb_paddr == 16'h0060)
  else $error("ECC status clear outside an ECC_STATUS write access phase");

  one_table_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(rgs_cls_tcam_valid && rgs_cls_tag_valid))
  else $error("TCAM and tag-table accesses in one cycle");

  // SHADOW AND ACTIVE BANKS
  // The active bank never changes, and the shadow bank holds still while
  // locked, so no line ever sees its tables move.
  active_bank_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q |-> rgs_all_bank_cfg[rcf_rgs_active_bank] == bank_cfg_q[rcf_rgs_active_bank])
  else $error("active bank tables changed");

  shadow_bank_held_while_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q && locked_q |-> rgs_all_bank_cfg[!rcf_rgs_active_bank] == bank_cfg_q[!rcf_rgs_active_bank])
  else $error("shadow bank tables changed while locked");

  // SCOPE TABLE
  // Only an error-free write to the shadow scope window changes a scope
  // entry, and only the entry it names. A refused write changes nothing.
  assign scope_write = access_done && apb_pwrite && !apb_pslverr && apb_paddr[15:9] == 7'h06;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scope_write_q <= 1'b0;
      scope_write_entry_q <= '0;
    end else begin
      scope_write_q <= scope_write;
      scope_write_entry_q <= apb_paddr[8:4];
    end
  end

  scopes_change_only_by_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q && !scope_write_q |-> rgs_all_bank_cfg[0].scopes == bank_cfg_q[0].scopes
          && rgs_all_bank_cfg[1].scopes == bank_cfg_q[1].scopes)
  else $error("scope table changed without a scope write");

  always_comb begin
    for (int s = 0; s < NUM_SCOPES; s++) begin
      other_scope_changed[s] = scope_write_entry_q != SCOPE_W'(s)
          && rgs_all_bank_cfg[!rcf_rgs_active_bank].scopes[s]
          != bank_cfg_q[!rcf_rgs_active_bank].scopes[s];
    end
  end

  scope_write_touches_one_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q && scope_write_q |-> rgs_all_bank_cfg[rcf_rgs_active_bank].scopes
          == bank_cfg_q[rcf_rgs_active_bank].scopes
          && other_scope_changed == '0)
  else $error("scope write changed another entry or the active bank");

  always_comb begin
    case (apb_paddr[3:2])
      2'd0: scope_field_mask = ScopeRidMask;
      2'd3: scope_field_mask = ScopeCtrlMask;
      default: scope_field_mask = ScopePasidMask;
    endcase
  end

  assign scope_read = access_done && !apb_pwrite && apb_paddr[15:10] == 6'h03;
  assign rule_ctrl_read = access_done && !apb_pwrite && apb_paddr[15:12] == 4'h1
      && apb_paddr[5:2] == 4'd8;

  scope_reserved_bits_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      scope_read |-> (apb_prdata & ~scope_field_mask) == '0)
  else $error("scope register %h reads reserved bits %h", apb_paddr, apb_prdata);

  // RULE_DIR and WIN_DIR
  assign direction_read = access_done && !apb_pwrite
      && ((apb_paddr[15:12] == 4'h1 && apb_paddr[5:2] == 4'd9)
          || (apb_paddr[15:9] == 7'h04 && apb_paddr[4:2] == 3'd5));

  direction_reserved_bits_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      direction_read |-> (apb_prdata & ~DirMask) == '0)
  else $error("direction register at %h reads reserved bits %h", apb_paddr, apb_prdata);

  rule_ctrl_reserved_bits_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      rule_ctrl_read |-> (apb_prdata & ~RuleCtrlMask) == '0)
  else $error("RULE_CTRL at %h reads reserved bits %h", apb_paddr, apb_prdata);

  // SCOPE ERRORS
  scope_error_clear_in_access_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      rgs_cls_scope_error_clear != '0 |-> access_done && apb_pwrite && apb_paddr == AddrScopeError)
  else $error("SCOPE_ERROR clear outside a SCOPE_ERROR write access phase");

  scope_error_clear_written_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_done && apb_pwrite && apb_paddr == AddrScopeError
      |-> rgs_cls_scope_error_clear == apb_pwdata && !apb_pslverr)
  else $error("SCOPE_ERROR write clears %h, wrote %h", rgs_cls_scope_error_clear, apb_pwdata);

  scope_event_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      cls_rgs_scope_count.valid
  ) && (!cls_rgs_scope_count.valid || !$isunknown(
      cls_rgs_scope_count.scope
  )))
  else $error("scope count event is unknown");

  // REGULATOR REGISTERS
  version_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_done && !apb_pwrite && apb_paddr == 16'h0004 |-> apb_prdata == VersionValue)
  else $error("VERSION reads %h", apb_prdata);

  // The status may lag by up to three cycles. Just after reset the older
  // cycles are the reset value, which the status also has.
  assign empty_read = access_done && !apb_pwrite && apb_paddr == 16'h001C;

  regulator_empty_recent :
  assert property (@(posedge clk) disable iff (!rst_n)
      empty_read |-> apb_prdata == cls_rgs_regulator_empty
          || apb_prdata == empty_history_q[1]
          || apb_prdata == empty_history_q[2]
          || apb_prdata == empty_history_q[3])
  else $error("REGULATOR_EMPTY reads %h, older than three cycles", apb_prdata);

  // THROTTLE_COUNT, SCOPE_ERROR_COUNT, READ_HINT_COUNT and HINT_DROPPED
  assign event_count_address = apb_paddr == AddrHintDropped
      || (apb_paddr[1:0] == 2'b00 && apb_paddr[7] == 1'b0
          && (apb_paddr[15:8] == 8'h05 || apb_paddr[15:8] == 8'h06 || apb_paddr[15:8] == 8'h07));

  event_count_clear_in_access_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_count_clear |-> access_done && apb_pwrite && !apb_pslverr
          && apb_paddr == event_count_offset && event_count_address)
  else $error("counter clear outside a write access phase to a clearable counter");

  event_count_write_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_done && apb_pwrite && event_count_address |-> event_count_clear)
  else $error("write to counter %h did not clear it", apb_paddr);

  throttle_event_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      cls_rgs_throttle.valid
  ) && (!cls_rgs_throttle.valid || !$isunknown(
      cls_rgs_throttle.partition
  )))
  else $error("throttle event is unknown");

  // READ HINTS
  // A STATUS read shows HINT_DRAIN as it stands in its access phase.
  assign info_read = access_done && !apb_pwrite && apb_paddr == AddrErrlogInfo;

  hint_drain_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_done && !apb_pwrite && apb_paddr == AddrStatus
      |-> apb_prdata[StatusHintDrainBit] == mm_rgs_hint_drain)
  else $error("STATUS reads HINT_DRAIN %0b, input %0b", apb_prdata[StatusHintDrainBit],
              mm_rgs_hint_drain);

  hint_events_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {mm_rgs_hint_drain, mm_rgs_hint_dropped, mm_rgs_read_hint.valid}
  ) && (!mm_rgs_read_hint.valid || !$isunknown(
      mm_rgs_read_hint.partition
  )))
  else $error("read hint event is unknown");

  // SCOPED only for causes 2, 3 and 10, READ only for causes 1, 2, 3, 9
  // and 10, and SCOPE zero without SCOPED
  errlog_scoped_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      info_read && apb_prdata[23] |-> apb_prdata[27:24] inside {4'd2, 4'd3, 4'd10})
  else $error("ERRLOG_INFO %h has SCOPED with another cause", apb_prdata);

  errlog_scope_without_scoped :
  assert property (@(posedge clk) disable iff (!rst_n)
      info_read && !apb_prdata[23] |-> apb_prdata[22:18] == '0)
  else $error("ERRLOG_INFO %h has a SCOPE without SCOPED", apb_prdata);

  errlog_read_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      info_read && apb_prdata[17] |-> apb_prdata[27:24] inside {4'd1, 4'd2, 4'd3, 4'd9, 4'd10})
  else $error("ERRLOG_INFO %h has READ with another cause", apb_prdata);

  // ERROR LOG STROBES
  pop_in_access_phase :
  assert property (@(posedge clk) disable iff (!rst_n) rgs_evt_pop |-> access_done && apb_pwrite)
  else $error("error log pop outside a write access phase");

  clear_in_access_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      rgs_evt_clear_lost |-> access_done && apb_pwrite)
  else $error("lost clear outside a write access phase");

  // KNOWN OUTPUTS
  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        apb_pready,
        rgs_rcf_commit,
        rgs_cls_tcam_valid,
        rgs_cls_tag_valid,
        rgs_evt_pop,
        rgs_evt_clear_lost,
        rgs_cls_ecc_clear,
        rgs_cls_scope_error_clear,
        irq
      }
  ))
  else $error("register control output is unknown");

  completion_known :
  assert property (@(posedge clk) disable iff (!rst_n) access_done |-> !$isunknown(apb_pslverr))
  else $error("apb_pslverr unknown at completion");

endmodule
