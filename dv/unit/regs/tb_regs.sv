// Registers, rule TCAM, event log and reconfiguration against a register-map model.
module tb_regs;
  import bss_pkg::*;

  localparam int MaxCycles = 200000;
  localparam int SweepCycles = 40;
  localparam int RandomTransfers = 4000;
  localparam int CounterCycles = 2000;
  localparam int QuietCycles = 5;
  localparam int CounterLatency = 8;  // a counter shows an event within 8 cycles
  localparam int EmptyHistory = 4;  // REGULATOR_EMPTY may show cycles a-3 to a
  localparam int LevelW = $clog2(ERRLOG_DEPTH + 1);
  localparam int NumControl = 21;  // registers below 0x80, mode, cluster map and period aside
  localparam int NumBankWords = 4;  // MODE, CLUSTER_MAP_LO, CLUSTER_MAP_HI, REFILL_PERIOD
  localparam int NumPartitionWords = 10;  // mapped addresses of each partition
  localparam int NumWindowWords = 6;  // BASE_LO, BASE_HI, LIMIT_LO, LIMIT_HI, CTRL, DIR
  localparam int NumRuleWords = 10;  // VALUE0..3, MASK0..3, CTRL, DIR
  localparam int NumScopeWords = 4;  // SCOPE_RID, SCOPE_PASID, SCOPE_PASID_MASK, SCOPE_CTRL
  localparam int NumScopeAddresses = 2 * NumScopeWords + 1;  // shadow, active and the counter
  localparam logic [31:0] VersionValue = 32'h0001_0500;
  localparam logic [31:0] DirMask = 32'h0000_0003;
  localparam logic [31:0] ModeMask = 32'h0001_1F13;
  localparam logic [31:0] RuleCtrlMask = 32'h81F3_03FF;
  localparam logic [31:0] ScopeCtrlMask = 32'hB7FF_03FF;
  localparam logic [31:0] PasidMask = 32'h000F_FFFF;
  localparam logic [31:0] RegulatorMask = 32'h8FFF_0FFF;

  // C0 and C1 are stored inverted, so the reset entry is stored as 0x03_0000_0000
  localparam logic [ECC_CHECK_W-1:0] CheckInvert = 7'h03;
  localparam logic [TAG_WORD_W-1:0] ResetWord = 39'h03_0000_0000;

  // Check bit masks of the (39,32) code, C0 first
  localparam logic [31:0] CheckMasks[ECC_CHECK_W] = '{
      32'h00001FFF,
      32'h007FE00F,
      32'h1F81E0F0,
      32'h638E2311,
      32'hACB24D22,
      32'hD5549644,
      32'hFA691888
  };

  // Holes of the map next to mapped registers
  localparam int HoleAddresses[19] = '{
      'h003C,
      'h007C,
      'h0780,
      'h07FC,
      'h1028,
      'h0302,
      'h0580,
      'h05FC,
      'h0680,
      'h06FC,
      'h0BFC,
      'h0818,
      'h081C,
      'h1034,
      'h103C,
      'h2000,
      'h5000,
      'h4001,
      'h006C
  };

  // Shadow registers written by abandoned transfers: MODE, PART_WAYS[11],
  // WIN_BASE_LO[2], SCOPE_RID[4] and REGULATOR[7]
  localparam int AbandonAddresses[5] = '{'h0040, 'h0158, 'h0840, 'h0C40, 'h031C};

  // CLOCK, RESET AND WATCHDOG
  logic clk;
  logic rst_n;
  int   passed;
  int   failed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Every unit, and classify in the top, leaves reset on the edge after
  // rst_n rises, from a reset flop of its own. The monitor and the classify
  // stand-ins follow this copy of it.
  logic rst_unit_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rst_unit_n <= 1'b0;
    else rst_unit_n <= 1'b1;
  end

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $fatal(1, "watchdog: no result after %0d cycles", MaxCycles);
  end

  function automatic void check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("%s", message);
    end
  endfunction

  // DESIGN
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  logic init_done;
  logic rcf_all_active_bank;
  logic rcf_all_shadow_locked;
  logic rcf_trk_commit;
  logic [NUM_PARTITIONS-1:0] rcf_all_shrink;
  logic rcf_rgs_commit_done;
  logic rgs_rcf_commit;
  bank_cfg_t [NUM_BANKS-1:0] rgs_all_bank_cfg;
  tcam_access_t rgs_cls_tcam_access;
  logic [APB_DATA_W-1:0] cls_rgs_tcam_rdata;
  tag_access_t rgs_cls_tag_access;
  logic [APB_DATA_W-1:0] cls_rgs_tag_rdata;
  logic cls_rgs_tag_uncorrectable;
  ecc_event_t cls_rgs_ecc;
  ecc_status_t cls_rgs_ecc_status;
  logic [1:0] rgs_cls_ecc_clear;
  logic [NUM_SCOPES-1:0] cls_rgs_scope_error;
  logic [NUM_SCOPES-1:0] rgs_cls_scope_error_clear;
  logic [NUM_SCOPES-1:0] scope_error_set;  // stimulus to the SCOPE_ERROR stand-in
  scope_event_t cls_rgs_scope_count;
  logic mm_rgs_hint_drain;
  logic mm_rgs_hint_dropped;
  part_event_t mm_rgs_read_hint;
  tag_ref_t lookup_tag;  // bank and index of the lookup events in cls_rgs_ecc
  part_event_t [NUM_SLICES-1:0] trk_rgs_stash;
  part_event_t [NUM_SLICES-1:0] trk_rgs_nack_fallback;
  part_event_t trk_rgs_redirect_fallback;
  part_event_t cls_rgs_fallback;
  part_event_t cls_rgs_throttle;
  logic [NUM_PARTITIONS-1:0] cls_rgs_regulator_empty;
  logic [NUM_BANKS-1:0][INDEX_W:0] inflight_count;
  err_event_t [NUM_ERR_SOURCES-1:0] all_evt_error;
  logic rgs_evt_pop;
  logic rgs_evt_clear_lost;
  err_event_t evt_rgs_head;
  logic [LevelW-1:0] evt_rgs_level;
  logic [15:0] evt_rgs_lost;

  bss_reconfig u_reconfig (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rgs_rcf_commit        (rgs_rcf_commit),
      .rgs_rcf_bank_cfg      (rgs_all_bank_cfg),
      .trk_rcf_inflight_count(inflight_count),
      .cls_rcf_read_inflight ('0),
      .rcf_all_active_bank   (rcf_all_active_bank),
      .rcf_all_shadow_locked (rcf_all_shadow_locked),
      .rcf_trk_commit        (rcf_trk_commit),
      .rcf_all_shrink        (rcf_all_shrink),
      .rcf_rgs_commit_done   (rcf_rgs_commit_done)
  );

  bss_event_log u_event_log (
      .clk               (clk),
      .rst_n             (rst_n),
      .all_evt_error     (all_evt_error),
      .rgs_evt_pop       (rgs_evt_pop),
      .rgs_evt_clear_lost(rgs_evt_clear_lost),
      .evt_rgs_head      (evt_rgs_head),
      .evt_rgs_level     (evt_rgs_level),
      .evt_rgs_lost      (evt_rgs_lost)
  );

  bss_regs u_regs (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .apb_psel                 (apb_psel),
      .apb_penable              (apb_penable),
      .apb_pwrite               (apb_pwrite),
      .apb_paddr                (apb_paddr),
      .apb_pwdata               (apb_pwdata),
      .apb_pstrb                (apb_pstrb),
      .apb_pprot                (apb_pprot),
      .apb_prdata               (apb_prdata),
      .apb_pready               (apb_pready),
      .apb_pslverr              (apb_pslverr),
      .init_done                (init_done),
      .rcf_rgs_active_bank      (rcf_all_active_bank),
      .rcf_rgs_shadow_locked    (rcf_all_shadow_locked),
      .rcf_rgs_commit_done      (rcf_rgs_commit_done),
      .rgs_rcf_commit           (rgs_rcf_commit),
      .rgs_all_bank_cfg         (rgs_all_bank_cfg),
      .rgs_cls_tcam_access      (rgs_cls_tcam_access),
      .cls_rgs_tcam_rdata       (cls_rgs_tcam_rdata),
      .rgs_cls_tag_access       (rgs_cls_tag_access),
      .cls_rgs_tag_rdata        (cls_rgs_tag_rdata),
      .cls_rgs_tag_uncorrectable(cls_rgs_tag_uncorrectable),
      .cls_rgs_ecc              (cls_rgs_ecc),
      .cls_rgs_ecc_status       (cls_rgs_ecc_status),
      .rgs_cls_ecc_clear        (rgs_cls_ecc_clear),
      .cls_rgs_scope_error      (cls_rgs_scope_error),
      .rgs_cls_scope_error_clear(rgs_cls_scope_error_clear),
      .cls_rgs_scope_count      (cls_rgs_scope_count),
      .mm_rgs_hint_drain        (mm_rgs_hint_drain),
      .mm_rgs_hint_dropped      (mm_rgs_hint_dropped),
      .mm_rgs_read_hint         (mm_rgs_read_hint),
      .trk_rgs_stash            (trk_rgs_stash),
      .trk_rgs_nack_fallback    (trk_rgs_nack_fallback),
      .trk_rgs_redirect_fallback(trk_rgs_redirect_fallback),
      .cls_rgs_fallback         (cls_rgs_fallback),
      .cls_rgs_throttle         (cls_rgs_throttle),
      .trk_rgs_inflight_count   (inflight_count),
      .cls_rgs_regulator_empty  (cls_rgs_regulator_empty),
      .rgs_evt_pop              (rgs_evt_pop),
      .rgs_evt_clear_lost       (rgs_evt_clear_lost),
      .evt_rgs_head             (evt_rgs_head),
      .evt_rgs_level            (evt_rgs_level),
      .evt_rgs_lost             (evt_rgs_lost),
      .irq                      (irq)
  );

  // RULE TCAM
  // The real TCAM, so its APB side is checked through the register port.
  // Lookups stay idle.
  logic tcam_hit;
  logic [TAG_INDEX_W-1:0] tcam_tag_index;
  rule_class_e [NUM_RULES-1:0] tcam_rule_class;
  logic [NUM_RULES-1:0][SCOPE_W-1:0] tcam_rule_scope;

  bss_rule_tcam u_rule_tcam (
      .clk                (clk),
      .rst_n              (rst_unit_n),
      .active_bank        (rcf_all_active_bank),
      .lookup_valid_c1    (1'b0),
      .lookup_epoch_c1    (1'b0),
      .lookup_read_c1     (1'b0),
      .lookup_key_c1      ('0),
      .hit_c2             (tcam_hit),
      .tag_index_c2       (tcam_tag_index),
      .rule_class_c1      (tcam_rule_class),
      .rule_scope_c1      (tcam_rule_scope),
      .rule_applies_c1    ('1),
      .rgs_cls_tcam_access(rgs_cls_tcam_access),
      .cls_rgs_tcam_rdata (cls_rgs_tcam_rdata)
  );

  // SECDED CODE
  // Written from the code table of the specification, apart from the design's
  // own encoder and decoder.
  function automatic logic [TAG_WORD_W-1:0] ecc_encode(input logic [31:0] entry);
    logic [ECC_CHECK_W-1:0] check_bits;
    for (int k = 0; k < ECC_CHECK_W; k++) check_bits[k] = ^(entry & CheckMasks[k]);
    return {check_bits ^ CheckInvert, entry};
  endfunction

  // Returns 0 clean, 1 corrected, 2 uncorrectable
  function automatic int ecc_decode(input logic [TAG_WORD_W-1:0] word, output logic [31:0] entry);
    logic [ECC_CHECK_W-1:0] syndrome;
    logic [ECC_CHECK_W-1:0] column;
    entry = word[31:0];
    for (int k = 0; k < ECC_CHECK_W; k++)
    syndrome[k] = word[32+k] ^ CheckInvert[k] ^ (^(word[31:0] & CheckMasks[k]));
    if (syndrome == '0) return 0;
    for (int k = 0; k < ECC_CHECK_W; k++) begin
      if (syndrome == ECC_CHECK_W'(1) << k) return 1;
    end
    for (int j = 0; j < 32; j++) begin
      for (int k = 0; k < ECC_CHECK_W; k++) column[k] = CheckMasks[k][j];
      if (syndrome == column) begin
        entry[j] = !entry[j];
        return 1;
      end
    end
    return 2;
  endfunction

  // TAG-TABLE AND ECC STATUS STAND-IN
  // Both banks of 39-bit words. They take the reset word on reset, as the
  // sweep does, and init_done rises after it. A write stores the codeword of
  // the access. A read returns the decoded entry a cycle later, and its error
  // reaches the status at the end of that cycle, as the read completes.
  // Lookup errors come from the stimulus on cls_rgs_ecc and lookup_tag.
  logic [TAG_WORD_W-1:0] tag_words[NUM_BANKS][NUM_TAGS];
  int sweep_count;
  int read_report_q;
  tag_ref_t read_tag_q;

  always @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      init_done   <= 1'b0;
      sweep_count <= 0;
    end else if (!init_done) begin
      sweep_count <= sweep_count + 1;
      init_done   <= (sweep_count == SweepCycles - 1);
    end
  end

  always @(posedge clk or negedge rst_unit_n) begin
    logic [31:0] entry;
    ecc_status_t status;
    int kind;
    if (!rst_unit_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int i = 0; i < NUM_TAGS; i++) tag_words[b][i] = ResetWord;
      end
      cls_rgs_tag_rdata <= '0;
      cls_rgs_tag_uncorrectable <= 1'b0;
      cls_rgs_ecc_status <= '0;
      read_report_q <= 0;
      read_tag_q <= '0;
    end else begin
      if (rgs_cls_tcam_access.valid) begin
        check(rgs_cls_tcam_access.word <= 9, "TCAM access to a word above 9");
      end
      check(!tcam_hit, "TCAM hit with lookups idle");

      // Status: clears first, so a set in the same cycle wins
      status = cls_rgs_ecc_status;
      if (rgs_cls_ecc_clear[0]) status.corrected = 1'b0;
      if (rgs_cls_ecc_clear[1]) status.uncorrectable = 1'b0;
      if (read_report_q == 1) status.corrected_tag = read_tag_q;
      if (read_report_q == 1) status.corrected = 1'b1;
      if (read_report_q == 2) status.uncorrectable_tag = read_tag_q;
      if (read_report_q == 2) status.uncorrectable = 1'b1;
      if (cls_rgs_ecc.corrected) status.corrected_tag = lookup_tag;
      if (cls_rgs_ecc.corrected) status.corrected = 1'b1;
      if (cls_rgs_ecc.uncorrectable) status.uncorrectable_tag = lookup_tag;
      if (cls_rgs_ecc.uncorrectable) status.uncorrectable = 1'b1;
      cls_rgs_ecc_status <= status;
      read_report_q <= 0;

      if (rgs_cls_tag_access.valid) begin
        check(init_done, "tag-table access before init_done");
        if (rgs_cls_tag_access.write) begin
          tag_words[!rcf_all_active_bank][rgs_cls_tag_access.index] = rgs_cls_tag_access.word;
        end else begin
          kind = ecc_decode(tag_words[!rcf_all_active_bank][rgs_cls_tag_access.index], entry);
          read_report_q <= kind;
          read_tag_q <= '{!rcf_all_active_bank, rgs_cls_tag_access.index};
          cls_rgs_tag_rdata <= entry;
          cls_rgs_tag_uncorrectable <= (kind == 2);
        end
      end
    end
  end

  // SCOPE ERROR STAND-IN
  // Classify holds SCOPE_ERROR. Here a set from the stimulus in the cycle of
  // a clear wins, as it does there.
  always @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      cls_rgs_scope_error <= '0;
    end else begin
      cls_rgs_scope_error <= (cls_rgs_scope_error & ~rgs_cls_scope_error_clear) | scope_error_set;
    end
  end

  // REGISTER MAP MODEL
  // Built from the register tables of the interface specification. Shadow
  // and active registers are keyed by their shadow address.
  typedef enum int {
    K_ID,
    K_VERSION,
    K_STATUS,
    K_COMMIT,
    K_IRQ_STATUS,
    K_IRQ_ENABLE,
    K_OLD_INFLIGHT,
    K_REGULATOR_EMPTY,
    K_ERRLOG_STATUS,
    K_ERRLOG_INFO,
    K_ERRLOG_ADDR_LO,
    K_ERRLOG_ADDR_HI,
    K_ERRLOG_POP,
    K_ERRLOG_TAG,
    K_SCOPE_ERROR,
    K_ECC_STATUS,
    K_ECC_CORRECTED,
    K_ECC_UNCORRECTABLE,
    K_ECC_INJECT_LO,
    K_ECC_INJECT_HI,
    K_SHADOW,
    K_TAG,
    K_ACTIVE,
    K_STASH_COUNT,
    K_FALLBACK_COUNT,
    K_THROTTLE_COUNT,
    K_SCOPE_ERROR_COUNT,
    K_HINT_DROPPED,
    K_READ_HINT_COUNT
  } reg_kind_e;

  typedef struct {
    reg_kind_e kind;
    int shadow_address;
    int index;
  } map_entry_t;

  typedef struct {
    logic [3:0] cause;
    logic [PORT_W-1:0] port;
    logic [15:0] source;
    logic [LINE_ADDR_W-1:0] line_addr;
    tag_ref_t tag;
    logic scoped;
    logic [SCOPE_W-1:0] scope;
    logic read;
  } log_entry_t;

  map_entry_t address_map[int];
  int mapped_addresses[$];

  function automatic void add_register(input int address, input reg_kind_e kind,
                                       input int shadow_address, input int index);
    map_entry_t entry;
    entry.kind = kind;
    entry.shadow_address = shadow_address;
    entry.index = index;
    address_map[address] = entry;
    mapped_addresses.push_back(address);
  endfunction

  function automatic void build_map();
    add_register('h0000, K_ID, 0, 0);
    add_register('h0004, K_VERSION, 0, 0);
    add_register('h0008, K_STATUS, 0, 0);
    add_register('h000C, K_COMMIT, 0, 0);
    add_register('h0010, K_IRQ_STATUS, 0, 0);
    add_register('h0014, K_IRQ_ENABLE, 0, 0);
    add_register('h0018, K_OLD_INFLIGHT, 0, 0);
    add_register('h001C, K_REGULATOR_EMPTY, 0, 0);
    add_register('h0020, K_ERRLOG_STATUS, 0, 0);
    add_register('h0024, K_ERRLOG_INFO, 0, 0);
    add_register('h0028, K_ERRLOG_ADDR_LO, 0, 0);
    add_register('h002C, K_ERRLOG_ADDR_HI, 0, 0);
    add_register('h0030, K_ERRLOG_POP, 0, 0);
    add_register('h0034, K_ERRLOG_TAG, 0, 0);
    add_register('h0038, K_SCOPE_ERROR, 0, 0);
    add_register('h0060, K_ECC_STATUS, 0, 0);
    add_register('h0064, K_ECC_CORRECTED, 0, 0);
    add_register('h0068, K_ECC_UNCORRECTABLE, 0, 0);
    add_register('h0070, K_ECC_INJECT_LO, 0, 0);
    add_register('h0074, K_ECC_INJECT_HI, 0, 0);
    add_register('h0078, K_HINT_DROPPED, 0, 0);
    for (int k = 0; k < NumBankWords; k++) begin
      add_register('h0040 + 4 * k, K_SHADOW, 'h0040 + 4 * k, 0);
      add_register('h0050 + 4 * k, K_ACTIVE, 'h0040 + 4 * k, 0);
    end
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      for (int k = 0; k < 2; k++) begin
        add_register('h0100 + 8 * p + 4 * k, K_SHADOW, 'h0100 + 8 * p + 4 * k, p);
        add_register('h0200 + 8 * p + 4 * k, K_ACTIVE, 'h0100 + 8 * p + 4 * k, p);
      end
      add_register('h0300 + 4 * p, K_SHADOW, 'h0300 + 4 * p, p);
      add_register('h0380 + 4 * p, K_ACTIVE, 'h0300 + 4 * p, p);
      add_register('h0400 + 4 * p, K_STASH_COUNT, 0, p);
      add_register('h0480 + 4 * p, K_FALLBACK_COUNT, 0, p);
      add_register('h0500 + 4 * p, K_THROTTLE_COUNT, 0, p);
      add_register('h0700 + 4 * p, K_READ_HINT_COUNT, 0, p);
    end
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      for (int k = 0; k < NumWindowWords; k++) begin
        add_register('h0800 + 32 * w + 4 * k, K_SHADOW, 'h0800 + 32 * w + 4 * k, w);
      end
    end
    for (int s = 0; s < NUM_SCOPES; s++) begin
      for (int k = 0; k < NumScopeWords; k++) begin
        add_register('h0C00 + 16 * s + 4 * k, K_SHADOW, 'h0C00 + 16 * s + 4 * k, s);
        add_register('h0E00 + 16 * s + 4 * k, K_ACTIVE, 'h0C00 + 16 * s + 4 * k, s);
      end
      add_register('h0600 + 4 * s, K_SCOPE_ERROR_COUNT, 0, s);
    end
    for (int r = 0; r < NUM_RULES; r++) begin
      for (int k = 0; k < NumRuleWords; k++) begin
        add_register('h1000 + 64 * r + 4 * k, K_SHADOW, 'h1000 + 64 * r + 4 * k, r);
      end
    end
    for (int i = 0; i < NUM_TAGS; i++) begin
      add_register('h4000 + 4 * i, K_TAG, 'h4000 + 4 * i, i);
    end
  endfunction

  function automatic logic [31:0] field_mask(input int address);
    int word;
    if (address == 'h0040) return ModeMask;
    if (address == 'h0044 || address == 'h0048) return 32'hFFFF_FFFF;
    if (address == 'h004C) return 32'h0000_FFFF;
    if (address >= 'h0300 && address < 'h0380) return RegulatorMask;
    if (address >= 'h0100 && address < 'h0200) begin
      return (address % 8 == 0) ? 32'h0000_FFFF : 32'h0000_0FFF;
    end
    if (address >= 'h0800 && address < 'h0A00) begin
      word = (address % 32) / 4;
      if (word == 0 || word == 2) return 32'hFFFF_FFFF;
      if (word == 1 || word == 3) return 32'h0000_03FF;
      if (word == 5) return DirMask;
      return 32'h8000_03FF;
    end
    if (address >= 'h0C00 && address < 'h0E00) begin
      word = (address % 16) / 4;
      if (word == 0) return 32'hFFFF_FFFF;
      if (word == 3) return ScopeCtrlMask;
      return PasidMask;
    end
    if (address >= 'h1000 && address < 'h2000) begin
      word = (address % 64) / 4;
      if (word == 8) return RuleCtrlMask;
      if (word == 9) return DirMask;
      if (word == 3 || word == 7) return 32'h0000_FFFF;
      return 32'hFFFF_FFFF;
    end
    return 32'hFFFF_FFFF;
  endfunction

  function automatic logic [31:0] reset_value(input int address);
    if (address == 'h0044) return 32'h7654_3210;
    if (address == 'h0048) return 32'hFEDC_BA98;
    if (address >= 'h0100 && address < 'h0200 && address % 8 == 0) return 32'h0000_FFFF;
    // WIN_DIR and RULE_DIR reset to WRITE alone
    if (address >= 'h0800 && address < 'h0A00 && address % 32 == 'h14) return 32'h0000_0001;
    if (address >= 'h1000 && address < 'h2000 && address % 64 == 'h24) return 32'h0000_0001;
    return '0;
  endfunction

  // Model state
  logic [31:0] bank_store[int];  // key bank * 'h10000 + shadow address
  bit m_active;
  bit m_locked;
  bit m_commit_last;
  bit m_commit_done;
  logic [3:0] m_irq_enable;
  logic [TAG_WORD_W-1:0] m_tag_word[int];  // key bank * NUM_TAGS + index, absent is the reset word
  logic [TAG_WORD_W-1:0] m_inject;
  ecc_status_t m_ecc;
  logic [31:0] m_ecc_corrected;
  logic [31:0] m_ecc_uncorrectable;
  int tag_errors_seen[3];  // APB reads by outcome, clean, corrected, uncorrectable
  logic [NUM_PARTITIONS-1:0] m_shrink;
  logic [31:0] m_stash[NUM_PARTITIONS];
  logic [31:0] m_fallback[NUM_PARTITIONS];
  logic [31:0] m_throttle[NUM_PARTITIONS];
  logic [31:0] m_scope_count[NUM_SCOPES];
  logic [31:0] m_read_hint[NUM_PARTITIONS];
  logic [31:0] m_hint_dropped;
  int free_counter_address;  // a counter that is not predicted while it is cleared under events
  int hint_drain_reads_seen[2];
  logic [NUM_PARTITIONS-1:0] empty_history[EmptyHistory];  // [0] is the current cycle
  int empty_reads_seen;
  bit throttle_free;  // THROTTLE_COUNT[9] is not predicted while set
  bit scope_count_free;  // nor SCOPE_ERROR_COUNT[9] while this is set
  bit tcam_forced;  // TCAM read data is forced, so TCAM reads are checked by the scenario
  int scope_clears_seen;
  log_entry_t m_log[$];
  int m_lost;
  int commits_seen;
  int releases_seen;
  int locked_errors_seen;
  int tag_waits_seen;
  bit m_irq_next;
  int quiet_count;

  // While log_free is set the log contents are not predicted cycle by cycle.
  // The monitor only records what each error cycle could have logged.
  bit log_free;
  log_entry_t free_candidates[$];
  int free_arrivals;

  function automatic logic [31:0] stored(input bit bank, input int address);
    int key = int'(bank) * 'h10000 + address;
    return bank_store.exists(key) ? bank_store[key] : reset_value(address);
  endfunction

  function automatic void model_reset();
    bank_store.delete();
    m_active = 1'b0;
    m_locked = 1'b0;
    m_commit_last = 1'b0;
    m_commit_done = 1'b0;
    m_irq_enable = '0;
    m_shrink = '0;
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      m_stash[p] = '0;
      m_fallback[p] = '0;
      m_throttle[p] = '0;
    end
    for (int s = 0; s < NUM_SCOPES; s++) m_scope_count[s] = '0;
    for (int p = 0; p < NUM_PARTITIONS; p++) m_read_hint[p] = '0;
    m_hint_dropped = '0;
    m_log.delete();
    m_lost = 0;
    m_irq_next = 1'b0;
    m_tag_word.delete();
    m_inject = '0;
    m_ecc = '0;
    m_ecc_corrected = '0;
    m_ecc_uncorrectable = '0;
  endfunction

  // The issued tag-table access against the transfer that set it up
  function automatic void check_tag_access(input string what, input bit write, input int address,
                                           input logic [TAG_WORD_W-1:0] word);
    check(rgs_cls_tag_access.write == write
          && rgs_cls_tag_access.index == TAG_INDEX_W'(address_map[address].index)
          && (!write || rgs_cls_tag_access.word == word), $sformatf(
          "%s write %0b index %0d word %h, set up as %s of %h word %h",
          what,
          rgs_cls_tag_access.write,
          rgs_cls_tag_access.index,
          rgs_cls_tag_access.word,
          write ? "a write" : "a read",
          address,
          word
          ));
  endfunction

  function automatic logic [TAG_WORD_W-1:0] tag_word(input bit bank, input int index);
    int key = int'(bank) * NUM_TAGS + index;
    return m_tag_word.exists(key) ? m_tag_word[key] : ResetWord;
  endfunction

  function automatic logic [31:0] saturated_add(input logic [31:0] count);
    return (count == '1) ? count : count + 1;
  endfunction

  function automatic bank_cfg_t model_bank_cfg(input bit bank);
    bank_cfg_t cfg;
    logic [31:0] word;
    word = stored(bank, 'h0040);
    cfg.mode.steer_mode = steer_mode_e'(word[1:0]);
    cfg.mode.fallback_mode = fallback_mode_e'(word[4]);
    cfg.mode.donor = word[12:8];
    cfg.mode.read_hint = word[16];
    cfg.cluster_map = {stored(bank, 'h0048), stored(bank, 'h0044)};
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      word = stored(bank, 'h0100 + 8 * p);
      cfg.partitions[p].way_mask = word[15:0];
      word = stored(bank, 'h0104 + 8 * p);
      cfg.partitions[p].credit_limit = word[11:0];
    end
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      word = stored(bank, 'h0804 + 32 * w);
      cfg.windows[w].base = {word[9:0], stored(bank, 'h0800 + 32 * w)};
      word = stored(bank, 'h080C + 32 * w);
      cfg.windows[w].limit = {word[9:0], stored(bank, 'h0808 + 32 * w)};
      word = stored(bank, 'h0810 + 32 * w);
      cfg.windows[w].valid = word[31];
      cfg.windows[w].tag_index = word[9:0];
      word = stored(bank, 'h0814 + 32 * w);
      cfg.windows[w].write_enable = word[0];
      cfg.windows[w].read_enable = word[1];
    end
    word = stored(bank, 'h004C);
    cfg.regulator.refill_period = word[15:0];
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      word = stored(bank, 'h0300 + 4 * p);
      cfg.regulator.partitions[p].enable = word[31];
      cfg.regulator.partitions[p].burst = word[27:16];
      cfg.regulator.partitions[p].rate = word[11:0];
    end
    for (int s = 0; s < NUM_SCOPES; s++) begin
      word = stored(bank, 'h0C00 + 16 * s);
      cfg.scopes[s].rid_value = word[15:0];
      cfg.scopes[s].rid_mask = word[31:16];
      word = stored(bank, 'h0C04 + 16 * s);
      cfg.scopes[s].pasid_value = word[19:0];
      word = stored(bank, 'h0C08 + 16 * s);
      cfg.scopes[s].pasid_mask = word[19:0];
      word = stored(bank, 'h0C0C + 16 * s);
      cfg.scopes[s].valid = word[31];
      cfg.scopes[s].steer_mode = steer_mode_e'(word[29:28]);
      cfg.scopes[s].tag_size = word[26:16];
      cfg.scopes[s].tag_base = word[9:0];
    end
    return cfg;
  endfunction

  // SCOPED and SCOPE for causes 2, 3 and 10 of a scoped entry, READ for
  // causes 1, 2, 3, 9 and 10 of a read's entry, zero otherwise
  function automatic logic [31:0] expected_info(input log_entry_t entry);
    logic [31:0] data;
    data = {1'b1, 3'b0, entry.cause, 8'b0, entry.source};
    data[16] = entry.port;
    if (entry.scoped && entry.cause inside {4'd2, 4'd3, 4'd10}) begin
      data[23] = 1'b1;
      data[22:18] = entry.scope;
    end
    data[17] = entry.read && entry.cause inside {4'd1, 4'd2, 4'd3, 4'd9, 4'd10};
    return data;
  endfunction

  function automatic log_entry_t log_entry(input err_event_t error);
    return '{error.cause, error.port, error.source, error.line_addr, error.tag, error.scoped,
             error.scope, error.read};
  endfunction

  function automatic bit is_log_register(input int address);
    return address == 'h0010 || (address >= 'h0020 && address <= 'h002C) || address == 'h0034;
  endfunction

  function automatic bit is_shadow(input int address);
    return address_map.exists(address) &&
        (address_map[address].kind == K_SHADOW || address_map[address].kind == K_TAG);
  endfunction

  // Expected read data and error, from the model state at the setup phase
  function automatic void expect_access(input int address, input bit write,
                                        output logic [31:0] data, output bit error);
    map_entry_t entry;
    data  = '0;
    error = 1'b0;
    if (!address_map.exists(address)) begin
      error = 1'b1;
      return;
    end
    entry = address_map[address];
    if ((entry.kind == K_SHADOW || entry.kind == K_TAG) && m_locked) begin
      error = 1'b1;
      return;
    end
    if (entry.kind == K_COMMIT && write && (m_locked || !init_done)) begin
      error = 1'b1;
      return;
    end
    if (write) return;
    if (entry.kind == K_TAG) begin
      logic [31:0] decoded;
      if (ecc_decode(tag_word(!m_active, entry.index), decoded) == 2) begin
        error = 1'b1;
      end else begin
        data = decoded;
      end
      return;
    end
    case (entry.kind)
      K_ID: data = 32'h4253_5355;
      K_VERSION: data = VersionValue;
      K_STATUS: data = {29'b0, m_locked, m_active, init_done};
      K_IRQ_STATUS: begin
        data = {28'b0, m_ecc.uncorrectable, m_ecc.corrected, m_commit_done, m_log.size() != 0};
      end
      K_IRQ_ENABLE: data = {28'b0, m_irq_enable};
      K_OLD_INFLIGHT: data = m_locked ? 32'(inflight_count[!m_active]) : '0;
      K_ERRLOG_STATUS: data = {16'(m_lost), 11'b0, 5'(m_log.size())};
      K_ERRLOG_INFO: if (m_log.size() != 0) data = expected_info(m_log[0]);
      K_ERRLOG_ADDR_LO: if (m_log.size() != 0) data = m_log[0].line_addr[31:0];
      K_ERRLOG_ADDR_HI: if (m_log.size() != 0) data = {22'b0, m_log[0].line_addr[41:32]};
      K_ERRLOG_TAG: begin
        if (m_log.size() != 0 && m_log[0].cause == 4'd9) begin
          data = {15'b0, m_log[0].tag.bank, 6'b0, m_log[0].tag.index};
        end
      end
      K_SCOPE_ERROR: data = cls_rgs_scope_error;
      K_ECC_STATUS: begin
        data[0] = m_ecc.corrected;
        data[1] = m_ecc.uncorrectable;
        data[13:4] = m_ecc.corrected_tag.index;
        data[15] = m_ecc.corrected_tag.bank;
        data[29:20] = m_ecc.uncorrectable_tag.index;
        data[31] = m_ecc.uncorrectable_tag.bank;
      end
      K_ECC_CORRECTED: data = m_ecc_corrected;
      K_ECC_UNCORRECTABLE: data = m_ecc_uncorrectable;
      K_ECC_INJECT_LO: data = m_inject[31:0];
      K_ECC_INJECT_HI: data = {25'b0, m_inject[38:32]};
      K_SHADOW: data = stored(!m_active, entry.shadow_address);
      K_ACTIVE: data = stored(m_active, entry.shadow_address);
      K_STASH_COUNT: data = m_stash[entry.index];
      K_FALLBACK_COUNT: data = m_fallback[entry.index];
      K_THROTTLE_COUNT: data = m_throttle[entry.index];
      K_SCOPE_ERROR_COUNT: data = m_scope_count[entry.index];
      K_HINT_DROPPED: data = m_hint_dropped;
      K_READ_HINT_COUNT: data = m_read_hint[entry.index];
      default: data = '0;
    endcase
  endfunction

  function automatic void apply_write(input int address, input logic [31:0] data);
    map_entry_t entry = address_map[address];
    case (entry.kind)
      K_COMMIT: begin
        if (data[0]) begin
          for (int p = 0; p < NUM_PARTITIONS; p++) begin
            m_shrink[p] = |(stored(m_active, 'h0100 + 8 * p) & ~stored(!m_active, 'h0100 + 8 * p));
          end
          m_active = !m_active;
          m_locked = 1'b1;
          m_commit_last = 1'b1;
          commits_seen++;
        end
      end
      K_IRQ_STATUS: if (data[1]) m_commit_done = 1'b0;
      K_IRQ_ENABLE: m_irq_enable = data[3:0];
      K_ECC_STATUS: begin
        if (data[0]) m_ecc.corrected = 1'b0;
        if (data[1]) m_ecc.uncorrectable = 1'b0;
      end
      K_ECC_CORRECTED: m_ecc_corrected = '0;
      K_ECC_UNCORRECTABLE: m_ecc_uncorrectable = '0;
      K_ECC_INJECT_LO: m_inject[31:0] = data;
      K_ECC_INJECT_HI: m_inject[38:32] = data[6:0];
      K_TAG: begin
        m_tag_word[int'(!m_active)*NUM_TAGS+entry.index] = ecc_encode(data) ^ m_inject;
        m_inject = '0;
      end
      K_ERRLOG_STATUS: m_lost = 0;
      K_THROTTLE_COUNT: m_throttle[entry.index] = '0;
      K_SCOPE_ERROR_COUNT: m_scope_count[entry.index] = '0;
      K_HINT_DROPPED: m_hint_dropped = '0;
      K_READ_HINT_COUNT: m_read_hint[entry.index] = '0;
      K_ERRLOG_POP: if (m_log.size() != 0) void'(m_log.pop_front());
      K_SHADOW: begin
        bank_store[int'(!m_active)*'h10000+address] = data & field_mask(address);
      end
      default: ;
    endcase
  endfunction

  // A tag-table read reports its corrected or uncorrectable word in ECC_STATUS
  // at the end of the cycle in which it completes.
  function automatic void apply_tag_read(input int address);
    map_entry_t entry = address_map[address];
    logic [31:0] decoded;
    int outcome;
    tag_ref_t tag;
    outcome = ecc_decode(tag_word(!m_active, entry.index), decoded);
    tag = '{!m_active, TAG_INDEX_W'(entry.index)};
    tag_errors_seen[outcome]++;
    if (outcome == 1) begin
      m_ecc.corrected = 1'b1;
      m_ecc.corrected_tag = tag;
    end else if (outcome == 2) begin
      m_ecc.uncorrectable = 1'b1;
      m_ecc.uncorrectable_tag = tag;
    end
  endfunction

  // MONITOR
  // One process watches the bus and the outputs, and keeps the model. At each
  // edge it reads the values of the cycle that ends there, checks them, then
  // moves the model on.
  bit mon_busy;
  bit mon_write;
  int mon_address;
  logic [31:0] mon_data;
  logic [31:0] mon_wdata;
  bit mon_error;
  bit mon_tag;  // TAG_ENTRY access not refused by the lock
  bit mon_tag_read;  // unlocked TAG_ENTRY read, which reports to ECC_STATUS
  bit mon_tag_issued;

  // Abandoned transfers
  bit orphan_pending;  // TAG_ENTRY access set up by an abandoned transfer, not yet issued
  bit orphan_write;
  int orphan_address;
  logic [TAG_WORD_W-1:0] orphan_word;
  bit report_due;  // abandoned TAG_ENTRY read whose outcome reaches ECC_STATUS at the next edge
  int report_address;
  int abandons_driven;
  int abandons_seen;
  int abandoned_issues_seen;

  always @(posedge clk) begin
    logic [31:0] expected_data;
    bit expected_error;
    bit expected_done;
    bit expected_ready;
    bit tag_issue;
    bit orphan_issue;
    bit report_now;
    logic [TAG_WORD_W-1:0] expected_word;
    logic [1:0] expected_clear;
    logic [NUM_SCOPES-1:0] expected_scope_clear;
    int arrivals;
    int first;
    if (!rst_unit_n) begin
      check(!apb_pready, "apb_pready high in reset");
      model_reset();
      for (int k = 0; k < EmptyHistory; k++) empty_history[k] = '0;
      mon_busy = 1'b0;
      mon_tag = 1'b0;
      mon_tag_issued = 1'b0;
      orphan_pending = 1'b0;
      report_due = 1'b0;
      quiet_count = 0;
    end else begin
      report_now = report_due;
      report_due = 1'b0;

      // Reconfiguration outputs
      expected_done = m_locked && inflight_count[!m_active] == '0;
      check(rcf_all_active_bank == m_active, "active bank differs from the model");
      check(rcf_all_shadow_locked == m_locked, "shadow lock differs from the model");
      check(rcf_rgs_commit_done == expected_done, "commit done differs from the model");
      check(rcf_trk_commit == m_commit_last, "rcf_trk_commit differs from the model");
      check(rcf_all_shrink == (m_locked ? m_shrink : '0), $sformatf(
            "shrink mask %h, expected %h", rcf_all_shrink, m_locked ? m_shrink : '0));
      m_commit_last = 1'b0;

      // Regulator status of this cycle and the three before it
      for (int k = EmptyHistory - 1; k > 0; k--) empty_history[k] = empty_history[k-1];
      empty_history[0] = cls_rgs_regulator_empty;

      // Exported tables
      for (int b = 0; b < NUM_BANKS; b++) begin
        check(rgs_all_bank_cfg[b] == model_bank_cfg(1'(b)), $sformatf(
              "bank %0d tables differ from the model", b));
      end

      // Interrupt, once the error log has caught up
      if (quiet_count >= QuietCycles && !log_free) begin
        check(irq == m_irq_next, $sformatf("irq %0b, expected %0b", irq, m_irq_next));
      end
      m_irq_next = |({m_ecc.uncorrectable, m_ecc.corrected, m_commit_done, m_log.size() != 0}
          & m_irq_enable);

      // A TAG_ENTRY access goes to the table once, in the first cycle after
      // its setup phase with init_done high. A write carries its entry with
      // the check bits and the pending mask.
      tag_issue = mon_busy && mon_tag && !mon_tag_issued && init_done;
      orphan_issue = orphan_pending && init_done && rgs_cls_tag_access.valid;
      check(rgs_cls_tag_access.valid == (tag_issue || orphan_issue), $sformatf(
            "tag-table access valid %0b, expected %0b", rgs_cls_tag_access.valid, tag_issue));
      if (tag_issue) begin
        expected_word = ecc_encode(mon_wdata) ^ m_inject;
        check_tag_access("tag-table access", mon_write, mon_address, expected_word);
        mon_tag_issued = 1'b1;
      end

      // The access of an abandoned transfer may still come, in the first
      // cycle with init_done high, and then has its usual effects.
      if (orphan_issue) begin
        check_tag_access("abandoned tag-table access", orphan_write, orphan_address, orphan_word);
        if (orphan_write) begin
          m_tag_word[int'(!m_active)*NUM_TAGS+address_map[orphan_address].index] = orphan_word;
          m_inject = '0;
        end else begin
          report_due = 1'b1;
          report_address = orphan_address;
        end
        abandoned_issues_seen++;
      end
      if (init_done) orphan_pending = 1'b0;

      // Table accesses carry the transfer's rule, word and data in its first
      // cycle, RULE_DIR as word 9
      if (rgs_cls_tcam_access.valid) begin
        check(rgs_cls_tcam_access.rule == apb_paddr[11:6] && rgs_cls_tcam_access.word == apb_paddr[5:2]
              && rgs_cls_tcam_access.write == apb_pwrite
              && (!apb_pwrite || rgs_cls_tcam_access.wdata == apb_pwdata), $sformatf(
              "TCAM access rule %0d word %0d write %0b data %h for %s of %h",
              rgs_cls_tcam_access.rule,
              rgs_cls_tcam_access.word,
              rgs_cls_tcam_access.write,
              rgs_cls_tcam_access.wdata,
              apb_pwrite ? "a write" : "a read",
              apb_paddr
              ));
      end

      // APB
      expected_clear = '0;
      expected_scope_clear = '0;
      if (apb_psel && !mon_busy) begin
        mon_busy = 1'b1;
        mon_write = apb_pwrite;
        mon_address = int'(apb_paddr);
        mon_wdata = apb_pwdata;
        expect_access(mon_address, apb_pwrite, mon_data, mon_error);
        mon_tag = address_map.exists(mon_address) && address_map[mon_address].kind == K_TAG
            && !m_locked;
        mon_tag_read = mon_tag && !apb_pwrite;
        mon_tag_issued = 1'b0;
        if (mon_tag && !init_done) tag_waits_seen++;
        if (mon_error && m_locked && is_shadow(mon_address)) locked_errors_seen++;
        if (mon_tag) orphan_pending = 1'b0;
      end else if (mon_busy && !apb_psel) begin
        // Abandoned before PREADY, so no register action. A tag-table access
        // already issued keeps its effects, and one still pending may follow.
        if (mon_tag && mon_tag_issued && mon_write) begin
          apply_write(mon_address, mon_wdata);
          abandoned_issues_seen++;
        end else if (mon_tag && mon_tag_issued) begin
          if (tag_issue) begin
            report_due = 1'b1;
            report_address = mon_address;
          end else begin
            apply_tag_read(mon_address);
          end
          abandoned_issues_seen++;
        end else if (mon_tag) begin
          orphan_pending = 1'b1;
          orphan_write = mon_write;
          orphan_address = mon_address;
          orphan_word = ecc_encode(mon_wdata) ^ m_inject;
        end
        abandons_seen++;
        mon_busy = 1'b0;
        mon_tag  = 1'b0;
      end else if (mon_busy && apb_psel && apb_penable) begin
        // A tag-table write completes in its issue cycle, a read in the next
        expected_ready = !mon_tag || (mon_write ? tag_issue : mon_tag_issued && !tag_issue);
        check(apb_pready == expected_ready, $sformatf(
              "apb_pready %0b at %h, expected %0b", apb_pready, mon_address, expected_ready));
        if (apb_pready) begin
          check(apb_pslverr == mon_error, $sformatf(
                "pslverr %0b at %h, expected %0b", apb_pslverr, mon_address, mon_error));
          if (!mon_write && mon_address == 'h001C) begin
            check(
                apb_prdata === empty_history[0] || apb_prdata === empty_history[1]
                || apb_prdata === empty_history[2] || apb_prdata === empty_history[3],
                $sformatf(
                "REGULATOR_EMPTY %h, inputs %h %h %h %h from the access phase back",
                apb_prdata,
                empty_history[0],
                empty_history[1],
                empty_history[2],
                empty_history[3]
                ));
            empty_reads_seen++;
          end else if (!mon_write && !(log_free && is_log_register(mon_address))) begin
            // HINT_DRAIN as it stands in the access phase
            if (mon_address == 'h0008 && !mon_error) begin
              mon_data[3] = mm_rgs_hint_drain;
              hint_drain_reads_seen[mm_rgs_hint_drain]++;
            end
            if (!(throttle_free && mon_address == 'h0500 + 4 * 9)
                && mon_address != free_counter_address
                && !(scope_count_free && mon_address == 'h0600 + 4 * 9)
                && !(tcam_forced && mon_address >= 'h1000 && mon_address < 'h2000)) begin
              check(apb_prdata == mon_data, $sformatf(
                    "read %h: %h, expected %h", mon_address, apb_prdata, mon_data));
            end
          end else if (!mon_error) begin
            apply_write(mon_address, apb_pwdata);
            if (mon_address == 'h0060) expected_clear = apb_pwdata[1:0];
            if (mon_address == 'h0038) begin
              expected_scope_clear = apb_pwdata;
              scope_clears_seen++;
            end
          end
          if (mon_tag_read) apply_tag_read(mon_address);
          mon_busy = 1'b0;
          mon_tag = 1'b0;
        end
      end

      // An abandoned read reports a cycle after its RAM read, as it would
      // have on completing, which a setup phase in this cycle does not see.
      if (report_now) apply_tag_read(report_address);

      check(rgs_cls_ecc_clear == expected_clear, $sformatf(
            "ECC status clear %b, expected %b", rgs_cls_ecc_clear, expected_clear));
      check(rgs_cls_scope_error_clear == expected_scope_clear, $sformatf(
            "SCOPE_ERROR clear %h, expected %h", rgs_cls_scope_error_clear, expected_scope_clear));

      // Lookup ECC events, after the APB write so a set beats a W1C
      if (cls_rgs_ecc.corrected) begin
        m_ecc_corrected = saturated_add(m_ecc_corrected);
        m_ecc.corrected = 1'b1;
        m_ecc.corrected_tag = lookup_tag;
      end
      if (cls_rgs_ecc.uncorrectable) begin
        m_ecc_uncorrectable = saturated_add(m_ecc_uncorrectable);
        m_ecc.uncorrectable = 1'b1;
        m_ecc.uncorrectable_tag = lookup_tag;
      end

      // Lock release, after the APB write so a release beats a W1C
      if (expected_done) begin
        m_locked = 1'b0;
        m_commit_done = 1'b1;
        releases_seen++;
      end

      // Counter events
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (trk_rgs_stash[s].valid) m_stash[trk_rgs_stash[s].partition]++;
        if (trk_rgs_nack_fallback[s].valid) m_fallback[trk_rgs_nack_fallback[s].partition]++;
      end
      if (trk_rgs_redirect_fallback.valid) m_fallback[trk_rgs_redirect_fallback.partition]++;
      if (cls_rgs_fallback.valid) m_fallback[cls_rgs_fallback.partition]++;
      if (cls_rgs_throttle.valid) begin
        m_throttle[cls_rgs_throttle.partition] =
            saturated_add(m_throttle[cls_rgs_throttle.partition]);
      end
      if (cls_rgs_scope_count.valid) begin
        m_scope_count[cls_rgs_scope_count.scope] =
            saturated_add(m_scope_count[cls_rgs_scope_count.scope]);
      end
      if (mm_rgs_read_hint.valid) begin
        m_read_hint[mm_rgs_read_hint.partition] =
            saturated_add(m_read_hint[mm_rgs_read_hint.partition]);
      end
      if (mm_rgs_hint_dropped) m_hint_dropped = saturated_add(m_hint_dropped);

      // Error events
      arrivals = 0;
      first = -1;
      for (int k = 0; k < NUM_ERR_SOURCES; k++) begin
        if (all_evt_error[k].valid) begin
          arrivals++;
          if (first < 0) first = k;
        end
      end
      if (first >= 0 && log_free) begin
        free_candidates.push_back(log_entry(all_evt_error[first]));
        free_arrivals += arrivals;
      end
      if (first >= 0) begin
        if (m_log.size() < ERRLOG_DEPTH) begin
          m_log.push_back(log_entry(all_evt_error[first]));
          arrivals--;
        end
        m_lost = (m_lost + arrivals > 'hFFFF) ? 'hFFFF : m_lost + arrivals;
        quiet_count = 0;
      end else if (quiet_count < QuietCycles) begin
        quiet_count++;
      end
    end
  end

  // STIMULUS HELPERS
  // Inputs change one time unit after a clock edge, with blocking
  // assignments, and outputs are sampled at the edge. Back-to-back transfers
  // keep PSEL low only between edges, which the design never samples.
  task automatic drive_setup(input bit write, input int address, input logic [31:0] wdata);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = APB_ADDR_W'(address);
    apb_pwdata = wdata;
  endtask

  task automatic apb_access(input bit write, input int address, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    #1;
    drive_setup(write, address, wdata);
    apb_pstrb = 4'($urandom);
    apb_pprot = 3'($urandom);
    @(posedge clk);
    #1 apb_penable = 1'b1;
    do @(posedge clk); while (rst_n && !apb_pready);
    rdata = apb_prdata;
    error = apb_pslverr;
    #1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  // As apb_access, also giving the wait states and init_done in the last
  // cycle before the transfer completes
  task automatic apb_access_timed(input bit write, input int address, input logic [31:0] wdata,
                                  output logic [31:0] rdata, output bit error, output int waits,
                                  output bit init_done_before);
    #1;
    drive_setup(write, address, wdata);
    @(posedge clk);
    #1 apb_penable = 1'b1;
    waits = -1;
    init_done_before = init_done;
    do begin
      @(posedge clk);
      waits++;
      if (!apb_pready) init_done_before = init_done;
    end while (rst_n && !apb_pready);
    rdata = apb_prdata;
    error = apb_pslverr;
    #1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic apb_write(input int address, input logic [31:0] wdata);
    logic [31:0] rdata;
    bit error;
    apb_access(1'b1, address, wdata, rdata, error);
  endtask

  task automatic apb_read(input int address, output logic [31:0] rdata);
    bit error;
    apb_access(1'b0, address, '0, rdata, error);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  function automatic int unmapped_address();
    int address;
    do begin
      address = $urandom_range('hFFFF);
      if ($urandom_range(3) == 0) address = address & 'hFFFC;
    end while (address_map.exists(
        address
    ));
    return address;
  endfunction

  task automatic read_all();
    logic [31:0] rdata;
    foreach (mapped_addresses[k]) apb_read(mapped_addresses[k], rdata);
  endtask

  // Writes every mapped register except COMMIT
  task automatic write_all(input bit all_ones);
    foreach (mapped_addresses[k]) begin
      if (address_map[mapped_addresses[k]].kind != K_COMMIT) begin
        apb_write(mapped_addresses[k], all_ones ? '1 : $urandom);
      end
    end
  endtask

  task automatic clear_events();
    #1;
    trk_rgs_stash = '0;
    trk_rgs_nack_fallback = '0;
    trk_rgs_redirect_fallback = '0;
    cls_rgs_fallback = '0;
    cls_rgs_throttle = '0;
    cls_rgs_scope_count = '0;
    mm_rgs_read_hint = '0;
    mm_rgs_hint_dropped = 1'b0;
    scope_error_set = '0;
    all_evt_error = '0;
    cls_rgs_ecc = '0;
  endtask

  function automatic err_event_t random_error(input int source);
    err_event_t event_value;
    event_value.valid = 1'b1;
    event_value.cause = err_cause_e'($urandom_range(10, 1));
    // Only causes whose SOURCE is a requester ID name a port
    event_value.port = (event_value.cause inside {ERR_SIDEBAND_ST_RANGE, ERR_SIDEBAND_NO_TPH,
        ERR_RESERVED_ACTION, ERR_MEM_WRITE, ERR_TAG_ECC_UNCORRECTABLE, ERR_SIDEBAND_SCOPE_RANGE})
        ? PORT_W'($urandom) : '0;
    // Other causes carry a scope and the scoped and read marks too, which
    // ERRLOG_INFO must not show. SCOPE_RANGE is always scoped.
    event_value.scoped = (event_value.cause == ERR_SIDEBAND_SCOPE_RANGE) || 1'($urandom);
    event_value.scope = SCOPE_W'($urandom);
    event_value.read = 1'($urandom);
    event_value.source = 16'(source * 'h101 + $urandom_range('hFF));
    event_value.line_addr = {10'($urandom), 32'($urandom)};
    // Other causes carry a tag too, which ERRLOG_TAG must not show
    event_value.tag = tag_ref_t'($urandom);
    return event_value;
  endfunction

  // Raises the given error sources for one cycle
  task automatic raise_errors(input logic [NUM_ERR_SOURCES-1:0] sources);
    #1;
    for (int k = 0; k < NUM_ERR_SOURCES; k++) begin
      all_evt_error[k] = sources[k] ? random_error(k) : '0;
    end
    @(posedge clk);
    #1 all_evt_error = '0;
  endtask

  // Returns just after the edge that releases the units, so that a transfer
  // set up next starts in their first cycle out of reset.
  task automatic release_reset();
    #1 rst_n = 1'b1;
    @(posedge clk);
  endtask

  task automatic pulse_reset(input int cycles);
    #1 rst_n = 1'b0;
    clear_events();
    repeat (cycles) @(posedge clk);
    release_reset();
  endtask

  // SCENARIOS
  task automatic test_first_access_and_sweep();
    logic [31:0] rdata;
    bit error;
    // First cycle out of reset, then table and commit accesses during the sweep
    apb_read('h0000, rdata);
    check(rdata == 32'h4253_5355, "ID read in the first cycle after reset");
    apb_access(1'b1, 'h000C, 32'h1, rdata, error);
    check(error, "COMMIT before init_done got no PSLVERR");
    apb_write('h4000 + 4 * 17, 32'hC0DE_0017);
    apb_read('h4000 + 4 * 17, rdata);
    apb_read('h4000 + 4 * 18, rdata);
    check(init_done, "tag-table access completed before init_done");
    apb_read('h1000 + 64 * 3 + 4 * 8, rdata);
  endtask

  // A TAG_ENTRY write set up in the first cycle after reset waits for the
  // sweep and completes in the first cycle with init_done high. A read of
  // the same entry in the next transfer has one wait state and returns the
  // entry. The same pair after the sweep, with a check bit flipped by the
  // mask, has no wait state on the write.
  task automatic test_tag_write_after_reset();
    logic [31:0] rdata;
    bit error;
    int waits;
    bit init_done_before;
    bit shadow;
    pulse_reset(3);
    apb_access_timed(1'b1, 'h4000 + 4 * 612, 32'h3C5A_0F61, rdata, error, waits, init_done_before);
    check(!error && init_done && !init_done_before && waits > 1, $sformatf(
          "TAG_ENTRY[612] write after reset: error %0b, %0d waits, init_done %0b, before %0b",
          error,
          waits,
          init_done,
          init_done_before
          ));
    apb_access_timed(1'b0, 'h4000 + 4 * 612, '0, rdata, error, waits, init_done_before);
    check(!error && rdata == 32'h3C5A_0F61 && waits == 1, $sformatf(
          "TAG_ENTRY[612] read after the write: %h, error %0b, %0d waits", rdata, error, waits));

    shadow = !rcf_all_active_bank;
    apb_write('h0060, 32'h3);
    apb_write('h0074, 32'h0000_0040);
    apb_access_timed(1'b1, 'h4000 + 4 * 613, 32'h0000_A5A5, rdata, error, waits, init_done_before);
    check(!error && waits == 0, $sformatf(
          "TAG_ENTRY[613] write: error %0b, %0d waits", error, waits));
    apb_access_timed(1'b0, 'h4000 + 4 * 613, '0, rdata, error, waits, init_done_before);
    check(!error && rdata == 32'h0000_A5A5 && waits == 1, $sformatf(
          "TAG_ENTRY[613] read with a flipped check bit: %h, error %0b, %0d waits", rdata, error,
          waits));
    expect_ecc_status({16'b0, shadow, 1'b0, 10'd613, 4'b0001}, "corrected read after the write");
    apb_write('h0060, 32'h3);
  endtask

  task automatic test_lock();
    logic [31:0] rdata;
    bit error;
    apb_write('h0014, 32'h3);
    apb_write('h0010, 32'h2);

    // Commit with old-epoch lines in flight
    inflight_count[0] = 8'd5;
    inflight_count[1] = 8'd0;
    apb_write('h0100 + 8 * 3, 32'h0000_FFF0);
    apb_write('h0100 + 8 * 7, 32'h0000_00FF);
    apb_write('h0100 + 8 * 9, 32'h0000_FFFF);
    apb_write('h000C, 32'h1);
    apb_access(1'b1, 'h0100, 32'h1234, rdata, error);
    check(error, "shadow write while locked got no PSLVERR");
    apb_access(1'b0, 'h1000, '0, rdata, error);
    check(error && rdata == '0, "TCAM read while locked");
    apb_access(1'b0, 'h4000, '0, rdata, error);
    check(error && rdata == '0, "tag read while locked");
    apb_access(1'b1, 'h000C, 32'h1, rdata, error);
    check(error, "COMMIT while locked got no PSLVERR");
    apb_read('h0200 + 8 * 7, rdata);
    apb_read('h0018, rdata);
    check(rdata == 32'd5, "OLD_INFLIGHT while locked");
    apb_read('h0008, rdata);
    idle(10);
    check(rcf_all_shadow_locked, "lock cleared with lines in flight");

    // Release
    inflight_count[0] = 8'd0;
    idle(3);
    check(!rcf_all_shadow_locked, "lock held after the old bank drained");
    idle(QuietCycles);
    check(irq, "commit done raised no irq");
    apb_read('h0010, rdata);
    apb_write('h0010, 32'h2);
    idle(QuietCycles);
    check(!irq, "irq held after COMMIT_DONE was cleared");

    // Release in the access phase of a COMMIT_DONE clear: the new event wins
    inflight_count = {8'd3, 8'd3};
    apb_write('h000C, 32'h1);
    idle(4);
    fork
      apb_write('h0010, 32'h2);
      begin
        @(posedge clk);
        #1 inflight_count = '0;
      end
    join
    apb_read('h0010, rdata);
    check(rdata[1], "COMMIT_DONE lost to a clear in its release cycle");
    apb_write('h0010, 32'h2);

    // Commit with nothing in flight releases a cycle later, and the next
    // shadow access still sees the lock from its setup phase
    apb_write('h0100 + 8 * 5, 32'h0000_0F0F);
    apb_write('h000C, 32'h1);
    apb_access(1'b1, 'h0100 + 8 * 5, 32'h0, rdata, error);
    check(error, "shadow write right after COMMIT got no PSLVERR");
    apb_read('h0100 + 8 * 5, rdata);
    apb_read('h0200 + 8 * 5, rdata);

    // COMMIT of 0 does nothing
    apb_write('h000C, 32'h0);
    idle(2);
    apb_read('h0008, rdata);
  endtask

  task automatic test_counters();
    int partition;
    for (int cycle = 0; cycle < CounterCycles; cycle++) begin
      #1;
      if (cycle % 50 == 0) begin
        // Every source on one partition
        partition = $urandom_range(NUM_PARTITIONS - 1);
        for (int s = 0; s < NUM_SLICES; s++) begin
          trk_rgs_stash[s] = '{1'b1, PARTITION_W'(partition)};
          trk_rgs_nack_fallback[s] = '{1'b1, PARTITION_W'(partition)};
        end
        trk_rgs_redirect_fallback = '{1'b1, PARTITION_W'(partition)};
        cls_rgs_fallback = '{1'b1, PARTITION_W'(partition)};
      end else begin
        for (int s = 0; s < NUM_SLICES; s++) begin
          trk_rgs_stash[s] = '{1'($urandom), PARTITION_W'($urandom_range(3))};
          trk_rgs_nack_fallback[s] = '{1'($urandom), PARTITION_W'($urandom)};
        end
        trk_rgs_redirect_fallback = '{1'($urandom), PARTITION_W'($urandom)};
        cls_rgs_fallback = '{1'($urandom), PARTITION_W'($urandom_range(3))};
      end
      @(posedge clk);
    end
    clear_events();
    idle(QuietCycles);
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      logic [31:0] rdata;
      apb_read('h0400 + 4 * p, rdata);
      apb_read('h0480 + 4 * p, rdata);
    end
  endtask

  task automatic read_log_entry(input bit pop);
    logic [31:0] rdata;
    apb_read('h0024, rdata);
    apb_read('h0028, rdata);
    apb_read('h002C, rdata);
    apb_read('h0034, rdata);
    apb_read('h0020, rdata);
    if (pop) apb_write('h0030, $urandom);
  endtask

  // Level and LOST against the error and pop counts, then the remaining
  // entries against the candidates, in order
  task automatic check_free_log(input int pops);
    logic [31:0] status;
    logic [31:0] info;
    logic [31:0] address_low;
    logic [31:0] address_high;
    int level;
    int lost;
    int position;
    apb_read('h0020, status);
    level = int'(status[4:0]);
    lost  = int'(status[31:16]);
    check(level <= ERRLOG_DEPTH, $sformatf("level %0d after errors while popping", level));
    check(level + lost <= free_arrivals && level + lost + pops >= free_arrivals, $sformatf(
          "level %0d and lost %0d do not account for %0d errors and %0d pops",
          level,
          lost,
          free_arrivals,
          pops
          ));
    position = 0;
    for (int k = 0; k < level; k++) begin
      apb_read('h0024, info);
      apb_read('h0028, address_low);
      apb_read('h002C, address_high);
      apb_write('h0030, '0);
      while (position < free_candidates.size()
             && !(info == expected_info(free_candidates[position])
                  && {address_high[9:0], address_low} == free_candidates[position].line_addr)) begin
        position++;
      end
      check(position < free_candidates.size(), $sformatf(
            "entry %0d (info %h) is not a later lowest-source error", k, info));
      position++;
    end
    apb_read('h0020, status);
    check(status[4:0] == '0, "log not empty after reading every entry");
    apb_write('h0020, '0);
    idle(2);
    m_log.delete();
    m_lost   = 0;
    log_free = 1'b0;
  endtask

  task automatic test_error_log();
    logic [31:0] rdata;
    logic [NUM_ERR_SOURCES-1:0] sources;
    apb_write('h0014, 32'h1);
    idle(QuietCycles);
    check(!irq, "irq with an empty log");

    // PORT of the head entry
    apb_read('h0024, rdata);
    check(rdata == '0, "ERRLOG_INFO not zero with an empty log");
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      #1;
      all_evt_error[ERR_SRC_MEM] = random_error(ERR_SRC_MEM);
      all_evt_error[ERR_SRC_MEM].cause = ERR_MEM_WRITE;
      all_evt_error[ERR_SRC_MEM].port = PORT_W'(port);
      @(posedge clk);
      #1 all_evt_error = '0;
    end
    idle(QuietCycles);
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      apb_read('h0024, rdata);
      check(rdata[31] && rdata[27:24] == ERR_MEM_WRITE && rdata[16] == 1'(port), $sformatf(
            "ERRLOG_INFO %h for a memory error of port %0d", rdata, port));
      apb_write('h0030, '0);
    end
    apb_read('h0024, rdata);
    check(rdata == '0, "ERRLOG_INFO not zero after the port entries were popped");

    // Priority: one cycle with several sources
    sources = '0;
    sources[ERR_SRC_CREDIT+4] = 1'b1;
    sources[ERR_SRC_MEM] = 1'b1;
    sources[ERR_SRC_SLICE_RSP+2] = 1'b1;
    raise_errors(sources);
    sources = '0;
    sources[ERR_SRC_SLICE_RSP+9] = 1'b1;
    sources[ERR_SRC_CREDIT] = 1'b1;
    raise_errors(sources);
    raise_errors(NUM_ERR_SOURCES'(1) << ERR_SRC_SIDEBAND);
    idle(QuietCycles);
    check(irq, "irq not raised by a non-empty log");
    read_log_entry(1'b1);
    read_log_entry(1'b1);
    read_log_entry(1'b0);

    // Overflow: twenty single errors on consecutive cycles
    for (int k = 0; k < 20; k++) begin
      raise_errors(NUM_ERR_SOURCES'(1) << $urandom_range(NUM_ERR_SOURCES - 1));
    end
    idle(QuietCycles);
    apb_read('h0020, rdata);
    for (int k = 0; k < ERRLOG_DEPTH + 2; k++) read_log_entry(1'b1);
    idle(QuietCycles);
    check(!irq, "irq held after the log was emptied");

    // Errors while popping. Which errors meet a full log here depends on
    // cycle timing that the specification leaves free, so the log is checked
    // by conservation and by order instead.
    apb_write('h0020, '0);
    free_candidates.delete();
    free_arrivals = 0;
    log_free = 1'b1;
    for (int k = 0; k < 60; k++) begin
      sources = '0;
      repeat ($urandom_range(3, 1)) sources[$urandom_range(NUM_ERR_SOURCES-1)] = 1'b1;
      fork
        raise_errors(sources);
        if (k % 3 != 2) apb_write('h0030, '0);
      join
    end
    idle(QuietCycles);
    check_free_log(40);

    // Saturation of LOST, then clear
    for (int cycle = 0; cycle < 2000; cycle++) begin
      #1;
      for (int k = 0; k < NUM_ERR_SOURCES; k++) all_evt_error[k] = random_error(k);
      @(posedge clk);
    end
    clear_events();
    idle(QuietCycles);
    apb_read('h0020, rdata);
    check(rdata[31:16] == 16'hFFFF, "LOST did not saturate");
    apb_write('h0020, '0);
    apb_read('h0020, rdata);
    for (int k = 0; k < ERRLOG_DEPTH; k++) read_log_entry(1'b1);
  endtask

  // Random transfers while the in-flight counts change at random. Events
  // stay idle so every read sees settled counters and log.
  task automatic test_random();
    logic [31:0] rdata;
    bit error;
    bit running;
    int address;
    int pick;
    running = 1'b1;
    fork
      begin
        for (int n = 0; n < RandomTransfers; n++) begin
          pick = $urandom_range(99);
          if (pick < 4) begin
            // One or two flipped bits for the next tag-table write
            apb_write('h0070, 32'(1) << $urandom_range(31));
            apb_write('h0074, ($urandom_range(1) == 0) ? '0 : 32'(1) << $urandom_range(6));
            continue;
          end
          if (pick < 8) begin
            address = 'h000C;
          end else if (pick < 20) begin
            address = unmapped_address();
          end else if (pick < 60) begin
            address = mapped_addresses[$urandom_range(mapped_addresses.size()-1)];
          end else begin
            // The control, bank, partition, regulator, counter, window and scope registers
            address = mapped_addresses[$urandom_range(NumControl+2*NumBankWords+NumPartitionWords*
                                                      NUM_PARTITIONS+NumWindowWords*NUM_WINDOWS
                                                      +NumScopeAddresses*NUM_SCOPES-1)];
          end
          apb_access(1'($urandom), address, (address == 'h000C) ? 32'($urandom_range(1)) : $urandom,
                     rdata, error);
          if ($urandom_range(3) == 0) idle($urandom_range(3));
        end
        running = 1'b0;
      end
      while (running) begin
        @(posedge clk);
        #1;
        for (int b = 0; b < NUM_BANKS; b++) begin
          if ($urandom_range(19) == 0) begin
            inflight_count[b] = ($urandom_range(1) == 0) ? '0 : 8'($urandom_range(128, 1));
          end
        end
        scope_error_set = ($urandom_range(7) == 0) ? $urandom : '0;
      end
    join
    #1;
    inflight_count  = '0;
    scope_error_set = '0;
  endtask

  // TAG-TABLE ECC
  task automatic lookup_event(input bit corrected, input bit uncorrectable, input tag_ref_t tag);
    #1;
    cls_rgs_ecc = '{corrected, uncorrectable};
    lookup_tag  = tag;
    @(posedge clk);
    #1 cls_rgs_ecc = '0;
  endtask

  task automatic expect_ecc_status(input logic [31:0] expected, input string step);
    logic [31:0] rdata;
    apb_read('h0060, rdata);
    check(rdata == expected, $sformatf("%s: ECC_STATUS %h, expected %h", step, rdata, expected));
  endtask

  // Writes entry index through a pending mask and reads it back
  task automatic inject_and_read(input int index, input logic [38:0] mask, input logic [31:0] entry,
                                 output logic [31:0] rdata, output bit error);
    apb_write('h0070, mask[31:0]);
    apb_write('h0074, 32'(mask[38:32]));
    apb_write('h4000 + 4 * index, entry);
    apb_access(1'b0, 'h4000 + 4 * index, '0, rdata, error);
  endtask

  task automatic test_ecc();
    logic [31:0] rdata;
    bit error;
    bit shadow;
    shadow = !rcf_all_active_bank;
    apb_write('h0060, 32'h3);
    apb_write('h0064, '0);
    apb_write('h0068, '0);
    apb_write('h0014, 32'hC);

    // Injection registers hold the mask until a tag-table write takes it
    apb_write('h0070, 32'h8000_0020);
    apb_write('h0074, 32'hFFFF_FF81);
    apb_read('h0070, rdata);
    check(rdata == 32'h8000_0020, $sformatf("ECC_INJECT_LO reads %h", rdata));
    apb_read('h0074, rdata);
    check(rdata == 32'h0000_0001, $sformatf("ECC_INJECT_HI reads %h", rdata));
    apb_write('h0070, 32'h0000_0020);
    apb_write('h0074, '0);

    // One data bit: corrected entry, CORRECTED with the shadow bank and index
    apb_write('h4000 + 4 * 100, 32'h5A5A_1234);
    apb_read('h0070, rdata);
    check(rdata == '0, "ECC_INJECT_LO not cleared by the tag-table write");
    apb_access(1'b0, 'h4000 + 4 * 100, '0, rdata, error);
    check(!error && rdata == 32'h5A5A_1234, $sformatf(
          "one flipped data bit: %h, error %0b", rdata, error));
    expect_ecc_status({16'b0, shadow, 1'b0, 10'd100, 4'b0001}, "corrected read");
    idle(3);
    check(irq, "no irq for a corrected word with its enable set");

    // One check bit: the stored entry comes back as written
    inject_and_read(101, 39'h10_0000_0000, 32'hFFFF_0000, rdata, error);
    check(!error && rdata == 32'hFFFF_0000, $sformatf(
          "one flipped check bit: %h, error %0b", rdata, error));
    expect_ecc_status({16'b0, shadow, 1'b0, 10'd101, 4'b0001}, "corrected check bit");

    // Two bits, data and data, data and check, check and check: PSLVERR, PRDATA 0
    inject_and_read(200, 39'h00_0000_0003, 32'h4000_1111, rdata, error);
    check(error && rdata == '0, $sformatf("two data bits: %h, error %0b", rdata, error));
    expect_ecc_status({shadow, 1'b0, 10'd200, 4'b0, shadow, 1'b0, 10'd101, 4'b0011},
                      "uncorrectable read");
    inject_and_read(201, 39'h01_8000_0000, 32'h4000_2222, rdata, error);
    check(error && rdata == '0, $sformatf("data and check bit: %h, error %0b", rdata, error));
    inject_and_read(202, 39'h41_0000_0000, 32'h0, rdata, error);
    check(error && rdata == '0, $sformatf("two check bits: %h, error %0b", rdata, error));
    expect_ecc_status({shadow, 1'b0, 10'd202, 4'b0, shadow, 1'b0, 10'd101, 4'b0011},
                      "uncorrectable check bits");

    // A clean rewrite repairs the word
    apb_write('h4000 + 4 * 200, 32'h4000_1111);
    apb_access(1'b0, 'h4000 + 4 * 200, '0, rdata, error);
    check(!error && rdata == 32'h4000_1111, "rewritten word still bad");

    // Errors found by reads are not counted
    apb_read('h0064, rdata);
    check(rdata == '0, $sformatf("ECC_CORRECTED counts APB reads: %h", rdata));
    apb_read('h0068, rdata);
    check(rdata == '0, $sformatf("ECC_UNCORRECTABLE counts APB reads: %h", rdata));

    // W1C of one flag keeps the other and both tags
    apb_write('h0060, 32'h1);
    expect_ecc_status({shadow, 1'b0, 10'd202, 4'b0, shadow, 1'b0, 10'd101, 4'b0010},
                      "W1C corrected");
    apb_write('h0060, 32'h2);
    expect_ecc_status({shadow, 1'b0, 10'd202, 4'b0, shadow, 1'b0, 10'd101, 4'b0000},
                      "W1C uncorrectable");
    idle(3);
    check(!irq, "irq held after both ECC flags were cleared");

    // Lookup events count, set the flags, and a set in the cycle of a W1C wins
    for (int k = 0; k < 200; k++) begin
      lookup_event(1'($urandom), 1'($urandom_range(3) == 0), tag_ref_t'($urandom));
      if ($urandom_range(3) == 0) idle($urandom_range(3, 1));
    end
    idle(2);
    apb_read('h0064, rdata);
    apb_read('h0068, rdata);
    apb_read('h0060, rdata);
    fork
      apb_write('h0060, 32'h3);
      begin
        @(posedge clk);
        lookup_event(1'b1, 1'b1, '{1'b1, 10'd777});
      end
    join
    expect_ecc_status({1'b1, 1'b0, 10'd777, 4'b0, 1'b1, 1'b0, 10'd777, 4'b0011},
                      "set in the cycle of a W1C");
    fork
      apb_write('h0064, 32'h0);
      begin
        @(posedge clk);
        lookup_event(1'b1, 1'b0, '{1'b0, 10'd3});
      end
    join
    apb_read('h0064, rdata);
    check(rdata == 32'd1, $sformatf("event in the cycle of a counter clear gives %0d", rdata));
    apb_write('h0068, 32'hFFFF_FFFF);
    apb_read('h0068, rdata);
    check(rdata == '0, $sformatf("ECC_UNCORRECTABLE after a clear: %h", rdata));

    // ERRLOG_TAG shows the head's bank and index for cause 9 only
    #1;
    all_evt_error[ERR_SRC_RESERVED] = '{
        1'b1,
        ERR_TAG_ECC_UNCORRECTABLE,
        1'b1,
        16'h1234,
        42'h155,
        '{1'b1, 10'h2A5},
        1'b0,
        5'd0,
        1'b0
    };
    all_evt_error[ERR_SRC_MEM] = '{
        1'b1,
        ERR_MEM_WRITE,
        1'b0,
        16'h5678,
        42'h2AA,
        '{1'b1, 10'h3FF},
        1'b0,
        5'd0,
        1'b0
    };
    @(posedge clk);
    clear_events();
    idle(QuietCycles);
    apb_read('h0034, rdata);
    check(rdata == 32'h0001_02A5, $sformatf("ERRLOG_TAG of an uncorrectable entry reads %h", rdata
          ));
    apb_write('h0030, '0);
    apb_read('h0034, rdata);
    check(rdata == '0, $sformatf("ERRLOG_TAG with an empty log reads %h", rdata));
    apb_write('h0020, '0);
    #1;
    all_evt_error[ERR_SRC_RESERVED] = '{
        1'b1,
        ERR_RESERVED_ACTION,
        1'b1,
        16'h4321,
        42'h77,
        '{1'b1, 10'h155},
        1'b0,
        5'd0,
        1'b0
    };
    @(posedge clk);
    clear_events();
    idle(QuietCycles);
    apb_read('h0034, rdata);
    check(rdata == '0, $sformatf("ERRLOG_TAG of a reserved action reads %h", rdata));
    apb_write('h0030, '0);

    // A write refused by the lock leaves the mask pending
    inflight_count = {8'd2, 8'd2};
    apb_write('h000C, 32'h1);
    shadow = !rcf_all_active_bank;
    apb_write('h0070, 32'h0000_0400);
    apb_access(1'b1, 'h4000 + 4 * 300, 32'h1234_5678, rdata, error);
    check(error, "tag-table write while locked got no PSLVERR");
    apb_read('h0070, rdata);
    check(rdata == 32'h0000_0400, $sformatf("mask after a refused write reads %h", rdata));
    #1 inflight_count = '0;
    idle(4);
    apb_write('h4000 + 4 * 300, 32'h1234_5678);
    apb_read('h0070, rdata);
    check(rdata == '0, "mask pending after the write that took it");
    apb_access(1'b0, 'h4000 + 4 * 300, '0, rdata, error);
    check(!error && rdata == 32'h1234_5678, $sformatf("late injection read %h", rdata));
    expect_ecc_status({1'b1, 1'b0, 10'd777, 4'b0, shadow, 1'b0, 10'd300, 4'b0011},
                      "corrected after the lock");
    apb_write('h0060, 32'h3);
    apb_write('h0014, '0);
  endtask

  // The ECC counters are 32 bits wide. Each starts a few events below its
  // maximum, written into its flop by the testbench between the last edge in
  // reset and the first edge out of it, which the flop keeps. The registers
  // have no preset of their own.
  task automatic test_ecc_saturation();
    logic [31:0] rdata;
    #1 rst_n = 1'b0;
    clear_events();
    repeat (2) @(posedge clk);
    release_reset();
    #1;
    u_regs.u_ecc_corrected.count_q = 32'hFFFF_FFFC;
    u_regs.u_ecc_corrected.full_q = 1'b0;
    u_regs.u_ecc_uncorrectable.count_q = 32'hFFFF_FFFE;
    u_regs.u_ecc_uncorrectable.full_q = 1'b0;
    m_ecc_corrected = 32'hFFFF_FFFC;
    m_ecc_uncorrectable = 32'hFFFF_FFFE;
    apb_read('h0064, rdata);
    check(rdata == 32'hFFFF_FFFC, $sformatf("ECC_CORRECTED preset reads %h", rdata));
    for (int k = 0; k < 10; k++) begin
      lookup_event(1'b1, 1'b1, '{1'b0, 10'(k)});
      apb_read('h0064, rdata);
      apb_read('h0068, rdata);
    end
    check(rdata == 32'hFFFF_FFFF, $sformatf("ECC_UNCORRECTABLE stops at %h", rdata));
    apb_read('h0064, rdata);
    check(rdata == 32'hFFFF_FFFF, $sformatf("ECC_CORRECTED stops at %h", rdata));
    apb_write('h0064, 32'h1);
    apb_write('h0068, 32'h0);
    apb_read('h0064, rdata);
    check(rdata == '0, "ECC_CORRECTED not cleared after saturation");
    apb_read('h0068, rdata);
    check(rdata == '0, "ECC_UNCORRECTABLE not cleared after saturation");
    idle(SweepCycles + 2);
  endtask

  // BANDWIDTH REGULATORS
  task automatic throttle_event(input int partition);
    #1 cls_rgs_throttle = '{1'b1, PARTITION_W'(partition)};
    @(posedge clk);
    #1 cls_rgs_throttle = '0;
  endtask

  task automatic expect_read(input int address, input logic [31:0] expected, input string step);
    logic [31:0] rdata;
    bit error;
    apb_access(1'b0, address, '0, rdata, error);
    check(!error && rdata == expected, $sformatf(
          "%s: %h reads %h, error %0b, expected %h", step, address, rdata, error, expected));
  endtask

  task automatic test_regulator_settings();
    logic [31:0] rdata;
    bit error;
    bit shadow;
    regulator_part_t expected_part;

    // Reset values of both banks
    expect_read('h004C, '0, "REFILL_PERIOD after reset");
    expect_read('h005C, '0, "ACTIVE_REFILL_PERIOD after reset");
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      expect_read('h0300 + 4 * p, '0, "REGULATOR after reset");
      expect_read('h0380 + 4 * p, '0, "ACTIVE_REGULATOR after reset");
      expect_read('h0500 + 4 * p, '0, "THROTTLE_COUNT after reset");
    end

    // Reserved bits read 0
    apb_write('h004C, 32'hFFFF_FFFF);
    expect_read('h004C, 32'h0000_FFFF, "REFILL_PERIOD of all ones");
    apb_write('h0300 + 4 * 5, 32'hFFFF_FFFF);
    expect_read('h0300 + 4 * 5, 32'h8FFF_0FFF, "REGULATOR of all ones");
    apb_write('h0300 + 4 * 5, 32'h7000_F000);
    expect_read('h0300 + 4 * 5, '0, "REGULATOR of reserved bits only");

    // Shadow writes reach only the shadow bank until the commit
    shadow = !rcf_all_active_bank;
    apb_write('h004C, 32'h0000_0400);
    apb_write('h0300 + 4 * 7, 32'h8123_0045);
    apb_write('h0300 + 4 * 31, 32'h0010_0FFF);
    expect_read('h005C, stored(!shadow, 'h004C), "ACTIVE_REFILL_PERIOD before the commit");
    expect_read('h0380 + 4 * 7, stored(!shadow, 'h0300 + 4 * 7),
                "ACTIVE_REGULATOR[7] before the commit");
    expected_part = '{enable: 1'b1, burst: 12'h123, rate: 12'h045};
    check(rgs_all_bank_cfg[shadow].regulator.partitions[7] == expected_part, $sformatf(
          "REGULATOR[7] gives %p", rgs_all_bank_cfg[shadow].regulator.partitions[7]));
    check(rgs_all_bank_cfg[shadow].regulator.refill_period == 16'h0400, $sformatf(
          "REFILL_PERIOD gives %h", rgs_all_bank_cfg[shadow].regulator.refill_period));

    // Commit with lines in flight: the new settings are active, the shadow
    // bank is locked and active reads never wait or fail
    inflight_count[!shadow] = 8'd4;
    apb_write('h000C, 32'h1);
    check(rcf_all_active_bank == shadow, "commit did not flip the active bank");
    expect_read('h005C, 32'h0000_0400, "ACTIVE_REFILL_PERIOD after the commit");
    expect_read('h0380 + 4 * 7, 32'h8123_0045, "ACTIVE_REGULATOR[7] after the commit");
    expect_read('h0380 + 4 * 31, 32'h0010_0FFF, "ACTIVE_REGULATOR[31] after the commit");
    apb_access(1'b1, 'h0300 + 4 * 7, 32'h0, rdata, error);
    check(error, "REGULATOR write while locked got no PSLVERR");
    apb_access(1'b1, 'h004C, 32'h1, rdata, error);
    check(error, "REFILL_PERIOD write while locked got no PSLVERR");
    apb_access(1'b0, 'h0300 + 4 * 7, '0, rdata, error);
    check(error && rdata == '0, "REGULATOR read while locked");
    apb_access(1'b1, 'h0380 + 4 * 7, 32'h0, rdata, error);
    check(!error, "write to ACTIVE_REGULATOR got PSLVERR");
    expect_read('h0380 + 4 * 7, 32'h8123_0045, "ACTIVE_REGULATOR[7] after a write to it");

    // After the release the old bank is the shadow bank again
    #1 inflight_count = '0;
    idle(3);
    check(!rcf_all_shadow_locked, "lock held after the old bank drained");
    expect_read('h0300 + 4 * 7, stored(!shadow, 'h0300 + 4 * 7), "REGULATOR[7] after the release");
    apb_write('h0300 + 4 * 7, 32'h8001_0001);
    expect_read('h0300 + 4 * 7, 32'h8001_0001, "REGULATOR[7] written after the release");
    expect_read('h0380 + 4 * 7, 32'h8123_0045, "ACTIVE_REGULATOR[7] after a shadow write");
  endtask

  task automatic test_regulator_empty();
    logic [31:0] value;
    bit running;

    // Held input, read exactly
    for (int k = 0; k < 8; k++) begin
      value = $urandom;
      #1 cls_rgs_regulator_empty = value;
      idle(EmptyHistory);
      expect_read('h001C, value, "REGULATOR_EMPTY of a held status");
    end
    apb_write('h001C, 32'hFFFF_FFFF);
    expect_read('h001C, value, "REGULATOR_EMPTY after a write to it");

    // A new status every cycle, where the monitor allows cycles a-3 to a
    running = 1'b1;
    fork
      begin
        for (int k = 0; k < 200; k++) begin
          apb_read('h001C, value);
          if ($urandom_range(3) == 0) idle($urandom_range(3, 1));
        end
        running = 1'b0;
      end
      while (running) begin
        @(posedge clk);
        #1 cls_rgs_regulator_empty = $urandom;
      end
    join
    #1 cls_rgs_regulator_empty = '0;
    idle(EmptyHistory);
    expect_read('h001C, '0, "REGULATOR_EMPTY back to zero");
  endtask

  task automatic test_throttle_count();
    logic [31:0] rdata;
    int outcomes[2];

    // Random events, then every counter against the model
    for (int cycle = 0; cycle < CounterCycles; cycle++) begin
      #1 cls_rgs_throttle = '{1'($urandom), PARTITION_W'($urandom)};
      @(posedge clk);
    end
    clear_events();
    idle(CounterLatency);
    for (int p = 0; p < NUM_PARTITIONS; p++) apb_read('h0500 + 4 * p, rdata);

    // Any write clears its own counter only
    apb_write('h0500 + 4 * 3, 32'hFFFF_FFFF);
    expect_read('h0500 + 4 * 3, '0, "THROTTLE_COUNT[3] after a clear");
    apb_write('h0500 + 4 * 4, 32'h0);
    expect_read('h0500 + 4 * 4, '0, "THROTTLE_COUNT[4] after a clear");
    expect_read('h0500 + 4 * 5, m_throttle[5], "THROTTLE_COUNT[5] after clears of 3 and 4");

    // Back-to-back events on one partition
    for (int k = 0; k < 37; k++) throttle_event(3);
    idle(CounterLatency);
    expect_read('h0500 + 4 * 3, 32'd37, "THROTTLE_COUNT[3] after 37 events");
    expect_read('h0500 + 4 * 4, '0, "THROTTLE_COUNT[4] after events on 3");

    // Counting goes on at once after a clear
    apb_write('h0500 + 4 * 3, '0);
    idle(CounterLatency);
    for (int k = 0; k < 5; k++) begin
      throttle_event(3);
      idle(1);
    end
    idle(CounterLatency);
    expect_read('h0500 + 4 * 3, 32'd5, "THROTTLE_COUNT[3] after a clear and 5 events");

    // An event up to 8 cycles before the access phase of the clearing write
    // may count before or after the clear, so the monitor leaves this counter
    // to the checks below.
    throttle_free = 1'b1;
    for (int lead = 0; lead <= CounterLatency; lead++) begin
      apb_write('h0500 + 4 * 9, '0);
      idle(CounterLatency);
      fork
        begin
          idle(lead);
          apb_write('h0500 + 4 * 9, '0);
        end
        begin
          idle(1);
          throttle_event(9);
        end
      join
      idle(CounterLatency);
      apb_read('h0500 + 4 * 9, rdata);
      check(rdata inside {32'd0, 32'd1}, $sformatf(
            "event %0d cycles before a clear leaves THROTTLE_COUNT[9] at %0d", lead, rdata));
      outcomes[rdata[0]]++;
    end
    apb_write('h0500 + 4 * 9, '0);
    idle(CounterLatency);
    throttle_free = 1'b0;
    $display("event before a clear: counted before it %0d times, after it %0d times", outcomes[0],
             outcomes[1]);
    expect_read('h0500 + 4 * 9, '0, "THROTTLE_COUNT[9] after the last clear");
  endtask

  // As for the ECC counters, two counters start a few events below the
  // maximum by a write into their flops between the last edge in reset and
  // the first edge out of it.
  task automatic test_throttle_saturation();
    logic [31:0] rdata;
    #1 rst_n = 1'b0;
    clear_events();
    repeat (2) @(posedge clk);
    release_reset();
    #1;
    u_regs.u_event_counts.u_throttle.g_counter[2].u_counter.count_q = 32'hFFFF_FFFD;
    u_regs.u_event_counts.u_throttle.g_counter[2].u_counter.full_q = 1'b0;
    u_regs.u_event_counts.u_throttle.g_counter[30].u_counter.count_q = 32'hFFFF_FFFF;
    u_regs.u_event_counts.u_throttle.g_counter[30].u_counter.full_q = 1'b1;
    m_throttle[2] = 32'hFFFF_FFFD;
    m_throttle[30] = 32'hFFFF_FFFF;
    expect_read('h0500 + 4 * 2, 32'hFFFF_FFFD, "THROTTLE_COUNT[2] preset");
    for (int k = 0; k < 6; k++) begin
      throttle_event(2);
      throttle_event(30);
    end
    idle(CounterLatency);
    expect_read('h0500 + 4 * 2, 32'hFFFF_FFFF, "THROTTLE_COUNT[2] past its maximum");
    expect_read('h0500 + 4 * 30, 32'hFFFF_FFFF, "THROTTLE_COUNT[30] past its maximum");
    apb_write('h0500 + 4 * 2, 32'h1);
    expect_read('h0500 + 4 * 2, '0, "THROTTLE_COUNT[2] cleared after saturation");
    expect_read('h0500 + 4 * 30, 32'hFFFF_FFFF, "THROTTLE_COUNT[30] after the clear of 2");
    throttle_event(2);
    idle(CounterLatency);
    expect_read('h0500 + 4 * 2, 32'd1, "THROTTLE_COUNT[2] counting after saturation");
    apb_write('h0500 + 4 * 30, '0);
    idle(SweepCycles + 2);
  endtask

  // SCOPES
  // Fields of one scope entry from its four written words
  function automatic scope_t scope_from_words(input logic [31:0] words[NumScopeWords]);
    scope_t entry;
    entry.rid_value = words[0][15:0];
    entry.rid_mask = words[0][31:16];
    entry.pasid_value = words[1][19:0];
    entry.pasid_mask = words[2][19:0];
    entry.valid = words[3][31];
    entry.steer_mode = steer_mode_e'(words[3][29:28]);
    entry.tag_size = words[3][26:16];
    entry.tag_base = words[3][9:0];
    return entry;
  endfunction

  task automatic expect_scope(input int address, input logic [31:0] words[NumScopeWords],
                              input string step);
    expect_read(address, words[0], {step, ", RID"});
    expect_read(address + 4, words[1] & PasidMask, {step, ", PASID"});
    expect_read(address + 8, words[2] & PasidMask, {step, ", PASID mask"});
    expect_read(address + 12, words[3] & ScopeCtrlMask, {step, ", CTRL"});
  endtask

  task automatic test_scope_table();
    logic [31:0] rdata;
    bit error;
    bit shadow;
    logic [31:0] zero_words[NumScopeWords];
    logic [31:0] first[NUM_SCOPES][NumScopeWords];
    logic [31:0] second[NumScopeWords];
    scope_t expected;
    scope_t [NUM_SCOPES-1:0] held;

    pulse_reset(2);
    idle(SweepCycles + 2);
    zero_words = '{default: '0};

    // Both banks reset with every entry invalid and all fields zero
    for (int s = 0; s < NUM_SCOPES; s++) begin
      expect_scope('h0C00 + 16 * s, zero_words, $sformatf("scope %0d after reset", s));
      expect_scope('h0E00 + 16 * s, zero_words, $sformatf("active scope %0d after reset", s));
    end
    check(rgs_all_bank_cfg[0].scopes == '0 && rgs_all_bank_cfg[1].scopes == '0,
          "scope tables not zero after reset");

    // Reserved bits read 0
    shadow = !rcf_all_active_bank;
    for (int k = 0; k < NumScopeWords; k++) apb_write('h0C00 + 16 * 4 + 4 * k, 32'hFFFF_FFFF);
    expect_read('h0C00 + 16 * 4, 32'hFFFF_FFFF, "SCOPE_RID[4] of all ones");
    expect_read('h0C04 + 16 * 4, 32'h000F_FFFF, "SCOPE_PASID[4] of all ones");
    expect_read('h0C08 + 16 * 4, 32'h000F_FFFF, "SCOPE_PASID_MASK[4] of all ones");
    expect_read('h0C0C + 16 * 4, 32'hB7FF_03FF, "SCOPE_CTRL[4] of all ones");
    expected = '{
        valid: 1'b1,
        steer_mode: STEER_OFF,
        tag_base: 10'h3FF,
        tag_size: 11'h7FF,
        rid_value: 16'hFFFF,
        rid_mask: 16'hFFFF,
        pasid_value: 20'hF_FFFF,
        pasid_mask: 20'hF_FFFF
    };
    check(rgs_all_bank_cfg[shadow].scopes[4] == expected, $sformatf(
          "scope 4 of all ones gives %p", rgs_all_bank_cfg[shadow].scopes[4]));
    apb_write('h0C04 + 16 * 4, 32'hFFF0_0000);
    apb_write('h0C08 + 16 * 4, 32'hFFF0_0000);
    apb_write('h0C0C + 16 * 4, 32'h4800_FC00);
    expect_read('h0C04 + 16 * 4, '0, "SCOPE_PASID[4] of reserved bits only");
    expect_read('h0C08 + 16 * 4, '0, "SCOPE_PASID_MASK[4] of reserved bits only");
    expect_read('h0C0C + 16 * 4, '0, "SCOPE_CTRL[4] of reserved bits only");

    // Every entry written with its own values, which stay in the shadow bank
    for (int s = 0; s < NUM_SCOPES; s++) begin
      for (int k = 0; k < NumScopeWords; k++) begin
        first[s][k] = $urandom;
        apb_write('h0C00 + 16 * s + 4 * k, first[s][k]);
      end
    end
    for (int s = 0; s < NUM_SCOPES; s++) begin
      expect_scope('h0C00 + 16 * s, first[s], $sformatf("scope %0d written", s));
      expect_scope('h0E00 + 16 * s, zero_words, $sformatf("active scope %0d before the commit", s));
      check(rgs_all_bank_cfg[shadow].scopes[s] == scope_from_words(first[s]), $sformatf(
            "scope %0d gives %p", s, rgs_all_bank_cfg[shadow].scopes[s]));
      check(rgs_all_bank_cfg[!shadow].scopes[s] == '0, $sformatf(
            "active scope %0d changed by a shadow write", s));
    end

    // Commit with old-epoch lines in flight: the written entries are active
    // and the old bank is locked
    inflight_count[!shadow] = 8'd6;
    apb_write('h000C, 32'h1);
    check(rcf_all_active_bank == shadow, "commit did not flip the active bank");
    for (int s = 0; s < NUM_SCOPES; s++) begin
      expect_scope('h0E00 + 16 * s, first[s], $sformatf("active scope %0d after the commit", s));
    end

    // Locked accesses are refused and change nothing
    held = rgs_all_bank_cfg[!shadow].scopes;
    for (int k = 0; k < NumScopeWords; k++) begin
      apb_access(1'b1, 'h0C00 + 16 * 9 + 4 * k, 32'hFFFF_FFFF, rdata, error);
      check(error, $sformatf("scope word %0d write while locked got no PSLVERR", k));
      apb_access(1'b0, 'h0C00 + 16 * 9 + 4 * k, '0, rdata, error);
      check(error && rdata == '0, $sformatf(
            "scope word %0d read while locked: %h, error %0b", k, rdata, error));
    end
    check(rgs_all_bank_cfg[!shadow].scopes == held, "refused scope writes changed the old bank");
    check(rgs_all_bank_cfg[shadow].scopes[9] == scope_from_words(first[9]),
          "refused scope writes changed the active bank");

    // Active copies are read-only and never locked
    apb_access(1'b1, 'h0E0C + 16 * 9, 32'h0000_0000, rdata, error);
    check(!error, "write to ACTIVE_SCOPE_CTRL got PSLVERR");
    expect_scope('h0E00 + 16 * 9, first[9], "active scope 9 after a write to it");

    // After the release the shadow bank is the old active bank
    #1 inflight_count = '0;
    idle(3);
    check(!rcf_all_shadow_locked, "lock held after the old bank drained");
    for (int s = 0; s < NUM_SCOPES; s += 7) begin
      expect_scope('h0C00 + 16 * s, zero_words, $sformatf("scope %0d after the release", s));
    end

    // A second commit swaps the banks back
    for (int k = 0; k < NumScopeWords; k++) begin
      second[k] = $urandom;
      apb_write('h0C00 + 16 * 30 + 4 * k, second[k]);
    end
    expect_scope('h0E00 + 16 * 30, first[30], "active scope 30 before the second commit");
    apb_write('h000C, 32'h1);
    idle(3);
    check(!rcf_all_shadow_locked, "lock held after a commit with nothing in flight");
    expect_scope('h0E00 + 16 * 30, second, "active scope 30 after the second commit");
    expect_scope('h0E00 + 16 * 29, zero_words, "active scope 29 after the second commit");
    expect_scope('h0C00 + 16 * 30, first[30], "scope 30 after the second commit");
    check(rgs_all_bank_cfg[!shadow].scopes[30] == scope_from_words(second),
          "scope 30 not exported after the second commit");
  endtask

  task automatic test_scope_error();
    logic [31:0] rdata;
    int clears;

    // Bits set by classify read back, and a write clears exactly its ones
    clears = scope_clears_seen;
    #1 scope_error_set = 32'h8000_0421;
    @(posedge clk);
    #1 scope_error_set = '0;
    expect_read('h0038, 32'h8000_0421, "SCOPE_ERROR after three sets");
    apb_write('h0038, 32'h0000_0401);
    expect_read('h0038, 32'h8000_0020, "SCOPE_ERROR after clearing bits 0 and 10");
    apb_write('h0038, '0);
    expect_read('h0038, 32'h8000_0020, "SCOPE_ERROR after a write of zero");
    apb_write('h0038, 32'hFFFF_FFFF);
    expect_read('h0038, '0, "SCOPE_ERROR after clearing every bit");
    check(scope_clears_seen == clears + 3, "SCOPE_ERROR writes not seen by the monitor");

    // A set in the access cycle of a clear of the same bit keeps the bit
    #1 scope_error_set = 32'h0000_00A0;
    @(posedge clk);
    #1 scope_error_set = '0;
    fork
      apb_write('h0038, 32'h0000_00A0);
      begin
        @(posedge clk);
        #1 scope_error_set = 32'h0000_0020;
        @(posedge clk);
        #1 scope_error_set = '0;
      end
    join
    expect_read('h0038, 32'h0000_0020, "SCOPE_ERROR set in the cycle of its clear");

    // A set in the setup cycle of the clear is cleared by it
    fork
      apb_write('h0038, 32'h0001_0000);
      begin
        #1 scope_error_set = 32'h0001_0000;
        @(posedge clk);
        #1 scope_error_set = '0;
      end
    join
    expect_read('h0038, 32'h0000_0020, "SCOPE_ERROR set in the setup cycle of its clear");
    apb_write('h0038, 32'h0000_0020);
    expect_read('h0038, '0, "SCOPE_ERROR at the end");

    // ERRLOG_INFO names the scope of a SCOPE_RANGE entry
    #1;
    all_evt_error[ERR_SRC_SIDEBAND] = '{
        1'b1,
        ERR_SIDEBAND_SCOPE_RANGE,
        1'b1,
        16'hBEEF,
        42'h1,
        '0,
        1'b1,
        5'd21,
        1'b0
    };
    @(posedge clk);
    clear_events();
    idle(QuietCycles);
    expect_read('h0024, 32'h8AD5_BEEF, "ERRLOG_INFO of a SCOPE_RANGE entry of scope 21");
    apb_write('h0030, '0);
    expect_read('h0024, '0, "ERRLOG_INFO after the SCOPE_RANGE entry was popped");

    // and of no other cause
    #1;
    all_evt_error[ERR_SRC_SIDEBAND] = '{1'b1, ERR_SIDEBAND_NO_TPH, 1'b0, 16'h1234, 42'h2, '0, 1'b0,
                                        5'd9, 1'b0};
    @(posedge clk);
    clear_events();
    idle(QuietCycles);
    expect_read('h0024, 32'h8200_1234, "ERRLOG_INFO of an unscoped NO_TPH entry that carries a scope");
    apb_write('h0030, '0);

    // SCOPED and READ of the causes that carry them, one entry at a time
    log_fields('{1'b1, ERR_SIDEBAND_NO_TPH, 1'b1, 16'h1234, 42'h3, '0, 1'b1, 5'd9, 1'b0},
               32'h82A5_1234, "scoped NO_TPH");
    log_fields('{1'b1, ERR_RESERVED_ACTION, 1'b0, 16'h0042, 42'h4, '0, 1'b1, 5'd31, 1'b1},
               32'h83FE_0042, "scoped RESERVED_ACTION of a read");
    log_fields('{1'b1, ERR_SIDEBAND_SCOPE_RANGE, 1'b1, 16'h7777, 42'h5, '0, 1'b1, 5'd0, 1'b1},
               32'h8A83_7777, "SCOPE_RANGE of scope 0 from a read");
    log_fields('{1'b1, ERR_SIDEBAND_ST_RANGE, 1'b0, 16'h0101, 42'h6, '0, 1'b0, 5'd0, 1'b1},
               32'h8102_0101, "ST_RANGE of a read");
    log_fields('{1'b1, ERR_TAG_ECC_UNCORRECTABLE, 1'b1, 16'h0202, 42'h7, '{1'b1, 10'h3}, 1'b0,
                 5'd0, 1'b1}, 32'h8903_0202, "TAG_ECC_UNCORRECTABLE of a read");
    log_fields('{1'b1, ERR_SIDEBAND_NO_TPH, 1'b0, 16'h0303, 42'h8, '0, 1'b0, 5'd0, 1'b1},
               32'h8202_0303, "unscoped NO_TPH of a read");
    // Causes without the fields read 0 in them, whatever the event carries
    log_fields('{1'b1, ERR_MEM_WRITE, 1'b1, 16'h0404, 42'h9, '0, 1'b1, 5'd17, 1'b1},
               32'h8801_0404, "memory write error marked scoped and read");
    log_fields('{1'b1, ERR_SLICE_RSP_TAG, 1'b0, 16'h0505, 42'h0, '0, 1'b1, 5'd5, 1'b1},
               32'h8500_0505, "slice response error marked scoped and read");
    log_fields('{1'b1, ERR_TAG_ECC_UNCORRECTABLE, 1'b0, 16'h0606, 42'h1, '0, 1'b1, 5'd6, 1'b0},
               32'h8900_0606, "TAG_ECC_UNCORRECTABLE marked scoped");
  endtask

  // Logs one sideband-source error and checks the head's ERRLOG_INFO
  task automatic log_fields(input err_event_t error, input logic [31:0] expected, input string step);
    #1 all_evt_error[ERR_SRC_SIDEBAND] = error;
    @(posedge clk);
    clear_events();
    idle(QuietCycles);
    expect_read('h0024, expected, {"ERRLOG_INFO of a ", step});
    apb_write('h0030, '0);
  endtask

  task automatic scope_event(input int scope);
    #1 cls_rgs_scope_count = '{1'b1, SCOPE_W'(scope)};
    @(posedge clk);
    #1 cls_rgs_scope_count = '0;
  endtask

  task automatic test_scope_count();
    logic [31:0] rdata;
    int outcomes[2];

    for (int s = 0; s < NUM_SCOPES; s++) apb_write('h0600 + 4 * s, '0);

    // Random events, then every counter against the model
    for (int cycle = 0; cycle < CounterCycles; cycle++) begin
      #1 cls_rgs_scope_count = '{1'($urandom), SCOPE_W'($urandom)};
      @(posedge clk);
    end
    clear_events();
    idle(CounterLatency);
    for (int s = 0; s < NUM_SCOPES; s++) apb_read('h0600 + 4 * s, rdata);

    // Any write clears its own counter only
    apb_write('h0600 + 4 * 3, 32'hFFFF_FFFF);
    expect_read('h0600 + 4 * 3, '0, "SCOPE_ERROR_COUNT[3] after a clear");
    apb_write('h0600 + 4 * 31, 32'h0);
    expect_read('h0600 + 4 * 31, '0, "SCOPE_ERROR_COUNT[31] after a clear");
    expect_read('h0600 + 4 * 4, m_scope_count[4], "SCOPE_ERROR_COUNT[4] after clears of 3 and 31");

    // Back-to-back events on one scope
    for (int k = 0; k < 41; k++) scope_event(3);
    idle(CounterLatency);
    expect_read('h0600 + 4 * 3, 32'd41, "SCOPE_ERROR_COUNT[3] after 41 events");
    expect_read('h0600 + 4 * 31, '0, "SCOPE_ERROR_COUNT[31] after events on 3");

    // Counting goes on at once after a clear
    apb_write('h0600 + 4 * 3, '0);
    idle(CounterLatency);
    for (int k = 0; k < 6; k++) begin
      scope_event(3);
      idle(1);
    end
    idle(CounterLatency);
    expect_read('h0600 + 4 * 3, 32'd6, "SCOPE_ERROR_COUNT[3] after a clear and 6 events");

    // An event up to 8 cycles before the clear may count either side of it
    scope_count_free = 1'b1;
    for (int lead = 0; lead <= CounterLatency; lead++) begin
      apb_write('h0600 + 4 * 9, '0);
      idle(CounterLatency);
      fork
        begin
          idle(lead);
          apb_write('h0600 + 4 * 9, '0);
        end
        begin
          idle(1);
          scope_event(9);
        end
      join
      idle(CounterLatency);
      apb_read('h0600 + 4 * 9, rdata);
      check(rdata inside {32'd0, 32'd1}, $sformatf(
            "event %0d cycles before a clear leaves SCOPE_ERROR_COUNT[9] at %0d", lead, rdata));
      outcomes[rdata[0]]++;
    end
    apb_write('h0600 + 4 * 9, '0);
    idle(CounterLatency);
    scope_count_free = 1'b0;
    $display("scope event before a clear: counted before it %0d times, after it %0d times",
             outcomes[0], outcomes[1]);
    expect_read('h0600 + 4 * 9, '0, "SCOPE_ERROR_COUNT[9] after the last clear");

    // An event in the access cycle of the clear counts after it
    scope_event(12);
    idle(CounterLatency);
    fork
      apb_write('h0600 + 4 * 12, '0);
      begin
        @(posedge clk);
        #1 cls_rgs_scope_count = '{1'b1, SCOPE_W'(12)};
        @(posedge clk);
        #1 cls_rgs_scope_count = '0;
      end
    join
    idle(CounterLatency);
    expect_read('h0600 + 4 * 12, 32'd1, "SCOPE_ERROR_COUNT[12] event in the clear's access cycle");
  endtask

  // Two counters start a few events below the maximum by a write into their
  // flops between the last edge in reset and the first edge out of it.
  task automatic test_scope_count_saturation();
    #1 rst_n = 1'b0;
    clear_events();
    repeat (2) @(posedge clk);
    release_reset();
    #1;
    u_regs.u_event_counts.u_scope_count.g_counter[2].u_counter.count_q = 32'hFFFF_FFFC;
    u_regs.u_event_counts.u_scope_count.g_counter[2].u_counter.full_q = 1'b0;
    u_regs.u_event_counts.u_scope_count.g_counter[31].u_counter.count_q = 32'hFFFF_FFFF;
    u_regs.u_event_counts.u_scope_count.g_counter[31].u_counter.full_q = 1'b1;
    m_scope_count[2] = 32'hFFFF_FFFC;
    m_scope_count[31] = 32'hFFFF_FFFF;
    expect_read('h0600 + 4 * 2, 32'hFFFF_FFFC, "SCOPE_ERROR_COUNT[2] preset");
    for (int k = 0; k < 7; k++) begin
      scope_event(2);
      scope_event(31);
    end
    idle(CounterLatency);
    expect_read('h0600 + 4 * 2, 32'hFFFF_FFFF, "SCOPE_ERROR_COUNT[2] past its maximum");
    expect_read('h0600 + 4 * 31, 32'hFFFF_FFFF, "SCOPE_ERROR_COUNT[31] past its maximum");
    apb_write('h0600 + 4 * 2, 32'h1);
    expect_read('h0600 + 4 * 2, '0, "SCOPE_ERROR_COUNT[2] cleared after saturation");
    expect_read('h0600 + 4 * 31, 32'hFFFF_FFFF, "SCOPE_ERROR_COUNT[31] after the clear of 2");
    scope_event(2);
    idle(CounterLatency);
    expect_read('h0600 + 4 * 2, 32'd1, "SCOPE_ERROR_COUNT[2] counting after saturation");
    apb_write('h0600 + 4 * 31, '0);
    idle(SweepCycles + 2);
  endtask

  // RULE_CTRL keeps VALID, SCOPE, CLASS and TAG_INDEX. With the TCAM read
  // data forced to all ones, only the register block decides the mask.
  task automatic test_rule_ctrl_mask();
    tcam_forced = 1'b1;
    force cls_rgs_tcam_rdata = '1;
    expect_read('h1000 + 64 * 5 + 4 * 8, RuleCtrlMask, "RULE_CTRL[5] of all-ones TCAM data");
    expect_read('h1000 + 64 * 5 + 4 * 3, 32'h0000_FFFF, "RULE_VALUE3[5] of all-ones TCAM data");
    expect_read('h1000 + 64 * 5 + 4 * 7, 32'h0000_FFFF, "RULE_MASK3[5] of all-ones TCAM data");
    expect_read('h1000 + 64 * 5 + 4 * 2, 32'hFFFF_FFFF, "RULE_VALUE2[5] of all-ones TCAM data");
    expect_read('h1000 + 64 * 5 + 4 * 9, DirMask, "RULE_DIR[5] of all-ones TCAM data");
    release cls_rgs_tcam_rdata;
    tcam_forced = 1'b0;
    idle(2);

    // Through the TCAM itself
    apb_write('h1000 + 64 * 12 + 4 * 8, 32'hFFFF_FFFF);
    expect_read('h1000 + 64 * 12 + 4 * 8, 32'h81F3_03FF, "RULE_CTRL[12] of all ones");
    apb_write('h1000 + 64 * 12 + 4 * 8, 32'h0125_0155);
    expect_read('h1000 + 64 * 12 + 4 * 8, 32'h0121_0155, "RULE_CTRL[12] with CLASS 1, SCOPE 18");
    apb_write('h1000 + 64 * 12 + 4 * 8, 32'h8002_0000);
    expect_read('h1000 + 64 * 12 + 4 * 8, 32'h8002_0000, "RULE_CTRL[12] with CLASS 2, SCOPE 0");
  endtask

  // READ HINTS
  // MODE.READ_HINT, WIN_DIR and RULE_DIR: reset values, read-back, the bank
  // tables they feed, the shadow lock and the commit
  task automatic test_read_hint_settings();
    logic [31:0] rdata;
    bit error;
    bit shadow;
    logic [31:0] window_dir[NUM_WINDOWS];
    logic [31:0] rule_dir[NUM_RULES];

    pulse_reset(2);
    idle(SweepCycles + 2);

    // Both banks reset with READ_HINT 0 and every rule and window at WRITE alone
    expect_read('h0040, '0, "MODE after reset");
    expect_read('h0050, '0, "ACTIVE_MODE after reset");
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      expect_read('h0814 + 32 * w, 32'h1, $sformatf("WIN_DIR[%0d] after reset", w));
    end
    for (int r = 0; r < NUM_RULES; r++) begin
      expect_read('h1024 + 64 * r, 32'h1, $sformatf("RULE_DIR[%0d] after reset", r));
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      check(!rgs_all_bank_cfg[b].mode.read_hint, $sformatf("bank %0d READ_HINT after reset", b));
      for (int w = 0; w < NUM_WINDOWS; w++) begin
        check(rgs_all_bank_cfg[b].windows[w].write_enable
              && !rgs_all_bank_cfg[b].windows[w].read_enable, $sformatf(
              "bank %0d window %0d enables after reset", b, w));
      end
    end

    // READ_HINT beside the other MODE fields, and reserved bits
    shadow = !rcf_all_active_bank;
    apb_write('h0040, 32'hFFFF_FFFF);
    expect_read('h0040, ModeMask, "MODE of all ones");
    check(rgs_all_bank_cfg[shadow].mode.read_hint, "MODE.READ_HINT did not reach the shadow bank");
    apb_write('h0040, 32'h0001_0000);
    expect_read('h0040, 32'h0001_0000, "MODE with READ_HINT alone");
    check(rgs_all_bank_cfg[shadow].mode == mode_cfg_t'{STEER_TPH, FALLBACK_MEMORY, 5'd0, 1'b1}, $sformatf(
          "MODE with READ_HINT alone gives %p", rgs_all_bank_cfg[shadow].mode));
    apb_write('h0040, 32'hFFFE_E0EC);
    expect_read('h0040, '0, "MODE of reserved bits only");
    apb_write('h0040, 32'h0001_0711);
    expect_read('h0050, '0, "ACTIVE_MODE before the commit");
    check(!rgs_all_bank_cfg[!shadow].mode.read_hint, "READ_HINT reached the active bank early");

    // Every window and rule direction with its own value
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      window_dir[w] = $urandom;
      apb_write('h0814 + 32 * w, window_dir[w]);
    end
    for (int r = 0; r < NUM_RULES; r++) begin
      rule_dir[r] = $urandom;
      apb_write('h1024 + 64 * r, rule_dir[r]);
    end
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      expect_read('h0814 + 32 * w, window_dir[w] & DirMask, $sformatf("WIN_DIR[%0d] written", w));
      check({rgs_all_bank_cfg[shadow].windows[w].read_enable,
             rgs_all_bank_cfg[shadow].windows[w].write_enable} == window_dir[w][1:0], $sformatf(
            "WIN_DIR[%0d] of %h gives read %0b write %0b", w, window_dir[w],
            rgs_all_bank_cfg[shadow].windows[w].read_enable,
            rgs_all_bank_cfg[shadow].windows[w].write_enable));
      check(rgs_all_bank_cfg[!shadow].windows[w].write_enable
            && !rgs_all_bank_cfg[!shadow].windows[w].read_enable, $sformatf(
            "WIN_DIR[%0d] reached the active bank", w));
    end
    for (int r = 0; r < NUM_RULES; r++) begin
      expect_read('h1024 + 64 * r, rule_dir[r] & DirMask, $sformatf("RULE_DIR[%0d] written", r));
    end

    // The commit makes them active, and the old bank is locked
    inflight_count[!shadow] = 8'd3;
    apb_write('h000C, 32'h1);
    expect_read('h0050, 32'h0001_0711, "ACTIVE_MODE after the commit");
    check(rgs_all_bank_cfg[shadow].mode.read_hint, "READ_HINT not active after the commit");
    apb_access(1'b1, 'h0040, 32'h0, rdata, error);
    check(error, "MODE write while locked got no PSLVERR");
    for (int k = 0; k < 2; k++) begin
      apb_access(1'b1, k == 0 ? 'h0814 + 32 * 6 : 'h1024 + 64 * 40, 32'h2, rdata, error);
      check(error, $sformatf("%s write while locked got no PSLVERR", k == 0 ? "WIN_DIR" : "RULE_DIR"));
      apb_access(1'b0, k == 0 ? 'h0814 + 32 * 6 : 'h1024 + 64 * 40, '0, rdata, error);
      check(error && rdata == '0, $sformatf("%s read while locked: %h, error %0b",
                                            k == 0 ? "WIN_DIR" : "RULE_DIR", rdata, error));
    end
    check(rgs_all_bank_cfg[!shadow].windows[6].write_enable
          && !rgs_all_bank_cfg[!shadow].windows[6].read_enable,
          "refused WIN_DIR write changed the old bank");
    #1 inflight_count = '0;
    idle(3);
    check(!rcf_all_shadow_locked, "lock held after the old bank drained");

    // The old bank is the shadow bank again, with its reset directions
    expect_read('h0814 + 32 * 6, 32'h1, "WIN_DIR[6] of the old bank");
    expect_read('h1024 + 64 * 40, 32'h1, "RULE_DIR[40] of the old bank");
    expect_read('h0040, '0, "MODE of the old bank");
    apb_write('h0814 + 32 * 6, 32'h2);
    apb_write('h1024 + 64 * 40, 32'h0);
    expect_read('h0814 + 32 * 6, 32'h2, "WIN_DIR[6] written after the release");
    expect_read('h1024 + 64 * 40, 32'h0, "RULE_DIR[40] written after the release");
    expect_read('h1024 + 64 * 41, 32'h1, "RULE_DIR[41] beside a written rule");
    check({rgs_all_bank_cfg[shadow].windows[6].read_enable,
           rgs_all_bank_cfg[shadow].windows[6].write_enable} == window_dir[6][1:0],
          "WIN_DIR[6] of the active bank changed by a shadow write");
  endtask

  // STATUS.HINT_DRAIN is exact to the access phase. The monitor compares bit 3
  // of every STATUS read with the input in that cycle.
  task automatic test_hint_drain();
    logic [31:0] rdata;
    bit running;
    int seen[2];

    seen = hint_drain_reads_seen;
    #1 mm_rgs_hint_drain = 1'b1;
    idle(2);
    expect_read('h0008, {28'b0, 1'b1, 3'(rdata_status_low())}, "STATUS with HINT_DRAIN held");

    // Rising in the access phase, and falling there
    fork
      apb_read('h0008, rdata);
      begin
        #1 mm_rgs_hint_drain = 1'b0;
        @(posedge clk);
        #1 mm_rgs_hint_drain = 1'b1;
      end
    join
    check(rdata[3], "HINT_DRAIN that rose in the access phase reads 0");
    fork
      apb_read('h0008, rdata);
      begin
        @(posedge clk);
        #1 mm_rgs_hint_drain = 1'b0;
      end
    join
    check(!rdata[3], "HINT_DRAIN that fell in the access phase reads 1");

    // A new value every cycle under back-to-back reads
    running = 1'b1;
    fork
      begin
        for (int k = 0; k < 300; k++) begin
          apb_read('h0008, rdata);
          if ($urandom_range(3) == 0) idle($urandom_range(2, 1));
        end
        running = 1'b0;
      end
      while (running) begin
        @(posedge clk);
        #1 mm_rgs_hint_drain = 1'($urandom);
      end
    join
    #1 mm_rgs_hint_drain = 1'b0;
    check(hint_drain_reads_seen[0] - seen[0] >= 100 && hint_drain_reads_seen[1] - seen[1] >= 100,
          $sformatf("HINT_DRAIN read %0d times as 0 and %0d times as 1",
                    hint_drain_reads_seen[0] - seen[0], hint_drain_reads_seen[1] - seen[1]));
    apb_write('h0008, 32'hFFFF_FFFF);
    expect_read('h0008, {29'b0, 3'(rdata_status_low())}, "STATUS after a write to it");
  endtask

  function automatic logic [2:0] rdata_status_low();
    return {m_locked, m_active, init_done};
  endfunction

  task automatic read_hint_event(input int partition);
    #1 mm_rgs_read_hint = '{1'b1, PARTITION_W'(partition)};
    @(posedge clk);
    #1 mm_rgs_read_hint = '0;
  endtask

  task automatic hint_dropped_event();
    #1 mm_rgs_hint_dropped = 1'b1;
    @(posedge clk);
    #1 mm_rgs_hint_dropped = 1'b0;
  endtask

  // One event of READ_HINT_COUNT[9] (address 'h0724) or of HINT_DROPPED
  task automatic hint_counter_event(input int address);
    if (address == 'h0078) hint_dropped_event();
    else read_hint_event((address - 'h0700) / 4);
  endtask

  // Clear rules of the Counters section for one counter: an event in the
  // access cycle of the clear counts after it, and one up to 8 cycles
  // before it counts on either side
  task automatic test_hint_counter_clear(input int address, input string name);
    logic [31:0] rdata;
    int outcomes[2];
    free_counter_address = address;
    for (int lead = 0; lead <= CounterLatency; lead++) begin
      apb_write(address, '0);
      idle(CounterLatency);
      fork
        begin
          idle(lead);
          apb_write(address, '0);
        end
        begin
          idle(1);
          hint_counter_event(address);
        end
      join
      idle(CounterLatency);
      apb_read(address, rdata);
      check(rdata inside {32'd0, 32'd1}, $sformatf(
            "event %0d cycles before a clear leaves %s at %0d", lead, name, rdata));
      outcomes[rdata[0]]++;
    end
    apb_write(address, '0);
    idle(CounterLatency);
    free_counter_address = -1;
    $display("%s event before a clear: counted before it %0d times, after it %0d times", name,
             outcomes[0], outcomes[1]);
    expect_read(address, '0, {name, " after the last clear"});

    // In the access cycle of the clear
    hint_counter_event(address);
    idle(CounterLatency);
    fork
      apb_write(address, '0);
      begin
        @(posedge clk);
        hint_counter_event(address);
      end
    join
    idle(CounterLatency);
    expect_read(address, 32'd1, {name, " event in the clear's access cycle"});
  endtask

  task automatic test_hint_counts();
    logic [31:0] rdata;

    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      expect_read('h0700 + 4 * p, '0, "READ_HINT_COUNT after reset");
    end
    expect_read('h0078, '0, "HINT_DROPPED after reset");

    // Random events on both, then every counter against the model
    for (int cycle = 0; cycle < CounterCycles; cycle++) begin
      #1;
      mm_rgs_read_hint = '{1'($urandom), PARTITION_W'($urandom)};
      mm_rgs_hint_dropped = ($urandom_range(3) == 0);
      @(posedge clk);
    end
    clear_events();
    idle(CounterLatency);
    for (int p = 0; p < NUM_PARTITIONS; p++) apb_read('h0700 + 4 * p, rdata);
    apb_read('h0078, rdata);
    check(rdata >= 32'd300, $sformatf("HINT_DROPPED %0d after random events", rdata));

    // Any write clears its own counter only, and the other banks keep theirs
    apb_write('h0700 + 4 * 3, 32'hFFFF_FFFF);
    expect_read('h0700 + 4 * 3, '0, "READ_HINT_COUNT[3] after a clear");
    expect_read('h0700 + 4 * 4, m_read_hint[4], "READ_HINT_COUNT[4] after a clear of 3");
    apb_write('h0078, 32'h0);
    expect_read('h0078, '0, "HINT_DROPPED after a clear");
    expect_read('h0700 + 4 * 4, m_read_hint[4], "READ_HINT_COUNT[4] after a clear of HINT_DROPPED");
    for (int k = 0; k < 11; k++) throttle_event(3);
    for (int k = 0; k < 13; k++) scope_event(3);
    for (int k = 0; k < 17; k++) read_hint_event(3);
    idle(CounterLatency);
    expect_read('h0700 + 4 * 3, 32'd17, "READ_HINT_COUNT[3] beside throttle and scope events");
    apb_write('h0700 + 4 * 3, '0);
    expect_read('h0500 + 4 * 3, m_throttle[3], "THROTTLE_COUNT[3] after a READ_HINT_COUNT clear");
    expect_read('h0600 + 4 * 3, m_scope_count[3], "SCOPE_ERROR_COUNT[3] after a READ_HINT_COUNT clear");
    apb_write('h0500 + 4 * 3, '0);
    apb_write('h0600 + 4 * 3, '0);
    expect_read('h0700 + 4 * 3, '0, "READ_HINT_COUNT[3] after the other clears");

    // Back-to-back events
    for (int k = 0; k < 29; k++) begin
      read_hint_event(31);
      hint_dropped_event();
    end
    idle(CounterLatency);
    expect_read('h0700 + 4 * 31, m_read_hint[31], "READ_HINT_COUNT[31] after back-to-back events");
    expect_read('h0078, 32'd29, "HINT_DROPPED after 29 events");

    test_hint_counter_clear('h0700 + 4 * 9, "READ_HINT_COUNT[9]");
    test_hint_counter_clear('h0078, "HINT_DROPPED");
  endtask

  // Two READ_HINT_COUNT counters and HINT_DROPPED start a few events below
  // the maximum by a write into their flops between the last edge in reset
  // and the first edge out of it.
  task automatic test_hint_count_saturation();
    #1 rst_n = 1'b0;
    clear_events();
    repeat (2) @(posedge clk);
    release_reset();
    #1;
    u_regs.u_event_counts.u_read_hint.g_counter[0].u_counter.count_q = 32'hFFFF_FFFD;
    u_regs.u_event_counts.u_read_hint.g_counter[0].u_counter.full_q = 1'b0;
    u_regs.u_event_counts.u_read_hint.g_counter[17].u_counter.count_q = 32'hFFFF_FFFF;
    u_regs.u_event_counts.u_read_hint.g_counter[17].u_counter.full_q = 1'b1;
    u_regs.u_event_counts.u_hint_dropped.count_q = 32'hFFFF_FFFE;
    u_regs.u_event_counts.u_hint_dropped.full_q = 1'b0;
    m_read_hint[0] = 32'hFFFF_FFFD;
    m_read_hint[17] = 32'hFFFF_FFFF;
    m_hint_dropped = 32'hFFFF_FFFE;
    expect_read('h0700, 32'hFFFF_FFFD, "READ_HINT_COUNT[0] preset");
    expect_read('h0078, 32'hFFFF_FFFE, "HINT_DROPPED preset");
    for (int k = 0; k < 6; k++) begin
      read_hint_event(0);
      read_hint_event(17);
      hint_dropped_event();
    end
    idle(CounterLatency);
    expect_read('h0700, 32'hFFFF_FFFF, "READ_HINT_COUNT[0] past its maximum");
    expect_read('h0700 + 4 * 17, 32'hFFFF_FFFF, "READ_HINT_COUNT[17] past its maximum");
    expect_read('h0078, 32'hFFFF_FFFF, "HINT_DROPPED past its maximum");
    apb_write('h0700, 32'h1);
    apb_write('h0078, 32'h5);
    expect_read('h0700, '0, "READ_HINT_COUNT[0] cleared after saturation");
    expect_read('h0078, '0, "HINT_DROPPED cleared after saturation");
    expect_read('h0700 + 4 * 17, 32'hFFFF_FFFF, "READ_HINT_COUNT[17] after the clear of 0");
    read_hint_event(0);
    hint_dropped_event();
    idle(CounterLatency);
    expect_read('h0700, 32'd1, "READ_HINT_COUNT[0] counting after saturation");
    expect_read('h0078, 32'd1, "HINT_DROPPED counting after saturation");
    apb_write('h0700 + 4 * 17, '0);
    idle(SweepCycles + 2);
  endtask

  // A transfer raised while reset is held. With release_in_setup set, reset
  // ends right after the setup phase, otherwise one access-phase cycle later.
  task automatic access_across_reset(input bit write, input int address, input logic [31:0] wdata,
                                     input bit release_in_setup, output logic [31:0] rdata,
                                     output bit error);
    int cycles;
    #1;
    rst_n = 1'b0;
    clear_events();
    drive_setup(write, address, wdata);
    @(posedge clk);
    if (!release_in_setup) begin
      #1 apb_penable = 1'b1;
      @(posedge clk);
    end
    #1;
    apb_penable = 1'b1;
    rst_n = 1'b1;

    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
    end while (!apb_pready && cycles < SweepCycles + 10);
    rdata = apb_prdata;
    error = apb_pslverr;
    check(apb_pready, $sformatf("%h held across the reset release never completed", address));
    // The first edge after rst_n rises releases the units, and the transfer
    // completes at the end of their second cycle out of reset.
    if (address < 'h4000 || address >= 'h5000) begin
      check(
          cycles == 3, $sformatf(
          "%h held across the reset release completed on edge %0d after rst_n rose", address, cycles
          ));
    end
    #1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic test_reset_release();
    logic [31:0] rdata;
    bit error;
    for (int release_in_setup = 0; release_in_setup < 2; release_in_setup++) begin
      // Writes, read back in normal transfers
      access_across_reset(1'b1, 'h1000 + 64 * 3 + 4 * 8, 32'h8000_0155, 1'(release_in_setup), rdata,
                          error);
      check(!error, "RULE_CTRL[3] write across the reset release got PSLVERR");
      apb_read('h1000 + 64 * 3 + 4 * 8, rdata);
      check(rdata == 32'h8000_0155, $sformatf(
            "RULE_CTRL[3] written across the reset release reads %h", rdata));

      access_across_reset(1'b1, 'h4000 + 4 * 37, 32'h40A3_00F0, 1'(release_in_setup), rdata, error);
      check(!error, "TAG_ENTRY[37] write across the reset release got PSLVERR");
      apb_read('h4000 + 4 * 37, rdata);
      check(rdata == 32'h40A3_00F0, $sformatf(
            "TAG_ENTRY[37] written across the reset release reads %h", rdata));

      access_across_reset(1'b1, 'h0100 + 8 * 5, 32'h0000_0F0F, 1'(release_in_setup), rdata, error);
      check(!error, "PART_WAYS[5] write across the reset release got PSLVERR");
      apb_read('h0100 + 8 * 5, rdata);
      check(rdata == 32'h0000_0F0F, $sformatf(
            "PART_WAYS[5] written across the reset release reads %h", rdata));

      // Reads with their reset values
      access_across_reset(1'b0, 'h0000, '0, 1'(release_in_setup), rdata, error);
      check(!error && rdata == 32'h4253_5355, $sformatf(
            "ID read across the reset release: %h, error %0b", rdata, error));
      access_across_reset(1'b0, 'h0004, '0, 1'(release_in_setup), rdata, error);
      check(!error && rdata == VersionValue, $sformatf(
            "VERSION read across the reset release: %h, error %0b", rdata, error));
      access_across_reset(1'b0, 'h0044, '0, 1'(release_in_setup), rdata, error);
      check(!error && rdata == 32'h7654_3210, $sformatf(
            "CLUSTER_MAP_LO read across the reset release: %h, error %0b", rdata, error));
      access_across_reset(1'b0, 'h0100 + 8 * 5, '0, 1'(release_in_setup), rdata, error);
      check(!error && rdata == 32'h0000_FFFF, $sformatf(
            "PART_WAYS[5] read across the reset release: %h, error %0b", rdata, error));

      // Unmapped
      access_across_reset(1'b0, 'h006C, '0, 1'(release_in_setup), rdata, error);
      check(error && rdata == '0, $sformatf(
            "unmapped read across the reset release: %h, error %0b", rdata, error));
      access_across_reset(1'b1, 'h003C, 32'hFFFF_FFFF, 1'(release_in_setup), rdata, error);
      check(error, "unmapped write across the reset release got no PSLVERR");
    end
    idle(SweepCycles + 2);
    read_all();
  endtask

  // ABANDONED TRANSFERS
  // A setup phase, access_cycles cycles of access phase, then PSEL low for
  // one cycle. Address, direction and data stay on the bus with PSEL low, as
  // a bridge may leave them, so an action that missed PSEL would fire.
  task automatic apb_abandon(input bit write, input int address, input logic [31:0] wdata,
                             input int access_cycles);
    #1;
    drive_setup(write, address, wdata);
    @(posedge clk);
    repeat (access_cycles) begin
      #1 apb_penable = 1'b1;
      @(posedge clk);
      check(!apb_pready, $sformatf("%h completed before it was abandoned", address));
    end
    #1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    abandons_driven++;
    @(posedge clk);
  endtask

  task automatic test_abandoned_transfers();
    logic [31:0] rdata;
    logic [31:0] first_value;
    logic [31:0] second_value;
    bit active;
    int issues_before;
    int address;

    #1 inflight_count = '0;
    idle(3);

    // COMMIT
    apb_write('h0010, 32'h2);
    active = m_active;
    apb_abandon(1'b1, 'h000C, 32'h1, 0);
    idle(3);
    apb_read('h0008, rdata);
    check(rdata[2:0] == {1'b0, active, 1'b1}, $sformatf(
          "STATUS %h after an abandoned COMMIT, active bank was %0b", rdata, active));
    apb_read('h0010, rdata);
    check(!rdata[1], "COMMIT_DONE set after an abandoned COMMIT");
    apb_write('h000C, 32'h1);
    idle(3);
    apb_read('h0008, rdata);
    check(rdata[2:0] == {1'b0, !active, 1'b1}, $sformatf(
          "STATUS %h after a COMMIT, active bank was %0b", rdata, active));

    // IRQ_STATUS W1C and IRQ_ENABLE
    apb_read('h0010, rdata);
    check(rdata[1], "COMMIT_DONE not set after a COMMIT");
    apb_abandon(1'b1, 'h0010, 32'h2, 0);
    apb_read('h0010, rdata);
    check(rdata[1], "COMMIT_DONE cleared by an abandoned write");
    apb_write('h0010, 32'h2);
    apb_read('h0010, rdata);
    check(!rdata[1], "COMMIT_DONE held after a clearing write");
    apb_write('h0014, '0);
    apb_abandon(1'b1, 'h0014, 32'hF, 0);
    expect_read('h0014, '0, "IRQ_ENABLE after an abandoned write");
    apb_write('h0014, 32'h5);
    expect_read('h0014, 32'h5, "IRQ_ENABLE after a write");
    apb_write('h0014, '0);

    // Shadow registers
    foreach (AbandonAddresses[k]) begin
      address = AbandonAddresses[k];
      first_value = $urandom;
      second_value = ~first_value;
      apb_write(address, first_value);
      apb_abandon(1'b1, address, second_value, 0);
      expect_read(address, first_value & field_mask(address),
                  "shadow register after an abandoned write");
      apb_write(address, second_value);
      expect_read(address, second_value & field_mask(address), "shadow register after a write");
    end

    // ECC_CORRECTED and the CORRECTED flag
    apb_write('h0064, '0);
    repeat (3) lookup_event(1'b1, 1'b0, '{1'b1, 10'd77});
    expect_read('h0064, 32'd3, "ECC_CORRECTED after 3 lookup events");
    apb_abandon(1'b1, 'h0064, '0, 0);
    expect_read('h0064, 32'd3, "ECC_CORRECTED after an abandoned clear");
    apb_write('h0064, '0);
    expect_read('h0064, '0, "ECC_CORRECTED after a clear");
    apb_read('h0060, rdata);
    check(rdata[0] && rdata[15] && rdata[13:4] == 10'd77, $sformatf(
          "ECC_STATUS %h after corrected lookups of bank 1 entry 77", rdata));
    apb_abandon(1'b1, 'h0060, 32'h1, 0);
    apb_read('h0060, rdata);
    check(rdata[0], "CORRECTED cleared by an abandoned write");
    apb_write('h0060, 32'h3);
    apb_read('h0060, rdata);
    check(rdata[1:0] == '0, "ECC_STATUS flags held after a clearing write");

    // THROTTLE_COUNT
    apb_write('h0500 + 4 * 6, '0);
    idle(CounterLatency);
    repeat (4) throttle_event(6);
    idle(CounterLatency);
    expect_read('h0500 + 4 * 6, 32'd4, "THROTTLE_COUNT[6] after 4 events");
    apb_abandon(1'b1, 'h0500 + 4 * 6, 32'hFFFF_FFFF, 0);
    idle(CounterLatency);
    expect_read('h0500 + 4 * 6, 32'd4, "THROTTLE_COUNT[6] after an abandoned clear");
    apb_write('h0500 + 4 * 6, 32'hFFFF_FFFF);
    expect_read('h0500 + 4 * 6, '0, "THROTTLE_COUNT[6] after a clear");

    // LOST clear and ERRLOG_POP, from a full log
    apb_read('h0020, rdata);
    repeat (int'(rdata[4:0])) apb_write('h0030, '0);
    apb_write('h0020, '0);
    for (int k = 0; k < ERRLOG_DEPTH + 2; k++) begin
      raise_errors(NUM_ERR_SOURCES'(1) << (k % NUM_ERR_SOURCES));
    end
    idle(QuietCycles);
    expect_read('h0020, {16'd2, 11'b0, 5'(ERRLOG_DEPTH)}, "ERRLOG_STATUS with a full log");
    apb_abandon(1'b1, 'h0020, '0, 0);
    expect_read('h0020, {16'd2, 11'b0, 5'(ERRLOG_DEPTH)}, "ERRLOG_STATUS after an abandoned write");
    apb_write('h0020, '0);
    expect_read('h0020, {16'd0, 11'b0, 5'(ERRLOG_DEPTH)}, "ERRLOG_STATUS after a write");
    first_value = expected_info(m_log[0]);
    apb_abandon(1'b1, 'h0030, '0, 0);
    expect_read('h0020, {16'd0, 11'b0, 5'(ERRLOG_DEPTH)},
                "ERRLOG_STATUS after an abandoned ERRLOG_POP");
    expect_read('h0024, first_value, "ERRLOG_INFO after an abandoned ERRLOG_POP");
    apb_write('h0030, '0);
    expect_read('h0020, {16'd0, 11'b0, 5'(ERRLOG_DEPTH - 1)}, "ERRLOG_STATUS after ERRLOG_POP");
    repeat (ERRLOG_DEPTH - 1) apb_write('h0030, '0);
    expect_read('h0020, '0, "ERRLOG_STATUS after the log was emptied");

    // TAG_ENTRY read abandoned in its wait state
    apb_write('h4000 + 4 * 300, 32'h1234_5678);
    apb_abandon(1'b0, 'h4000 + 4 * 300, '0, 1);
    expect_read('h4000 + 4 * 300, 32'h1234_5678, "TAG_ENTRY[300] after an abandoned read");
    apb_read('h0060, rdata);
    check(rdata[1:0] == '0, $sformatf("ECC_STATUS %h after clean reads of TAG_ENTRY[300]", rdata));

    // TAG_ENTRY read of a corrected word abandoned after its setup phase.
    // CORRECTED is set exactly when the read reached the table.
    apb_write('h0070, 32'h0000_0100);
    apb_write('h4000 + 4 * 301, 32'h0BAD_F00D);
    issues_before = abandoned_issues_seen;
    apb_abandon(1'b0, 'h4000 + 4 * 301, '0, 0);
    idle(1);
    apb_read('h0060, rdata);
    check(rdata[0] == (abandoned_issues_seen > issues_before), $sformatf(
          "ECC_STATUS %h after an abandoned read of a corrected word, %0d accesses issued",
          rdata,
          abandoned_issues_seen - issues_before
          ));
    apb_write('h0060, 32'h3);
    expect_read('h4000 + 4 * 301, 32'h0BAD_F00D, "TAG_ENTRY[301] after an abandoned read");
    apb_write('h0060, 32'h3);

    // TAG_ENTRY write abandoned after its setup phase, with a mask pending.
    // The write and its mask go together or not at all, and the flipped bit
    // is corrected on the way back.
    apb_write('h4000 + 4 * 302, 32'h0000_1111);
    apb_write('h0070, 32'h0000_0001);
    issues_before = abandoned_issues_seen;
    apb_abandon(1'b1, 'h4000 + 4 * 302, 32'h0000_2222, 0);
    apb_read('h0070, first_value);
    apb_read('h4000 + 4 * 302, second_value);
    apb_read('h0060, rdata);
    if (abandoned_issues_seen > issues_before) begin
      check(first_value == '0 && second_value == 32'h0000_2222 && rdata[0], $sformatf(
            "abandoned TAG_ENTRY[302] write reached the table: mask %h, entry %h, ECC_STATUS %h",
            first_value,
            second_value,
            rdata
            ));
    end else begin
      check(first_value == 32'h0000_0001 && second_value == 32'h0000_1111 && !rdata[0], $sformatf(
            "abandoned TAG_ENTRY[302] write dropped: mask %h, entry %h, ECC_STATUS %h",
            first_value,
            second_value,
            rdata
            ));
    end
    apb_write('h0070, '0);
    apb_write('h0060, 32'h3);
    apb_write('h4000 + 4 * 302, 32'h0000_2222);
    expect_read('h4000 + 4 * 302, 32'h0000_2222, "TAG_ENTRY[302] after a write");

    // TAG_ENTRY writes abandoned during the sweep, one left pending and one
    // followed by another transfer
    pulse_reset(3);
    apb_abandon(1'b1, 'h4000 + 4 * 700, 32'h0070_0700, 0);
    idle(SweepCycles + 2);
    apb_read('h4000 + 4 * 700, rdata);
    check(rdata inside {32'h0, 32'h0070_0700}, $sformatf(
          "TAG_ENTRY[700] after a write abandoned in the sweep: %h", rdata));
    apb_write('h4000 + 4 * 700, 32'h0700_0070);
    expect_read('h4000 + 4 * 700, 32'h0700_0070, "TAG_ENTRY[700] after a write");
    pulse_reset(3);
    apb_abandon(1'b1, 'h4000 + 4 * 701, 32'h0070_0701, 0);
    apb_read('h0000, rdata);
    idle(SweepCycles + 2);
    apb_read('h4000 + 4 * 701, rdata);
    check(rdata inside {32'h0, 32'h0070_0701}, $sformatf(
          "TAG_ENTRY[701] after a write abandoned in the sweep: %h", rdata));
    apb_write('h4000 + 4 * 701, 32'h0701_0070);
    expect_read('h4000 + 4 * 701, 32'h0701_0070, "TAG_ENTRY[701] after a write");

    check(abandons_seen == abandons_driven, $sformatf(
          "monitor saw %0d abandoned transfers, %0d driven", abandons_seen, abandons_driven));
  endtask

  // MAIN SEQUENCE
  initial begin
    logic [31:0] rdata;
    bit ignored_error;
    build_map();
    rst_n = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    inflight_count = '0;
    log_free = 1'b0;
    throttle_free = 1'b0;
    trk_rgs_stash = '0;
    trk_rgs_nack_fallback = '0;
    trk_rgs_redirect_fallback = '0;
    cls_rgs_fallback = '0;
    cls_rgs_throttle = '0;
    cls_rgs_scope_count = '0;
    mm_rgs_hint_drain = 1'b0;
    mm_rgs_hint_dropped = 1'b0;
    mm_rgs_read_hint = '0;
    free_counter_address = -1;
    scope_error_set = '0;
    scope_count_free = 1'b0;
    tcam_forced = 1'b0;
    cls_rgs_regulator_empty = '0;
    all_evt_error = '0;
    cls_rgs_ecc = '0;
    lookup_tag = '0;
    repeat (4) @(posedge clk);
    release_reset();

    test_first_access_and_sweep();
    idle(2);
    read_all();

    // Register behaviour, then unmapped addresses and a full readback
    write_all(1'b1);
    read_all();
    write_all(1'b0);
    read_all();
    for (int k = 0; k < 300; k++) begin
      apb_access(1'($urandom), unmapped_address(), $urandom, rdata, ignored_error);
    end
    foreach (HoleAddresses[k]) begin
      apb_access(1'b0, HoleAddresses[k], '0, rdata, ignored_error);
      apb_access(1'b1, HoleAddresses[k], $urandom, rdata, ignored_error);
    end
    read_all();

    $display("%0t: lock", $time);
    test_lock();
    $display("%0t: counters", $time);
    test_counters();
    $display("%0t: error log", $time);
    test_error_log();
    $display("%0t: random", $time);

    test_random();
    idle(3);
    read_all();

    // Reset with both banks written and events running, then an access in
    // the first cycle out of reset
    fork
      begin
        for (int cycle = 0; cycle < 60; cycle++) begin
          #1;
          trk_rgs_stash[cycle%NUM_SLICES] = '{1'b1, PARTITION_W'(cycle)};
          all_evt_error[cycle%NUM_ERR_SOURCES] = random_error(cycle % NUM_ERR_SOURCES);
          @(posedge clk);
        end
      end
      begin
        idle(20);
        apb_write('h000C, 32'h1);
        apb_write('h0100, 32'h0000_00FF);
        apb_access(1'b0, 'h0000, '0, rdata, ignored_error);
        pulse_reset(3);
        test_first_access_and_sweep();
      end
    join
    clear_events();
    idle(QuietCycles);
    read_all();

    // Reset while a tag-table read waits for the sweep
    pulse_reset(2);
    fork
      apb_access(1'b0, 'h4000, '0, rdata, ignored_error);
      begin
        idle(5);
        pulse_reset(2);
      end
    join
    apb_read('h0008, rdata);
    idle(SweepCycles + 2);
    read_all();

    // An access phase held through a reset is answered once reset ends
    #1;
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    rst_n = 1'b0;
    @(posedge clk);
    #1 apb_penable = 1'b1;
    @(posedge clk);
    #1 rst_n = 1'b1;
    do @(posedge clk); while (!apb_pready);
    check(apb_prdata == 32'h4253_5355, "ID read held through a reset");
    #1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    idle(SweepCycles + 2);
    read_all();

    $display("%0t: reset release", $time);
    test_reset_release();
    test_tag_write_after_reset();
    read_all();

    $display("%0t: ECC", $time);
    test_ecc();
    read_all();
    test_ecc_saturation();
    read_all();

    $display("%0t: regulators", $time);
    test_regulator_settings();
    read_all();
    test_regulator_empty();
    test_throttle_count();
    read_all();
    test_throttle_saturation();
    read_all();

    $display("%0t: scopes", $time);
    test_scope_table();
    read_all();
    test_scope_error();
    test_scope_count();
    read_all();
    test_scope_count_saturation();
    read_all();
    test_rule_ctrl_mask();
    read_all();

    $display("%0t: read hints", $time);
    test_read_hint_settings();
    read_all();
    test_hint_drain();
    test_hint_counts();
    read_all();
    test_hint_count_saturation();
    read_all();

    $display("%0t: abandoned transfers", $time);
    test_abandoned_transfers();
    read_all();
    expect_read('h0004, 32'h0001_0500, "VERSION");
    read_all();

    check(commits_seen >= 10 && releases_seen >= 10, $sformatf(
          "random phase made %0d commits and %0d releases", commits_seen, releases_seen));
    check(empty_reads_seen >= 200, $sformatf("only %0d REGULATOR_EMPTY reads", empty_reads_seen));
    check(locked_errors_seen >= 10, $sformatf("only %0d locked accesses", locked_errors_seen));
    check(tag_waits_seen >= 3, $sformatf("only %0d tag accesses waited", tag_waits_seen));
    check(
        tag_errors_seen[1] >= 10 && tag_errors_seen[2] >= 10, $sformatf(
        "only %0d corrected and %0d uncorrectable tag reads", tag_errors_seen[1], tag_errors_seen[2]
        ));

    $display("abandoned transfers %0d, their tag-table accesses issued %0d", abandons_seen,
             abandoned_issues_seen);
    $display("commits %0d, releases %0d, locked accesses %0d, tag waits %0d", commits_seen,
             releases_seen, locked_errors_seen, tag_waits_seen);
    $display("tag reads clean %0d, corrected %0d, uncorrectable %0d", tag_errors_seen[0],
             tag_errors_seen[1], tag_errors_seen[2]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_regs failed");
    end
    $finish;
  end

endmodule
