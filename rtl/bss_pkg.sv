// Shared widths, types and states of the stash steering unit.
package bss_pkg;

  // GEOMETRY
  localparam int NUM_SLICES = 16;
  localparam int SLICE_W = 4;
  localparam int NUM_PARTITIONS = 32;
  localparam int PARTITION_W = 5;
  localparam int NUM_CLUSTERS = 16;
  localparam int CLUSTER_W = 4;
  localparam int WAY_W = 16;
  localparam int CREDIT_W = 12;
  localparam int TOKEN_W = 12;
  localparam int READ_CHARGE_MAX = 64;  // lines of one read inside its 4 KB page
  localparam int PERIOD_W = 16;

  localparam int NUM_ENTRIES = 128;
  localparam int INDEX_W = 7;
  localparam int NUM_RECORDS = 128;
  localparam int RECORD_W = 7;
  localparam int BEAT_COUNT_W = 9;  // up to 256 lines per burst

  localparam int NUM_CHANNELS = NUM_SLICES + 1;
  localparam int CHANNEL_W = 5;
  localparam int MEM_CHANNEL = NUM_SLICES;
  localparam int SLICE_OUTSTANDING = 32;
  localparam int MEM_OUTSTANDING = 64;
  localparam int SLICE_OUTSTANDING_W = 6;
  localparam int MEM_OUTSTANDING_W = 7;

  localparam int NUM_RULES = 64;
  localparam int RULE_W = 6;
  localparam int NUM_WINDOWS = 16;
  localparam int WINDOW_W = 4;
  localparam int NUM_SCOPES = 32;
  localparam int SCOPE_W = 5;
  localparam int TAG_SIZE_W = 11;  // 0 to 1,024, larger values act as 1,024
  localparam int NUM_TAGS = 1024;
  localparam int TAG_INDEX_W = 10;
  localparam int TAG_MACROS_PER_BANK = 8;
  localparam int TAG_MACRO_ADDR_W = 7;
  localparam int ECC_CHECK_W = 7;
  localparam int TAG_ENTRY_W = 32;
  localparam int TAG_WORD_W = TAG_ENTRY_W + ECC_CHECK_W;  // entry in [31:0], check bits above
  localparam int NUM_BANKS = 2;

  localparam int NUM_PORTS = 2;  // upstream AXI4 slave ports
  localparam int PORT_W = 1;

  localparam int AW_QUEUE_DEPTH = 4;
  localparam int AR_QUEUE_DEPTH = 8;
  localparam int AR_SLOT_W = 3;
  localparam int NUM_READS = 128;  // outstanding read table
  localparam int READ_W = 7;
  localparam int NUM_HINT_SLOTS = 32;
  localparam int HINT_SLOT_W = 5;
  localparam int ERRLOG_DEPTH = 16;
  localparam int INIT_SWEEP_CYCLES = 128;

  // AXI AND APB
  localparam int ADDR_W = 48;
  localparam int LINE_OFFSET_W = 6;
  localparam int LINE_ADDR_W = ADDR_W - LINE_OFFSET_W;
  localparam int PAGE_LINE_W = 6;  // line index inside a 4 KB page
  localparam int DATA_W = 512;
  localparam int STRB_W = DATA_W / 8;
  localparam int AXI_ID_W = 8;
  localparam int MEM_ID_W = AXI_ID_W + PORT_W;  // memory port IDs, the port above ARID
  localparam int AXI_LEN_W = 8;
  localparam int AXI_SIZE_W = 3;
  localparam int AXI_BURST_W = 2;
  localparam int AXI_CACHE_W = 4;
  localparam int AXI_PROT_W = 3;
  localparam int AXI_RESP_W = 2;
  localparam int LINE_SIZE_CODE = 6;

  localparam int PASID_W = 20;
  localparam int RID_W = 16;
  localparam int ST_W = 16;
  localparam int PH_W = 2;
  localparam int AWUSER_W = PASID_W + RID_W + ST_W + PH_W + 1;
  localparam int PAGE_W = ADDR_W - PAGE_LINE_W - LINE_OFFSET_W;  // 4 KB page number

  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;

  localparam int KEY_W = LINE_ADDR_W + RID_W + PASID_W + 1 + PH_W + ST_W + AXI_ID_W
      + AXI_PROT_W + AXI_CACHE_W;
  localparam int BUFFER_W = DATA_W + STRB_W;

  // ENCODINGS
  typedef enum logic [1:0] {
    STEER_TPH = 2'd0,
    STEER_RULE = 2'd1,
    STEER_WINDOW = 2'd2,
    STEER_OFF = 2'd3  // every line to memory
  } steer_mode_e;

  typedef enum logic {
    FALLBACK_MEMORY = 1'b0,
    FALLBACK_DONOR  = 1'b1
  } fallback_mode_e;

  typedef enum logic [1:0] {
    ACTION_MEMORY = 2'd0,
    ACTION_STASH_NEAR = 2'd1,
    ACTION_STASH_HOME = 2'd2,
    ACTION_RESERVED = 2'd3
  } tag_action_e;

  typedef enum logic [1:0] {
    BURST_FIXED = 2'd0,
    BURST_INCR = 2'd1,
    BURST_WRAP = 2'd2,
    BURST_RESERVED = 2'd3
  } axi_burst_e;

  typedef enum logic [1:0] {
    RESP_OKAY = 2'd0,
    RESP_EXOKAY = 2'd1,
    RESP_SLVERR = 2'd2,
    RESP_DECERR = 2'd3
  } axi_resp_e;

  typedef enum logic [3:0] {
    ERR_NONE = 4'd0,
    ERR_SIDEBAND_ST_RANGE = 4'd1,
    ERR_SIDEBAND_NO_TPH = 4'd2,
    ERR_RESERVED_ACTION = 4'd3,
    ERR_SLICE_RSP_IDLE = 4'd4,
    ERR_SLICE_RSP_TAG = 4'd5,
    ERR_SLICE_ACK_IN_WINDOW = 4'd6,
    ERR_SLICE_CREDIT_UNDERFLOW = 4'd7,
    ERR_MEM_WRITE = 4'd8,
    ERR_TAG_ECC_UNCORRECTABLE = 4'd9,
    ERR_SIDEBAND_SCOPE_RANGE = 4'd10
  } err_cause_e;

  typedef enum logic [1:0] {
    RULE_UNSCOPED = 2'd0,  // unscoped lines only
    RULE_ALL = 2'd1,
    RULE_SCOPE = 2'd2,  // lines of the rule's scope only
    RULE_NONE = 2'd3  // no line
  } rule_class_e;

  typedef enum logic [2:0] {
    ENTRY_FREE = 3'd0,
    ENTRY_CLASSIFY = 3'd1,  // allocated, decision not yet written
    ENTRY_PARKED = 3'd2,
    ENTRY_LISTED = 3'd3,
    ENTRY_ISSUED = 3'd4,
    ENTRY_RETIRED = 3'd5  // landed, waiting for its burst record update
  } entry_state_e;

  // SIDEBAND AND KEY
  typedef struct packed {
    logic [PASID_W-1:0] pasid;
    logic [RID_W-1:0]   rid;
    logic [ST_W-1:0]    st;
    logic [PH_W-1:0]    ph;
    logic               tph;
  } awuser_t;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [RID_W-1:0]       rid;
    logic [PASID_W-1:0]     pasid;
    logic                   tph;
    logic [PH_W-1:0]        ph;
    logic [ST_W-1:0]        st;
    logic [AXI_ID_W-1:0]    awid;
    logic [AXI_PROT_W-1:0]  awprot;
    logic [AXI_CACHE_W-1:0] awcache;
  } class_key_t;

  // READ HINT, ALSO THE MEMORY PORT'S ARUSER
  typedef struct packed {
    logic                   valid;
    logic                   home;      // every line to its own home slice
    logic [SLICE_W-1:0]     slice;
    logic [PARTITION_W-1:0] partition;
    logic [WAY_W-1:0]       way_mask;  // effective mask
  } hint_t;

  localparam int ARUSER_MEM_W = $bits(hint_t);

  // Lines of a read inside its 4 KB page, first and last inclusive
  typedef struct packed {
    logic [PAGE_W-1:0]      page;
    logic [PAGE_LINE_W-1:0] first;
    logic [PAGE_LINE_W-1:0] last;
  } line_range_t;

  // AR OFFERED BY A READ GATE FOR CLASSIFICATION
  typedef struct packed {
    logic [AR_SLOT_W-1:0]   slot;       // gate entry that takes the decision
    logic [LINE_ADDR_W-1:0] line_addr;  // line of the start address
    logic [PAGE_LINE_W-1:0] span;       // lines covered minus one
    logic [AXI_ID_W-1:0]    arid;
    awuser_t                user;
    logic [AXI_PROT_W-1:0]  arprot;
    logic [AXI_CACHE_W-1:0] arcache;
  } read_request_t;

  // BEAT FROM A PORT'S INGRESS TO THE ARBITER
  typedef struct packed {
    logic [RECORD_W-1:0]    record;  // the port's burst record for the B response
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [AXI_ID_W-1:0]    awid;
    awuser_t                user;
    logic [AXI_PROT_W-1:0]  awprot;
    logic [AXI_CACHE_W-1:0] awcache;
  } beat_t;

  // LINE FROM INGRESS
  // A read classification uses the same register with valid low and read
  // high, its ARID, ARPROT and ARCACHE in the AW fields and no tracker index.
  typedef struct packed {
    logic                   valid;   // write line, owns a tracker entry
    logic                   read;    // AR of read_slot on port
    logic [AR_SLOT_W-1:0]   read_slot;
    logic [PAGE_LINE_W-1:0] read_span;  // lines the read covers minus one
    logic [PORT_W-1:0]      port;    // upstream port that accepted the line
    logic [INDEX_W-1:0]     index;   // tracker entry and data buffer slot
    logic [RECORD_W-1:0]    record;  // burst record for the B response
    logic                   epoch;   // bank sampled at the W handshake
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [AXI_ID_W-1:0]    awid;
    awuser_t                user;
    logic [AXI_PROT_W-1:0]  awprot;
    logic [AXI_CACHE_W-1:0] awcache;
  } line_t;

  typedef struct packed {
    logic [STRB_W-1:0] strobe;
    logic [DATA_W-1:0] data;
  } buffer_word_t;

  // CONFIGURATION
  typedef struct packed {
    tag_action_e            action;
    logic                   forced_valid;
    logic [SLICE_W-1:0]     forced_slice;
    logic [CLUSTER_W-1:0]   cluster;
    logic [PARTITION_W-1:0] partition;
    logic [WAY_W-1:0]       way_mask;
  } tag_entry_t;

  typedef struct packed {
    logic                   valid;
    logic                   read_enable;   // applies to reads
    logic                   write_enable;  // applies to writes
    logic [TAG_INDEX_W-1:0] tag_index;
    logic [KEY_W-1:0]       value;
    logic [KEY_W-1:0]       mask;  // 1 = bit is compared
  } tcam_rule_t;

  typedef struct packed {
    logic                   valid;
    logic                   read_enable;
    logic                   write_enable;
    logic [TAG_INDEX_W-1:0] tag_index;
    logic [LINE_ADDR_W-1:0] base;
    logic [LINE_ADDR_W-1:0] limit;
  } window_t;

  typedef struct packed {
    logic [WAY_W-1:0]    way_mask;
    logic [CREDIT_W-1:0] credit_limit;
  } partition_cfg_t;

  typedef struct packed {
    logic                   valid;
    steer_mode_e            steer_mode;
    logic [TAG_INDEX_W-1:0] tag_base;
    logic [TAG_SIZE_W-1:0]  tag_size;
    logic [RID_W-1:0]       rid_value;
    logic [RID_W-1:0]       rid_mask;    // 1 = bit is compared
    logic [PASID_W-1:0]     pasid_value;
    logic [PASID_W-1:0]     pasid_mask;  // 1 = bit is compared
  } scope_t;

  // Scope of a line and the scope entry's steering fields, zero when unscoped
  typedef struct packed {
    logic                   scoped;
    logic [SCOPE_W-1:0]     number;
    steer_mode_e            steer_mode;
    logic [TAG_INDEX_W-1:0] tag_base;
    logic [TAG_SIZE_W-1:0]  tag_size;
  } scope_sel_t;

  typedef struct packed {
    logic               enable;
    logic [TOKEN_W-1:0] burst;
    logic [TOKEN_W-1:0] rate;
  } regulator_part_t;

  typedef struct packed {
    logic [PERIOD_W-1:0]                   refill_period;  // 0 acts as 1
    regulator_part_t [NUM_PARTITIONS-1:0] partitions;
  } regulator_cfg_t;

  typedef struct packed {
    steer_mode_e            steer_mode;
    fallback_mode_e         fallback_mode;
    logic [PARTITION_W-1:0] donor;
    logic                   read_hint;  // classify reads
  } mode_cfg_t;

  typedef struct packed {
    mode_cfg_t                                      mode;
    logic [NUM_CLUSTERS-1:0][SLICE_W-1:0]           cluster_map;
    partition_cfg_t [NUM_PARTITIONS-1:0]            partitions;
    window_t [NUM_WINDOWS-1:0]                      windows;
    regulator_cfg_t                                 regulator;
    scope_t [NUM_SCOPES-1:0]                        scopes;
  } bank_cfg_t;

  // DECISION (C4 -> C5)
  typedef struct packed {
    logic                   valid;
    logic [INDEX_W-1:0]     index;
    logic                   epoch;
    logic                   stash;      // 1 = slice, 0 = memory
    logic [SLICE_W-1:0]     slice;
    logic [PARTITION_W-1:0] partition;  // partition charged, donor included
    logic [WAY_W-1:0]       way_mask;   // effective mask sent with the stash
  } decision_t;

  // READ DECISION (C4 -> C5, back to the AR's gate entry)
  typedef struct packed {
    logic                 valid;
    logic [PORT_W-1:0]    port;
    logic [AR_SLOT_W-1:0] slot;
    logic                 epoch;
    hint_t                hint;
  } read_decision_t;

  // EGRESS PICK (C6, shared by every port)
  typedef struct packed {
    logic [INDEX_W-1:0]     tag;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [PARTITION_W-1:0] partition;
    logic [WAY_W-1:0]       way_mask;
    logic [AXI_PROT_W-1:0]  awprot;
    logic [AXI_CACHE_W-1:0] awcache;
  } pick_t;

  // SLICE PORT PAYLOAD
  typedef struct packed {
    logic [INDEX_W-1:0]     tag;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [DATA_W-1:0]      data;
    logic [STRB_W-1:0]      strobe;
    logic [PARTITION_W-1:0] partition;
    logic [WAY_W-1:0]       way_mask;
    logic                   restart;
  } slice_req_t;

  // EVENTS
  typedef struct packed {
    logic                   valid;
    logic [PARTITION_W-1:0] partition;
  } part_event_t;

  typedef struct packed {
    logic                   valid;
    logic [SLICE_W-1:0]     slice;
    logic [PARTITION_W-1:0] partition;
  } credit_event_t;

  typedef struct packed {
    logic               valid;
    logic [SCOPE_W-1:0] scope;
  } scope_event_t;

  typedef struct packed {
    logic                   valid;
    logic [INDEX_W-1:0]     index;
  } index_event_t;

  typedef struct packed {
    logic                  valid;
    logic [PORT_W-1:0]     port;
    logic [RECORD_W-1:0]   record;
    axi_resp_e             resp;
  } retire_event_t;

  // Bank and index of one tag-table word
  typedef struct packed {
    logic                   bank;
    logic [TAG_INDEX_W-1:0] index;
  } tag_ref_t;

  typedef struct packed {
    logic                   valid;
    err_cause_e             cause;
    logic [PORT_W-1:0]      port;       // the line's port when SOURCE is a RID, else zero
    logic [15:0]            source;
    logic [LINE_ADDR_W-1:0] line_addr;
    tag_ref_t               tag;        // TAG_ECC_UNCORRECTABLE only, else zero
    logic                   scoped;     // filtered error of a scoped line
    logic [SCOPE_W-1:0]     scope;      // its scope when scoped, else zero
    logic                   read;       // raised by a read's classification
  } err_event_t;

  typedef struct packed {
    logic corrected;
    logic uncorrectable;
  } ecc_event_t;

  typedef struct packed {
    logic     corrected;
    tag_ref_t corrected_tag;
    logic     uncorrectable;
    tag_ref_t uncorrectable_tag;
  } ecc_status_t;

  // Error sources in log priority order, lowest index logged first
  localparam int ERR_SRC_SIDEBAND = 0;
  localparam int ERR_SRC_RESERVED = 1;
  localparam int ERR_SRC_MEM = 2;
  localparam int ERR_SRC_SLICE_RSP = 3;  // 16 sources, one per slice
  localparam int ERR_SRC_CREDIT = ERR_SRC_SLICE_RSP + NUM_SLICES;  // 16 sources
  localparam int NUM_ERR_SOURCES = ERR_SRC_CREDIT + NUM_SLICES;

  // TABLE ACCESS FROM APB
  typedef struct packed {
    logic                   valid;
    logic                   write;
    logic [RULE_W-1:0]      rule;
    logic [3:0]             word;   // 0..3 value, 4..7 mask, 8 control, 9 direction
    logic [APB_DATA_W-1:0]  wdata;
  } tcam_access_t;

  typedef struct packed {
    logic                   valid;
    logic                   write;
    logic [TAG_INDEX_W-1:0] index;
    logic [TAG_WORD_W-1:0]  word;   // codeword with the injection mask applied, writes only
  } tag_access_t;

  // TAG-TABLE ECC
  // Hsiao (39,32) code: check bit k is the parity of the entry bits set in
  // row k. Each entry bit sits in three rows, so every column has odd weight.
  localparam logic [ECC_CHECK_W-1:0][TAG_ENTRY_W-1:0] ECC_DATA_MASK = '{
      32'hFA691888,
      32'hD5549644,
      32'hACB24D22,
      32'h638E2311,
      32'h1F81E0F0,
      32'h007FE00F,
      32'h00001FFF
  };

  // Check bits C0 and C1 are stored inverted, so neither the all-zero nor
  // the all-one word is a codeword.
  localparam logic [ECC_CHECK_W-1:0] ECC_CHECK_INVERT = 7'h03;

  // HELPERS
  function automatic logic [SLICE_W-1:0] home_slice(input logic [LINE_ADDR_W-1:0] line_addr);
    logic [SLICE_W-1:0] folded;
    logic [43:0] padded;
    padded = {2'b00, line_addr};
    folded = '0;
    for (int k = 0; k < 11; k++) begin
      folded ^= padded[4*k+:4];
    end
    return folded;
  endfunction

  function automatic axi_resp_e worse_resp(input axi_resp_e a, input axi_resp_e b);
    if (a == RESP_DECERR || b == RESP_DECERR) return RESP_DECERR;
    if (a == RESP_SLVERR || b == RESP_SLVERR) return RESP_SLVERR;
    return RESP_OKAY;
  endfunction

endpackage
