// APB4 register port, control registers and the shadow and active tables.
module bss_regs
  import bss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    // Every write writes the whole register and PPROT is not checked, so these
    // two are never read. They are kept so the APB4 port ends here.
    /* verilator lint_off UNUSEDSIGNAL */
    (* unused *) input logic [3:0] apb_pstrb,
    (* unused *) input logic [2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */

    // RECONFIGURATION
    input  logic                          init_done,
    input  logic                          rcf_rgs_active_bank,
    input  logic                          rcf_rgs_shadow_locked,
    input  logic                          rcf_rgs_commit_done,
    output logic                          rgs_rcf_commit,
    output bank_cfg_t    [ NUM_BANKS-1:0] rgs_all_bank_cfg,
    output tcam_access_t                  rgs_cls_tcam_access,
    input  logic         [APB_DATA_W-1:0] cls_rgs_tcam_rdata,
    output tag_access_t                   rgs_cls_tag_access,
    input  logic         [APB_DATA_W-1:0] cls_rgs_tag_rdata,
    input  logic                          cls_rgs_tag_uncorrectable,

    // TAG-TABLE ECC
    input ecc_event_t cls_rgs_ecc,
    input ecc_status_t cls_rgs_ecc_status,
    output logic [1:0] rgs_cls_ecc_clear,  // [0] CORRECTED, [1] UNCORRECTABLE

    // SCOPES
    input  logic         [NUM_SCOPES-1:0] cls_rgs_scope_error,
    output logic         [NUM_SCOPES-1:0] rgs_cls_scope_error_clear,
    input  scope_event_t                  cls_rgs_scope_count,

    // READ HINTS
    input logic        mm_rgs_hint_drain,
    input logic        mm_rgs_hint_dropped,
    input part_event_t mm_rgs_read_hint,

    // COUNTER EVENTS
    input part_event_t [NUM_SLICES-1:0]            trk_rgs_stash,
    input part_event_t [NUM_SLICES-1:0]            trk_rgs_nack_fallback,
    input part_event_t                             trk_rgs_redirect_fallback,
    input part_event_t                             cls_rgs_fallback,
    input part_event_t                             cls_rgs_throttle,
    input logic        [ NUM_BANKS-1:0][INDEX_W:0] trk_rgs_inflight_count,

    // REGULATORS
    input logic [NUM_PARTITIONS-1:0] cls_rgs_regulator_empty,

    // ERROR LOG
    output logic                                    rgs_evt_pop,
    output logic                                    rgs_evt_clear_lost,
    input  err_event_t                              evt_rgs_head,
    input  logic       [$clog2(ERRLOG_DEPTH+1)-1:0] evt_rgs_level,
    input  logic       [                      15:0] evt_rgs_lost,

    output logic irq
);

  // UNIT RESET
  logic rst_unit_n;

  bss_reset_stage u_reset_stage (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_unit_n(rst_unit_n)
  );

  // CONTROL REGISTER WORDS (address bits [6:2] below 0x80)
  localparam int WordW = 5;
  localparam logic [WordW-1:0] WordId = 5'h00;
  localparam logic [WordW-1:0] WordVersion = 5'h01;
  localparam logic [WordW-1:0] WordStatus = 5'h02;
  localparam logic [WordW-1:0] WordCommit = 5'h03;
  localparam logic [WordW-1:0] WordIrqStatus = 5'h04;
  localparam logic [WordW-1:0] WordIrqEnable = 5'h05;
  localparam logic [WordW-1:0] WordOldInflight = 5'h06;
  localparam logic [WordW-1:0] WordRegulatorEmpty = 5'h07;
  localparam logic [WordW-1:0] WordErrlogStatus = 5'h08;
  localparam logic [WordW-1:0] WordErrlogInfo = 5'h09;
  localparam logic [WordW-1:0] WordErrlogAddrLo = 5'h0A;
  localparam logic [WordW-1:0] WordErrlogAddrHi = 5'h0B;
  localparam logic [WordW-1:0] WordErrlogPop = 5'h0C;
  localparam logic [WordW-1:0] WordErrlogTag = 5'h0D;
  localparam logic [WordW-1:0] WordScopeError = 5'h0E;
  localparam logic [WordW-1:0] WordEccStatus = 5'h18;
  localparam logic [WordW-1:0] WordEccCorrected = 5'h19;
  localparam logic [WordW-1:0] WordEccUncorrectable = 5'h1A;
  localparam logic [WordW-1:0] WordEccInjectLo = 5'h1C;
  localparam logic [WordW-1:0] WordEccInjectHi = 5'h1D;
  localparam logic [WordW-1:0] WordHintDropped = 5'h1E;

  localparam logic [APB_DATA_W-1:0] IdValue = 32'h4253_5355;  // "BSSU"
  localparam logic [APB_DATA_W-1:0] VersionValue = 32'h0001_0500;

  // FIELDS
  localparam int StatusHintDrainBit = 3;
  localparam int IrqErrlogBit = 0;
  localparam int IrqCommitDoneBit = 1;
  localparam int IrqEccCorrectedBit = 2;
  localparam int IrqEccUncorrectableBit = 3;
  localparam int NumIrqs = 4;
  localparam int LevelW = $clog2(ERRLOG_DEPTH + 1);
  localparam int LostLsb = 16;
  localparam int InfoValidBit = 31;
  localparam int InfoCauseLsb = 24;
  localparam int InfoScopedBit = 23;
  localparam int InfoScopeLsb = 18;
  localparam int InfoReadBit = 17;
  localparam int InfoPortBit = 16;
  localparam int AddrHighW = LINE_ADDR_W - APB_DATA_W;
  localparam int TagBankBit = 16;
  localparam int EccCorrIndexLsb = 4;
  localparam int EccCorrBankBit = 15;
  localparam int EccUncIndexLsb = 20;
  localparam int EccUncBankBit = 31;
  localparam int InjectHighW = TAG_WORD_W - APB_DATA_W;
  localparam logic [3:0] TcamCtrlWord = 4'd8;
  localparam logic [3:0] TcamDirWord = 4'd9;
  localparam logic [2:0] WindowLastWord = 3'd5;

  // Reserved bits of the TCAM words, cleared on read
  localparam logic [APB_DATA_W-1:0] TcamHighWordMask = 32'h0000_FFFF;
  localparam logic [APB_DATA_W-1:0] TcamCtrlMask = 32'h81F3_03FF;
  localparam logic [APB_DATA_W-1:0] TcamDirMask = 32'h0000_0003;

  typedef enum logic [2:0] {
    REGION_NONE,
    REGION_CONTROL,
    REGION_SHADOW,
    REGION_ACTIVE,
    REGION_COUNTER,
    REGION_TCAM,
    REGION_TAG
  } region_e;

  typedef enum logic [3:0] {
    TARGET_NONE,
    TARGET_COMMIT,
    TARGET_IRQ_STATUS,
    TARGET_IRQ_ENABLE,
    TARGET_ERRLOG_STATUS,
    TARGET_ERRLOG_POP,
    TARGET_BANK,
    TARGET_ECC_STATUS,
    TARGET_ECC_CORRECTED,
    TARGET_ECC_UNCORRECTABLE,
    TARGET_ECC_INJECT_LO,
    TARGET_ECC_INJECT_HI,
    TARGET_EVENT_COUNT,
    TARGET_SCOPE_ERROR
  } target_e;

  // Where the access phase takes PRDATA from
  typedef enum logic [2:0] {
    READ_ZERO,
    READ_CONTROL,
    READ_BANK,
    READ_COUNTER,
    READ_EVENT_COUNT,
    READ_TCAM,
    READ_TAG
  } read_source_e;

  // Setup decode
  logic capture;
  logic complete;
  logic transfer_end;
  region_e region;
  logic [WordW-1:0] control_word;
  logic control_mapped;
  logic tcam_address;
  logic tag_address;
  logic locked_error;
  logic commit_error;
  logic setup_error;
  target_e setup_target;
  read_source_e setup_read_source;
  logic [APB_DATA_W-1:0] setup_table_mask;
  logic [APB_DATA_W-1:0] control_rdata;
  logic active_read;
  logic tag_capture;
  logic [TAG_WORD_W-1:0] encoded_word;

  // Banks and counters
  logic [APB_ADDR_W-1:0] bank_read_offset;
  logic [NUM_BANKS-1:0][APB_DATA_W-1:0] bank_read_data;
  logic [NUM_BANKS-1:0] bank_write_valid;
  logic [APB_DATA_W-1:0] counter_read_data;
  logic [APB_DATA_W-1:0] event_count_read_data;
  logic event_count_clear;
  logic [APB_DATA_W-1:0] hint_dropped_count;
  logic shadow_bank;
  logic [NUM_PARTITIONS-1:0] regulator_empty_q;

  // Transfer state
  logic busy_q;
  logic error_q;
  target_e target_q;
  read_source_e read_source_q;
  logic [APB_DATA_W-1:0] table_mask_q;
  logic [APB_DATA_W-1:0] control_rdata_q;
  logic bank_select_q;
  logic [APB_DATA_W-1:0] counter_rdata_q;
  logic [APB_ADDR_W-1:0] offset_q;
  logic hint_drain_read_q;
  logic tag_pending_q;
  logic tag_write_q;
  logic [TAG_INDEX_W-1:0] tag_index_q;
  logic [TAG_WORD_W-1:0] tag_word_q;
  logic tag_issue;
  logic tag_wait;

  // Tag-table ECC
  logic [TAG_WORD_W-1:0] inject_q;
  logic [APB_DATA_W-1:0] ecc_corrected_count;
  logic [APB_DATA_W-1:0] ecc_uncorrectable_count;
  logic ecc_corrected_clear;
  logic ecc_uncorrectable_clear;

  // Interrupts
  logic commit_done_q;
  logic [NumIrqs-1:0] irq_enable_q;
  logic [NumIrqs-1:0] irq_status;
  logic irq_q;

  // TRANSFER PHASES
  // A transfer is taken on its first cycle with PSEL high, normally the setup
  // phase. One that was already in its access phase when reset ended is taken
  // there instead and answered a cycle later, so it cannot hang.
  assign capture = apb_psel && !busy_q;
  assign transfer_end = busy_q && apb_psel && apb_penable && !tag_wait;

  // Register actions leave out the tag-table wait, which depends on init_done
  // in the same cycle. Only a TAG_ENTRY transfer waits, and it has no action,
  // because a new transfer drops any tag-table access still pending.
  assign complete = busy_q && apb_psel && apb_penable && !tag_pending_q;
  assign shadow_bank = !rcf_rgs_active_bank;

  // ADDRESS DECODE
  assign control_word = apb_paddr[6:2];

  always_comb begin
    control_mapped = 1'b0;
    case (control_word)
      WordId, WordVersion, WordStatus, WordCommit, WordIrqStatus, WordIrqEnable,
      WordOldInflight, WordRegulatorEmpty, WordErrlogStatus, WordErrlogInfo, WordErrlogAddrLo,
      WordErrlogAddrHi, WordErrlogPop, WordErrlogTag, WordScopeError, WordEccStatus,
      WordEccCorrected, WordEccUncorrectable, WordEccInjectLo, WordEccInjectHi, WordHintDropped:
      control_mapped = 1'b1;
      default: control_mapped = 1'b0;
    endcase
  end

  // The table windows are decoded on their own as well, so the table access
  // outputs do not wait for the region's priority chain.
  assign tcam_address = (apb_paddr[1:0] == 2'b00) && (apb_paddr[15:12] == 4'h1)
      && (apb_paddr[5:2] <= TcamDirWord);
  assign tag_address = (apb_paddr[1:0] == 2'b00) && (apb_paddr[15:12] == 4'h4);

  // Control registers sit at 0x00 to 0x3F and 0x60 to 0x7F, around the
  // mode and cluster map registers at 0x40 to 0x5F.
  always_comb begin
    region = REGION_NONE;
    if (apb_paddr[1:0] == 2'b00) begin
      if (apb_paddr[15:6] == '0 || (apb_paddr[15:6] == 10'h001 && apb_paddr[5])) begin
        region = control_mapped ? REGION_CONTROL : REGION_NONE;
      end else if (apb_paddr[15:6] == 10'h001) begin
        // 0x40 to 0x4C shadow, 0x50 to 0x5C active
        region = apb_paddr[4] ? REGION_ACTIVE : REGION_SHADOW;
      end else if (apb_paddr[15:8] == 8'h01) begin
        region = REGION_SHADOW;
      end else if (apb_paddr[15:8] == 8'h02) begin
        region = REGION_ACTIVE;
      end else if (apb_paddr[15:8] == 8'h03) begin
        // 0x300 regulators, 0x380 their active copies
        region = apb_paddr[7] ? REGION_ACTIVE : REGION_SHADOW;
      end else if (apb_paddr[15:8] == 8'h04 || apb_paddr[15:7] == 9'h00A
                   || apb_paddr[15:7] == 9'h00C || apb_paddr[15:7] == 9'h00E) begin
        region = REGION_COUNTER;
      end else if (apb_paddr[15:9] == 7'h04) begin
        region = (apb_paddr[4:2] <= WindowLastWord) ? REGION_SHADOW : REGION_NONE;
      end else if (apb_paddr[15:10] == 6'h03) begin
        // 0xC00 scopes, 0xE00 their active copies
        region = apb_paddr[9] ? REGION_ACTIVE : REGION_SHADOW;
      end else if (tcam_address) begin
        region = REGION_TCAM;
      end else if (tag_address) begin
        region = REGION_TAG;
      end
    end
  end

  // ERRORS AND TARGET
  // The lock is sampled once, in the setup phase, and the decision holds for
  // the whole transfer.
  assign locked_error = rcf_rgs_shadow_locked
      && (region == REGION_SHADOW || region == REGION_TCAM || region == REGION_TAG);
  assign commit_error = apb_pwrite && region == REGION_CONTROL && control_word == WordCommit
      && (rcf_rgs_shadow_locked || !init_done);
  assign setup_error = (region == REGION_NONE) || locked_error || commit_error;

  always_comb begin
    setup_target = TARGET_NONE;
    if (apb_pwrite && !setup_error) begin
      if (region == REGION_SHADOW) begin
        setup_target = TARGET_BANK;
      end else if (region == REGION_COUNTER && apb_paddr[9:8] != 2'b00) begin
        setup_target = TARGET_EVENT_COUNT;
      end else if (region == REGION_CONTROL) begin
        case (control_word)
          WordCommit: setup_target = TARGET_COMMIT;
          WordIrqStatus: setup_target = TARGET_IRQ_STATUS;
          WordIrqEnable: setup_target = TARGET_IRQ_ENABLE;
          WordErrlogStatus: setup_target = TARGET_ERRLOG_STATUS;
          WordErrlogPop: setup_target = TARGET_ERRLOG_POP;
          WordScopeError: setup_target = TARGET_SCOPE_ERROR;
          WordEccStatus: setup_target = TARGET_ECC_STATUS;
          WordEccCorrected: setup_target = TARGET_ECC_CORRECTED;
          WordEccUncorrectable: setup_target = TARGET_ECC_UNCORRECTABLE;
          WordEccInjectLo: setup_target = TARGET_ECC_INJECT_LO;
          WordEccInjectHi: setup_target = TARGET_ECC_INJECT_HI;
          WordHintDropped: setup_target = TARGET_EVENT_COUNT;
          default: setup_target = TARGET_NONE;
        endcase
      end
    end
  end

  // TABLE ACCESSES
  always_comb begin
    rgs_cls_tcam_access = '0;
    if (capture && tcam_address && !rcf_rgs_shadow_locked) begin
      rgs_cls_tcam_access.valid = 1'b1;
      rgs_cls_tcam_access.write = apb_pwrite;
      rgs_cls_tcam_access.rule  = apb_paddr[11:6];
      rgs_cls_tcam_access.word  = apb_paddr[5:2];
      rgs_cls_tcam_access.wdata = apb_pwdata;
    end
  end

  // A tag-table access is registered in the setup cycle, with the codeword
  // of a write formed ahead of the register, so no APB input reaches a macro
  // pin in the cycle it is sampled.
  assign tag_capture = capture && tag_address && !rcf_rgs_shadow_locked;

  bss_ecc_encode u_encode (
      .entry(apb_pwdata),
      .word (encoded_word)
  );

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      tag_pending_q <= 1'b0;
    end else if (capture || tag_issue) begin
      tag_pending_q <= tag_capture;
    end
  end

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      tag_write_q <= 1'b0;
      tag_index_q <= '0;
    end else if (tag_capture) begin
      tag_write_q <= apb_pwrite;
      tag_index_q <= apb_paddr[TAG_INDEX_W+1:2];
    end
  end

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      tag_word_q <= '0;
    end else if (tag_capture && apb_pwrite) begin
      tag_word_q <= encoded_word ^ inject_q;
    end
  end

  assign tag_issue = tag_pending_q && init_done;

  always_comb begin
    rgs_cls_tag_access.valid = tag_issue;
    rgs_cls_tag_access.write = tag_issue && tag_write_q;
    rgs_cls_tag_access.index = tag_index_q;
    rgs_cls_tag_access.word  = tag_word_q;
  end

  // A write completes in its issue cycle, a read in the cycle after, when
  // its data arrives.
  assign tag_wait = tag_pending_q && !(init_done && tag_write_q);

  always_comb begin
    setup_table_mask = '1;
    if (apb_paddr[5:2] == TcamCtrlWord) begin
      setup_table_mask = TcamCtrlMask;
    end else if (apb_paddr[5:2] == TcamDirWord) begin
      setup_table_mask = TcamDirMask;
    end else if (apb_paddr[3:2] == 2'b11) begin
      setup_table_mask = TcamHighWordMask;
    end
  end

  // READ SOURCE
  always_comb begin
    setup_read_source = READ_ZERO;
    if (!apb_pwrite && !setup_error) begin
      case (region)
        REGION_CONTROL: setup_read_source = READ_CONTROL;
        REGION_SHADOW, REGION_ACTIVE: setup_read_source = READ_BANK;
        REGION_COUNTER: begin
          setup_read_source = (apb_paddr[9:8] != 2'b00) ? READ_EVENT_COUNT : READ_COUNTER;
        end
        REGION_TCAM: setup_read_source = READ_TCAM;
        REGION_TAG: setup_read_source = READ_TAG;
        default: setup_read_source = READ_ZERO;
      endcase
    end
  end

  // BANKS
  // Active registers read the active bank through the shadow address. The
  // remap and the bank choice use their own short decode rather than the
  // region. Addresses outside the active ranges are remapped harmlessly,
  // because their bank data is never returned.
  assign active_read = (apb_paddr[15:8] == 8'h02)
      || (apb_paddr[15:8] == 8'h03 && apb_paddr[7])
      || (apb_paddr[15:6] == 10'h001 && apb_paddr[5:4] == 2'b01)
      || (apb_paddr[15:9] == 7'h07);

  always_comb begin
    bank_read_offset = apb_paddr;
    if (apb_paddr[15:8] == 8'h02) begin
      bank_read_offset[15:8] = 8'h01;
    end else if (apb_paddr[15:8] == 8'h03) begin
      bank_read_offset[7] = 1'b0;
    end else if (apb_paddr[15:6] == 10'h001) begin
      bank_read_offset[4] = 1'b0;
    end else if (apb_paddr[15:9] == 7'h07) begin
      bank_read_offset[9] = 1'b0;
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    localparam logic Bank = 1'(b);
    assign bank_write_valid[b] = complete && target_q == TARGET_BANK && shadow_bank == Bank;

    bss_regs_bank u_bank (
        .clk         (clk),
        .rst_n       (rst_unit_n),
        .write_valid (bank_write_valid[b]),
        .write_offset(offset_q),
        .write_data  (apb_pwdata),
        .read_capture(capture),
        .read_offset (bank_read_offset),
        .read_data   (bank_read_data[b]),
        .bank_cfg    (rgs_all_bank_cfg[b])
    );
  end

  // COUNTERS
  bss_regs_counters u_counters (
      .clk                      (clk),
      .rst_n                    (rst_unit_n),
      .trk_rgs_stash            (trk_rgs_stash),
      .trk_rgs_nack_fallback    (trk_rgs_nack_fallback),
      .trk_rgs_redirect_fallback(trk_rgs_redirect_fallback),
      .cls_rgs_fallback         (cls_rgs_fallback),
      .read_fallback            (apb_paddr[7]),
      .read_partition           (apb_paddr[6:2]),
      .read_data                (counter_read_data)
  );

  // THROTTLE, SCOPE ERROR AND READ HINT COUNTS, HINT_DROPPED
  assign event_count_clear = complete && target_q == TARGET_EVENT_COUNT;

  bss_regs_event_counts u_event_counts (
      .clk                (clk),
      .rst_n              (rst_unit_n),
      .cls_rgs_throttle   (cls_rgs_throttle),
      .cls_rgs_scope_count(cls_rgs_scope_count),
      .mm_rgs_read_hint   (mm_rgs_read_hint),
      .mm_rgs_hint_dropped(mm_rgs_hint_dropped),
      .clear_valid        (event_count_clear),
      .clear_group        (offset_q[9:8]),
      .clear_index        (offset_q[6:2]),
      .read_capture       (capture),
      .read_group         (apb_paddr[9:8]),
      .read_index         (apb_paddr[6:2]),
      .read_data          (event_count_read_data),
      .hint_dropped_count (hint_dropped_count)
  );

  // REGULATOR STATUS
  // Registered once more on its way in from classify. With the sample taken
  // in the setup cycle the read is at most three cycles old, as allowed.
  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      regulator_empty_q <= '0;
    end else begin
      regulator_empty_q <= cls_rgs_regulator_empty;
    end
  end

  // ECC COUNTERS
  assign ecc_corrected_clear = complete && target_q == TARGET_ECC_CORRECTED;
  assign ecc_uncorrectable_clear = complete && target_q == TARGET_ECC_UNCORRECTABLE;

  bss_sat_counter #(
      .WIDTH(APB_DATA_W)
  ) u_ecc_corrected (
      .clk        (clk),
      .rst_n      (rst_unit_n),
      .count_valid(cls_rgs_ecc.corrected),
      .clear      (ecc_corrected_clear),
      .count      (ecc_corrected_count)
  );

  bss_sat_counter #(
      .WIDTH(APB_DATA_W)
  ) u_ecc_uncorrectable (
      .clk        (clk),
      .rst_n      (rst_unit_n),
      .count_valid(cls_rgs_ecc.uncorrectable),
      .clear      (ecc_uncorrectable_clear),
      .count      (ecc_uncorrectable_count)
  );

  // W1C PULSES
  assign rgs_cls_ecc_clear = (complete && target_q == TARGET_ECC_STATUS) ? apb_pwdata[1:0] : '0;
  assign rgs_cls_scope_error_clear = (complete && target_q == TARGET_SCOPE_ERROR) ? apb_pwdata : '0;

  // INJECTION MASK
  // The mask clears when the tag-table write that carries it is issued. A
  // write refused by the lock is never registered, so the mask stays pending.
  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      inject_q <= '0;
    end else if (complete && target_q == TARGET_ECC_INJECT_LO) begin
      inject_q[APB_DATA_W-1:0] <= apb_pwdata;
    end else if (complete && target_q == TARGET_ECC_INJECT_HI) begin
      inject_q[TAG_WORD_W-1:APB_DATA_W] <= apb_pwdata[InjectHighW-1:0];
    end else if (rgs_cls_tag_access.write) begin
      inject_q <= '0;
    end
  end

  // READ DATA
  assign irq_status[IrqErrlogBit] = (evt_rgs_level != '0);
  assign irq_status[IrqCommitDoneBit] = commit_done_q;
  assign irq_status[IrqEccCorrectedBit] = cls_rgs_ecc_status.corrected;
  assign irq_status[IrqEccUncorrectableBit] = cls_rgs_ecc_status.uncorrectable;

  always_comb begin
    control_rdata = '0;
    case (control_word)
      WordId: control_rdata = IdValue;
      WordVersion: control_rdata = VersionValue;
      WordStatus: control_rdata[2:0] = {rcf_rgs_shadow_locked, rcf_rgs_active_bank, init_done};
      WordIrqStatus: control_rdata[NumIrqs-1:0] = irq_status;
      WordIrqEnable: control_rdata[NumIrqs-1:0] = irq_enable_q;
      WordOldInflight: begin
        if (rcf_rgs_shadow_locked) begin
          control_rdata[INDEX_W:0] = trk_rgs_inflight_count[!rcf_rgs_active_bank];
        end
      end
      WordRegulatorEmpty: control_rdata = regulator_empty_q;
      WordErrlogStatus: begin
        control_rdata[LevelW-1:0]  = evt_rgs_level;
        control_rdata[LostLsb+:16] = evt_rgs_lost;
      end
      WordErrlogInfo: begin
        control_rdata[InfoValidBit] = evt_rgs_head.valid;
        control_rdata[InfoCauseLsb+:4] = evt_rgs_head.cause;
        if (evt_rgs_head.scoped && evt_rgs_head.cause inside {ERR_SIDEBAND_NO_TPH,
            ERR_RESERVED_ACTION, ERR_SIDEBAND_SCOPE_RANGE}) begin
          control_rdata[InfoScopedBit] = 1'b1;
          control_rdata[InfoScopeLsb+:SCOPE_W] = evt_rgs_head.scope;
        end
        control_rdata[InfoReadBit] = evt_rgs_head.read && evt_rgs_head.cause inside {
            ERR_SIDEBAND_ST_RANGE, ERR_SIDEBAND_NO_TPH, ERR_RESERVED_ACTION,
            ERR_TAG_ECC_UNCORRECTABLE, ERR_SIDEBAND_SCOPE_RANGE};
        control_rdata[InfoPortBit+:PORT_W] = evt_rgs_head.port;
        control_rdata[15:0] = evt_rgs_head.source;
      end
      WordErrlogAddrLo: control_rdata = evt_rgs_head.line_addr[APB_DATA_W-1:0];
      WordErrlogAddrHi:
      control_rdata[AddrHighW-1:0] = evt_rgs_head.line_addr[LINE_ADDR_W-1:APB_DATA_W];
      WordErrlogTag: begin
        if (evt_rgs_head.cause == ERR_TAG_ECC_UNCORRECTABLE) begin
          control_rdata[TAG_INDEX_W-1:0] = evt_rgs_head.tag.index;
          control_rdata[TagBankBit] = evt_rgs_head.tag.bank;
        end
      end
      WordScopeError: control_rdata = cls_rgs_scope_error;
      WordEccStatus: begin
        control_rdata[0] = cls_rgs_ecc_status.corrected;
        control_rdata[1] = cls_rgs_ecc_status.uncorrectable;
        control_rdata[EccCorrIndexLsb+:TAG_INDEX_W] = cls_rgs_ecc_status.corrected_tag.index;
        control_rdata[EccCorrBankBit] = cls_rgs_ecc_status.corrected_tag.bank;
        control_rdata[EccUncIndexLsb+:TAG_INDEX_W] = cls_rgs_ecc_status.uncorrectable_tag.index;
        control_rdata[EccUncBankBit] = cls_rgs_ecc_status.uncorrectable_tag.bank;
      end
      WordEccCorrected: control_rdata = ecc_corrected_count;
      WordEccUncorrectable: control_rdata = ecc_uncorrectable_count;
      WordEccInjectLo: control_rdata = inject_q[APB_DATA_W-1:0];
      WordEccInjectHi: control_rdata[InjectHighW-1:0] = inject_q[TAG_WORD_W-1:APB_DATA_W];
      WordHintDropped: control_rdata = hint_dropped_count;
      default: control_rdata = '0;
    endcase
  end

  // TRANSFER STATE
  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      busy_q <= 1'b0;
    end else if (capture || transfer_end || !apb_psel) begin
      busy_q <= capture;
    end
  end

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      error_q <= 1'b0;
      target_q <= TARGET_NONE;
      read_source_q <= READ_ZERO;
      table_mask_q <= '0;
      offset_q <= '0;
    end else if (capture) begin
      error_q <= setup_error;
      target_q <= setup_target;
      read_source_q <= setup_read_source;
      table_mask_q <= setup_table_mask;
      offset_q <= apb_paddr;
    end
  end

  // Control and counter data are sampled in the setup cycle. The banks
  // register their decoded read select instead and give the data in the
  // access phase, which reads the same values because only this port writes
  // them and the active bank can only flip at the end of an access phase.
  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      control_rdata_q   <= '0;
      bank_select_q     <= 1'b0;
      counter_rdata_q   <= '0;
      hint_drain_read_q <= 1'b0;
    end else if (capture) begin
      control_rdata_q   <= control_rdata;
      bank_select_q     <= active_read ? rcf_rgs_active_bank : shadow_bank;
      counter_rdata_q   <= counter_read_data;
      hint_drain_read_q <= !apb_pwrite && region == REGION_CONTROL && control_word == WordStatus;
    end
  end

  // APB OUTPUTS
  // HINT_DRAIN is taken in the access phase rather than the setup cycle,
  // because a STATUS read must show it as it stood at the start of that phase.
  always_comb begin
    case (read_source_q)
      READ_CONTROL: begin
        apb_prdata = control_rdata_q;
        apb_prdata[StatusHintDrainBit] |= hint_drain_read_q && mm_rgs_hint_drain;
      end
      READ_BANK: apb_prdata = bank_read_data[bank_select_q];
      READ_COUNTER: apb_prdata = counter_rdata_q;
      READ_EVENT_COUNT: apb_prdata = event_count_read_data;
      READ_TCAM: apb_prdata = cls_rgs_tcam_rdata & table_mask_q;
      READ_TAG: apb_prdata = cls_rgs_tag_uncorrectable ? '0 : cls_rgs_tag_rdata;
      default: apb_prdata = '0;
    endcase
  end

  assign apb_pready = busy_q && !tag_wait;

  // An uncorrectable tag word is known only in the access phase, when the
  // read data arrives.
  assign apb_pslverr = error_q
      || (read_source_q == READ_TAG && apb_pready && cls_rgs_tag_uncorrectable);

  // ACCESS-PHASE ACTIONS
  assign rgs_rcf_commit = complete && target_q == TARGET_COMMIT && apb_pwdata[0];
  assign rgs_evt_pop = complete && target_q == TARGET_ERRLOG_POP;
  assign rgs_evt_clear_lost = complete && target_q == TARGET_ERRLOG_STATUS;

  // INTERRUPTS
  // A commit-done event in the cycle of a clearing write keeps the bit set.
  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      commit_done_q <= 1'b0;
    end else if (rcf_rgs_commit_done
                 || (complete && target_q == TARGET_IRQ_STATUS && apb_pwdata[IrqCommitDoneBit])) begin
      commit_done_q <= rcf_rgs_commit_done;
    end
  end

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      irq_enable_q <= '0;
    end else if (complete && target_q == TARGET_IRQ_ENABLE) begin
      irq_enable_q <= apb_pwdata[NumIrqs-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status & irq_enable_q);
    end
  end

  assign irq = irq_q;

endmodule
