// One bank of the flop-based steering tables with its register window.
module bss_regs_bank
  import bss_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       write_valid,
    input  logic      [APB_ADDR_W-1:0] write_offset,  // shadow register address
    input  logic      [APB_DATA_W-1:0] write_data,
    input  logic                       read_capture,
    input  logic      [APB_ADDR_W-1:0] read_offset,   // shadow register address
    output logic      [APB_DATA_W-1:0] read_data,     // cycle after read_capture
    output bank_cfg_t                  bank_cfg
);

  // ADDRESSES
  localparam logic [APB_ADDR_W-1:0] AddrMode = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] AddrClusterMapLo = 16'h0044;
  localparam logic [APB_ADDR_W-1:0] AddrClusterMapHi = 16'h0048;
  localparam logic [APB_ADDR_W-1:0] AddrRefillPeriod = 16'h004C;
  localparam logic [7:0] PartitionPage = 8'h01;  // 0x0100 + 8p
  localparam logic [8:0] RegulatorPage = 9'h006;  // 0x0300 + 4p
  localparam logic [6:0] WindowPage = 7'h04;  // 0x0800 + 32w
  localparam logic [6:0] ScopePage = 7'h06;  // 0x0C00 + 16s

  localparam int WordW = 3;
  localparam logic [WordW-1:0] WordBaseLo = 3'd0;
  localparam logic [WordW-1:0] WordBaseHi = 3'd1;
  localparam logic [WordW-1:0] WordLimitLo = 3'd2;
  localparam logic [WordW-1:0] WordLimitHi = 3'd3;
  localparam logic [WordW-1:0] WordCtrl = 3'd4;
  localparam logic [WordW-1:0] WordDir = 3'd5;
  localparam int NumWindowWords = 6;

  localparam int ScopeWordW = 2;
  localparam logic [ScopeWordW-1:0] WordScopeRid = 2'd0;
  localparam logic [ScopeWordW-1:0] WordScopePasid = 2'd1;
  localparam logic [ScopeWordW-1:0] WordScopePasidMask = 2'd2;
  localparam logic [ScopeWordW-1:0] WordScopeCtrl = 2'd3;
  localparam int NumScopeWords = 4;

  // FIELDS
  localparam int ModeSteerLsb = 0;
  localparam int ModeFallbackBit = 4;
  localparam int ModeDonorLsb = 8;
  localparam int ModeReadHintBit = 16;
  localparam int DirWriteBit = 0;
  localparam int DirReadBit = 1;
  localparam int CtrlValidBit = 31;
  localparam int RegulatorRateLsb = 0;
  localparam int RegulatorBurstLsb = 16;
  localparam int RegulatorEnableBit = 31;
  localparam int RidMaskLsb = 16;
  localparam int ScopeSteerLsb = 28;
  localparam int ScopeSizeLsb = 16;
  localparam int HalfClusters = NUM_CLUSTERS / 2;
  localparam int AddrHighW = LINE_ADDR_W - APB_DATA_W;

  mode_cfg_t mode_q;
  logic [NUM_CLUSTERS-1:0][SLICE_W-1:0] cluster_map_q;
  partition_cfg_t [NUM_PARTITIONS-1:0] partitions_q;
  window_t [NUM_WINDOWS-1:0] windows_q;
  logic [PERIOD_W-1:0] refill_period_q;
  regulator_part_t [NUM_PARTITIONS-1:0] regulators_q;
  scope_t [NUM_SCOPES-1:0] scopes_q;

  logic write_partition_page;
  logic write_regulator_page;
  logic write_window_page;
  logic write_scope_page;
  logic [PARTITION_W-1:0] write_partition;
  logic [PARTITION_W-1:0] write_regulator;
  logic [WINDOW_W-1:0] write_window;
  logic [WordW-1:0] write_word;
  logic [SCOPE_W-1:0] write_scope;
  logic [ScopeWordW-1:0] write_scope_word;

  // Read select, one-hot, decoded in the setup cycle
  logic read_mode;
  logic [1:0] read_cluster_half;
  logic read_refill_period;
  logic [NUM_PARTITIONS-1:0] read_ways;
  logic [NUM_PARTITIONS-1:0] read_limit;
  logic [NUM_PARTITIONS-1:0] read_regulator;
  logic [NUM_WINDOWS-1:0] read_window;
  logic [NumWindowWords-1:0] read_window_word;
  logic [NUM_SCOPES-1:0] read_scope;
  logic [NumScopeWords-1:0] read_scope_word;
  logic read_mode_q;
  logic [1:0] read_cluster_half_q;
  logic read_refill_period_q;
  logic [NUM_PARTITIONS-1:0] read_ways_q;
  logic [NUM_PARTITIONS-1:0] read_limit_q;
  logic [NUM_PARTITIONS-1:0] read_regulator_q;
  logic [NUM_WINDOWS-1:0] read_window_q;
  logic [NumWindowWords-1:0] read_window_word_q;
  logic [NUM_SCOPES-1:0] read_scope_q;
  logic [NumScopeWords-1:0] read_scope_word_q;

  logic [APB_DATA_W-1:0] partition_word;
  window_t selected_window;
  scope_t selected_scope;

  // WRITE DECODE
  assign write_partition_page = (write_offset[15:8] == PartitionPage);
  assign write_regulator_page = (write_offset[15:7] == RegulatorPage);
  assign write_window_page = (write_offset[15:9] == WindowPage);
  assign write_partition = write_offset[7:3];
  assign write_regulator = write_offset[6:2];
  assign write_window = write_offset[8:5];
  assign write_word = write_offset[4:2];
  assign write_scope_page = (write_offset[15:9] == ScopePage);
  assign write_scope = write_offset[8:4];
  assign write_scope_word = write_offset[3:2];

  // MODE AND CLUSTER MAP
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= '{steer_mode: STEER_TPH, fallback_mode: FALLBACK_MEMORY, donor: '0, read_hint: 1'b0};
    end else if (write_valid && write_offset == AddrMode) begin
      mode_q.steer_mode <= steer_mode_e'(write_data[ModeSteerLsb+:2]);
      mode_q.fallback_mode <= fallback_mode_e'(write_data[ModeFallbackBit]);
      mode_q.donor <= write_data[ModeDonorLsb+:PARTITION_W];
      mode_q.read_hint <= write_data[ModeReadHintBit];
    end
  end

  // Cluster c resets to slice c. The low register holds clusters 0 to 7.
  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
    localparam logic [APB_ADDR_W-1:0] Address = c < HalfClusters ? AddrClusterMapLo
                                                                  : AddrClusterMapHi;
    localparam int Lsb = SLICE_W * (c % HalfClusters);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cluster_map_q[c] <= SLICE_W'(c);
      end else if (write_valid && write_offset == Address) begin
        cluster_map_q[c] <= write_data[Lsb+:SLICE_W];
      end
    end
  end

  // PARTITIONS
  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_partition
    localparam logic [PARTITION_W-1:0] Index = PARTITION_W'(p);
    logic selected;
    assign selected = write_valid && write_partition_page && (write_partition == Index);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        partitions_q[p].way_mask <= '1;
      end else if (selected && !write_offset[2]) begin
        partitions_q[p].way_mask <= write_data[WAY_W-1:0];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        partitions_q[p].credit_limit <= '0;
      end else if (selected && write_offset[2]) begin
        partitions_q[p].credit_limit <= write_data[CREDIT_W-1:0];
      end
    end
  end

  // REGULATORS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refill_period_q <= '0;
    end else if (write_valid && write_offset == AddrRefillPeriod) begin
      refill_period_q <= write_data[PERIOD_W-1:0];
    end
  end

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_regulator
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regulators_q[p] <= '0;
      end else if (write_valid && write_regulator_page && write_regulator == PARTITION_W'(p)) begin
        regulators_q[p].enable <= write_data[RegulatorEnableBit];
        regulators_q[p].burst  <= write_data[RegulatorBurstLsb+:TOKEN_W];
        regulators_q[p].rate   <= write_data[RegulatorRateLsb+:TOKEN_W];
      end
    end
  end

  // WINDOWS
  for (genvar w = 0; w < NUM_WINDOWS; w++) begin : g_window
    localparam logic [WINDOW_W-1:0] Index = WINDOW_W'(w);
    logic selected;
    assign selected = write_valid && write_window_page && (write_window == Index);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        windows_q[w].base[APB_DATA_W-1:0] <= '0;
      end else if (selected && write_word == WordBaseLo) begin
        windows_q[w].base[APB_DATA_W-1:0] <= write_data;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        windows_q[w].base[LINE_ADDR_W-1:APB_DATA_W] <= '0;
      end else if (selected && write_word == WordBaseHi) begin
        windows_q[w].base[LINE_ADDR_W-1:APB_DATA_W] <= write_data[AddrHighW-1:0];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        windows_q[w].limit[APB_DATA_W-1:0] <= '0;
      end else if (selected && write_word == WordLimitLo) begin
        windows_q[w].limit[APB_DATA_W-1:0] <= write_data;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        windows_q[w].limit[LINE_ADDR_W-1:APB_DATA_W] <= '0;
      end else if (selected && write_word == WordLimitHi) begin
        windows_q[w].limit[LINE_ADDR_W-1:APB_DATA_W] <= write_data[AddrHighW-1:0];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        windows_q[w].valid <= 1'b0;
        windows_q[w].tag_index <= '0;
      end else if (selected && write_word == WordCtrl) begin
        windows_q[w].valid <= write_data[CtrlValidBit];
        windows_q[w].tag_index <= write_data[TAG_INDEX_W-1:0];
      end
    end

    // A window applies to writes only until software enables reads
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        windows_q[w].write_enable <= 1'b1;
        windows_q[w].read_enable <= 1'b0;
      end else if (selected && write_word == WordDir) begin
        windows_q[w].write_enable <= write_data[DirWriteBit];
        windows_q[w].read_enable <= write_data[DirReadBit];
      end
    end
  end

  // SCOPES
  for (genvar s = 0; s < NUM_SCOPES; s++) begin : g_scope
    localparam logic [SCOPE_W-1:0] Index = SCOPE_W'(s);
    logic selected;
    assign selected = write_valid && write_scope_page && (write_scope == Index);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        scopes_q[s].rid_value <= '0;
        scopes_q[s].rid_mask  <= '0;
      end else if (selected && write_scope_word == WordScopeRid) begin
        scopes_q[s].rid_value <= write_data[RID_W-1:0];
        scopes_q[s].rid_mask  <= write_data[RidMaskLsb+:RID_W];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        scopes_q[s].pasid_value <= '0;
      end else if (selected && write_scope_word == WordScopePasid) begin
        scopes_q[s].pasid_value <= write_data[PASID_W-1:0];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        scopes_q[s].pasid_mask <= '0;
      end else if (selected && write_scope_word == WordScopePasidMask) begin
        scopes_q[s].pasid_mask <= write_data[PASID_W-1:0];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        scopes_q[s].valid <= 1'b0;
        scopes_q[s].steer_mode <= STEER_TPH;
        scopes_q[s].tag_size <= '0;
        scopes_q[s].tag_base <= '0;
      end else if (selected && write_scope_word == WordScopeCtrl) begin
        scopes_q[s].valid <= write_data[CtrlValidBit];
        scopes_q[s].steer_mode <= steer_mode_e'(write_data[ScopeSteerLsb+:2]);
        scopes_q[s].tag_size <= write_data[ScopeSizeLsb+:TAG_SIZE_W];
        scopes_q[s].tag_base <= write_data[TAG_INDEX_W-1:0];
      end
    end
  end

  // READ DECODE
  // The address is decoded into one-hot selects in the APB setup cycle and
  // the data is picked from them in the access phase, so the wide table mux
  // starts from flops and not from the late APB address.
  assign read_mode = (read_offset == AddrMode);
  assign read_cluster_half[0] = (read_offset == AddrClusterMapLo);
  assign read_cluster_half[1] = (read_offset == AddrClusterMapHi);
  assign read_refill_period = (read_offset == AddrRefillPeriod);

  // Each partition word has its own select, so the three partition tables
  // share one OR tree.
  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_read_partition
    logic selected;
    assign selected = (read_offset[15:8] == PartitionPage) && (read_offset[7:3] == PARTITION_W'(p));
    assign read_ways[p] = selected && !read_offset[2];
    assign read_limit[p] = selected && read_offset[2];
    assign read_regulator[p] = (read_offset[15:7] == RegulatorPage)
        && (read_offset[6:2] == PARTITION_W'(p));
  end

  for (genvar w = 0; w < NUM_WINDOWS; w++) begin : g_read_window
    assign read_window[w] = (read_offset[15:9] == WindowPage) && (read_offset[8:5] == WINDOW_W'(w));
  end

  for (genvar k = 0; k < NumWindowWords; k++) begin : g_read_word
    assign read_window_word[k] = (read_offset[4:2] == WordW'(k));
  end

  for (genvar s = 0; s < NUM_SCOPES; s++) begin : g_read_scope
    assign read_scope[s] = (read_offset[15:9] == ScopePage) && (read_offset[8:4] == SCOPE_W'(s));
  end

  for (genvar k = 0; k < NumScopeWords; k++) begin : g_read_scope_word
    assign read_scope_word[k] = (read_offset[3:2] == ScopeWordW'(k));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_mode_q <= 1'b0;
      read_cluster_half_q <= '0;
      read_refill_period_q <= 1'b0;
      read_ways_q <= '0;
      read_limit_q <= '0;
      read_regulator_q <= '0;
      read_window_q <= '0;
      read_window_word_q <= '0;
      read_scope_q <= '0;
      read_scope_word_q <= '0;
    end else if (read_capture) begin
      read_mode_q <= read_mode;
      read_cluster_half_q <= read_cluster_half;
      read_refill_period_q <= read_refill_period;
      read_ways_q <= read_ways;
      read_limit_q <= read_limit;
      read_regulator_q <= read_regulator;
      read_window_q <= read_window;
      read_window_word_q <= read_window_word;
      read_scope_q <= read_scope;
      read_scope_word_q <= read_scope_word;
    end
  end

  // READ DATA
  always_comb begin
    partition_word = '0;
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (read_ways_q[p]) begin
        partition_word[WAY_W-1:0] |= partitions_q[p].way_mask;
      end
      if (read_limit_q[p]) begin
        partition_word[CREDIT_W-1:0] |= partitions_q[p].credit_limit;
      end
      if (read_regulator_q[p]) begin
        partition_word[RegulatorRateLsb+:TOKEN_W] |= regulators_q[p].rate;
        partition_word[RegulatorBurstLsb+:TOKEN_W] |= regulators_q[p].burst;
        partition_word[RegulatorEnableBit] |= regulators_q[p].enable;
      end
    end
  end

  always_comb begin
    selected_window = '0;
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      selected_window |= read_window_q[w] ? windows_q[w] : '0;
    end
  end

  always_comb begin
    selected_scope = '0;
    for (int s = 0; s < NUM_SCOPES; s++) begin
      selected_scope |= read_scope_q[s] ? scopes_q[s] : '0;
    end
  end

  always_comb begin
    read_data = '0;
    if (read_mode_q) begin
      read_data[ModeSteerLsb+:2] = mode_q.steer_mode;
      read_data[ModeFallbackBit] = mode_q.fallback_mode;
      read_data[ModeDonorLsb+:PARTITION_W] = mode_q.donor;
      read_data[ModeReadHintBit] = mode_q.read_hint;
    end

    for (int c = 0; c < HalfClusters; c++) begin
      read_data[SLICE_W*c+:SLICE_W] |= read_cluster_half_q[0] ? cluster_map_q[c] : '0;
      read_data[SLICE_W*c+:SLICE_W] |= read_cluster_half_q[1] ? cluster_map_q[c+HalfClusters] : '0;
    end

    if (read_refill_period_q) begin
      read_data[PERIOD_W-1:0] |= refill_period_q;
    end

    read_data |= partition_word;

    if (read_window_word_q[WordBaseLo]) begin
      read_data |= selected_window.base[APB_DATA_W-1:0];
    end
    if (read_window_word_q[WordBaseHi]) begin
      read_data[AddrHighW-1:0] |= selected_window.base[LINE_ADDR_W-1:APB_DATA_W];
    end
    if (read_window_word_q[WordLimitLo]) begin
      read_data |= selected_window.limit[APB_DATA_W-1:0];
    end
    if (read_window_word_q[WordLimitHi]) begin
      read_data[AddrHighW-1:0] |= selected_window.limit[LINE_ADDR_W-1:APB_DATA_W];
    end
    if (read_window_word_q[WordCtrl]) begin
      read_data[CtrlValidBit] |= selected_window.valid;
      read_data[TAG_INDEX_W-1:0] |= selected_window.tag_index;
    end
    if (read_window_word_q[WordDir]) begin
      read_data[DirWriteBit] |= selected_window.write_enable;
      read_data[DirReadBit] |= selected_window.read_enable;
    end

    if (read_scope_word_q[WordScopeRid]) begin
      read_data[RID_W-1:0] |= selected_scope.rid_value;
      read_data[RidMaskLsb+:RID_W] |= selected_scope.rid_mask;
    end
    if (read_scope_word_q[WordScopePasid]) begin
      read_data[PASID_W-1:0] |= selected_scope.pasid_value;
    end
    if (read_scope_word_q[WordScopePasidMask]) begin
      read_data[PASID_W-1:0] |= selected_scope.pasid_mask;
    end
    if (read_scope_word_q[WordScopeCtrl]) begin
      read_data[CtrlValidBit] |= selected_scope.valid;
      read_data[ScopeSteerLsb+:2] |= selected_scope.steer_mode;
      read_data[ScopeSizeLsb+:TAG_SIZE_W] |= selected_scope.tag_size;
      read_data[TAG_INDEX_W-1:0] |= selected_scope.tag_base;
    end
  end

  assign bank_cfg = '{
          mode: mode_q,
          cluster_map: cluster_map_q,
          partitions: partitions_q,
          windows: windows_q,
          regulator: '{refill_period: refill_period_q, partitions: regulators_q},
          scopes: scopes_q
      };

endmodule
