// Double-banked rule TCAM held in flops.
module bss_rule_tcam
  import bss_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic active_bank,

    // LOOKUP
    input  logic                         lookup_valid_c1,
    input  logic                         lookup_epoch_c1,
    input  logic                         lookup_read_c1,
    input  class_key_t                   lookup_key_c1,
    output logic                         hit_c2,
    output logic       [TAG_INDEX_W-1:0] tag_index_c2,

    // SCOPE CLASSES OF THE LOOKUP BANK
    output rule_class_e [NUM_RULES-1:0]              rule_class_c1,
    output logic        [NUM_RULES-1:0][SCOPE_W-1:0] rule_scope_c1,
    input  logic        [NUM_RULES-1:0]              rule_applies_c1,

    // APB ACCESS TO THE SHADOW BANK
    input  tcam_access_t                  rgs_cls_tcam_access,
    output logic         [APB_DATA_W-1:0] cls_rgs_tcam_rdata
);

  localparam int ValueWords = 4;
  localparam int LastWordW = KEY_W - (ValueWords - 1) * APB_DATA_W;  // 16 key bits in word 3
  localparam logic [3:0] WordMask0 = 4'd4;
  localparam logic [3:0] WordControl = 4'd8;
  localparam logic [3:0] WordDirection = 4'd9;
  localparam int DirectionWriteBit = 0;
  localparam int DirectionReadBit = 1;
  localparam int ControlValidBit = 31;
  localparam int ControlScopeLow = 20;
  localparam int ControlClassLow = 16;
  localparam int ClassW = $bits(rule_class_e);
  localparam int GroupSize = 8;
  localparam int NumGroups = NUM_RULES / GroupSize;

  logic [NUM_BANKS-1:0][NUM_RULES-1:0] valid_q;
  logic [NUM_BANKS-1:0][NUM_RULES-1:0][TAG_INDEX_W-1:0] tag_index_q;
  rule_class_e [NUM_BANKS-1:0][NUM_RULES-1:0] class_q;
  logic [NUM_BANKS-1:0][NUM_RULES-1:0][SCOPE_W-1:0] scope_q;
  logic [NUM_BANKS-1:0][NUM_RULES-1:0][KEY_W-1:0] value_q;
  logic [NUM_BANKS-1:0][NUM_RULES-1:0][KEY_W-1:0] mask_q;
  logic [NUM_BANKS-1:0][NUM_RULES-1:0] write_enable_q;  // applies to writes
  logic [NUM_BANKS-1:0][NUM_RULES-1:0] read_enable_q;  // applies to reads

  logic shadow_bank;
  logic [WordDirection:0] write_word;
  logic [NUM_BANKS-1:0][NUM_RULES-1:0] write_rule;
  logic [NUM_BANKS-1:0][NUM_RULES-1:0] write_rule_q;
  logic [WordDirection:0] write_word_q;
  logic [APB_DATA_W-1:0] write_data_q;
  logic [KEY_W-1:0] write_bits;

  logic [NUM_RULES-1:0] kind_enable_c1;
  logic [NUM_RULES-1:0] match_c1;
  logic [NumGroups-1:0] group_hit_c1;
  logic [NumGroups-1:0][TAG_INDEX_W-1:0] group_index_c1;
  logic lookup_valid_c2_q;
  logic [NumGroups-1:0] group_hit_c2_q;
  logic [NumGroups-1:0][TAG_INDEX_W-1:0] group_index_c2_q;
  logic [NumGroups-1:0] first_one_hot;  // lowest group with a hit

  logic [WordDirection:0] read_word;
  logic [NUM_BANKS-1:0][NUM_RULES-1:0] read_rule_q;  // one-hot over both banks
  logic [WordDirection:0] read_word_q;  // one-hot

  // APB WRITE DECODE
  // The decoded write is registered and lands a cycle after the access, so
  // the fan-out to the 28,000 rule flops starts from flops. The next APB
  // transfer reads it, and lookups never use the shadow bank.
  assign shadow_bank = !active_bank;

  always_comb begin
    write_word = '0;
    if (rgs_cls_tcam_access.valid && rgs_cls_tcam_access.write) begin
      for (int word = 0; word <= int'(WordDirection); word++) begin
        write_word[word] = (rgs_cls_tcam_access.word == 4'(word));
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int rule = 0; rule < NUM_RULES; rule++) begin
        write_rule[bank][rule] = (shadow_bank == 1'(bank))
            && (rgs_cls_tcam_access.rule == RULE_W'(rule));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_rule_q <= '0;
      write_word_q <= '0;
    end else begin
      write_rule_q <= write_rule;
      write_word_q <= write_word;
    end
  end

  always_ff @(posedge clk) begin
    if (write_word != '0) begin
      write_data_q <= rgs_cls_tcam_access.wdata;
    end
  end

  // Every value and mask word lands on the same key bits, so one replicated
  // copy of the write data serves all four words.
  assign write_bits = {write_data_q[LastWordW-1:0], {(ValueWords - 1) {write_data_q}}};

  // RULE STORAGE
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    for (genvar rule = 0; rule < NUM_RULES; rule++) begin : g_rule
      logic selected;

      assign selected = write_rule_q[bank][rule];

      for (genvar word = 0; word < ValueWords; word++) begin : g_word
        localparam int Low = word * APB_DATA_W;
        localparam int Width = (word == ValueWords - 1) ? LastWordW : APB_DATA_W;

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            value_q[bank][rule][Low+:Width] <= '0;
          end else if (selected && write_word_q[word]) begin
            value_q[bank][rule][Low+:Width] <= write_bits[Low+:Width];
          end
        end

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            mask_q[bank][rule][Low+:Width] <= '0;
          end else if (selected && write_word_q[int'(WordMask0)+word]) begin
            mask_q[bank][rule][Low+:Width] <= write_bits[Low+:Width];
          end
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q[bank][rule] <= 1'b0;
          tag_index_q[bank][rule] <= '0;
          class_q[bank][rule] <= RULE_UNSCOPED;
          scope_q[bank][rule] <= '0;
        end else if (selected && write_word_q[WordControl]) begin
          valid_q[bank][rule] <= write_data_q[ControlValidBit];
          tag_index_q[bank][rule] <= write_data_q[TAG_INDEX_W-1:0];
          class_q[bank][rule] <= rule_class_e'(write_data_q[ControlClassLow+:ClassW]);
          scope_q[bank][rule] <= write_data_q[ControlScopeLow+:SCOPE_W];
        end
      end

      // A rule resets to writes only, so a configuration written before
      // reads were classified never steers a read.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          write_enable_q[bank][rule] <= 1'b1;
          read_enable_q[bank][rule]  <= 1'b0;
        end else if (selected && write_word_q[WordDirection]) begin
          write_enable_q[bank][rule] <= write_data_q[DirectionWriteBit];
          read_enable_q[bank][rule]  <= write_data_q[DirectionReadBit];
        end
      end
    end
  end

  // APB READ
  // The read is decoded to one-hot rule and word selects in the setup cycle
  // and the word is picked from the rules in the access phase. The pick ends
  // at PRDATA, so no decode is left in front of the 128-rule mux.
  always_comb begin
    for (int word = 0; word <= int'(WordDirection); word++) begin
      read_word[word] = (rgs_cls_tcam_access.word == 4'(word));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_rule_q <= '0;
      read_word_q <= '0;
    end else if (rgs_cls_tcam_access.valid && !rgs_cls_tcam_access.write) begin
      read_rule_q <= write_rule;
      read_word_q <= read_word;
    end
  end

  always_comb begin
    logic [ValueWords*APB_DATA_W-1:0] value;
    logic [ValueWords*APB_DATA_W-1:0] mask;
    logic valid;
    logic [TAG_INDEX_W-1:0] tag_index;
    logic [ClassW-1:0] rule_class;
    logic [SCOPE_W-1:0] scope;
    logic write_enable;
    logic read_enable;

    value = '0;
    mask = '0;
    valid = 1'b0;
    tag_index = '0;
    rule_class = '0;
    scope = '0;
    write_enable = 1'b0;
    read_enable = 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int rule = 0; rule < NUM_RULES; rule++) begin
        value[KEY_W-1:0] |= value_q[bank][rule] & {KEY_W{read_rule_q[bank][rule]}};
        mask[KEY_W-1:0] |= mask_q[bank][rule] & {KEY_W{read_rule_q[bank][rule]}};
        valid |= valid_q[bank][rule] & read_rule_q[bank][rule];
        tag_index |= tag_index_q[bank][rule] & {TAG_INDEX_W{read_rule_q[bank][rule]}};
        rule_class |= class_q[bank][rule] & {ClassW{read_rule_q[bank][rule]}};
        scope |= scope_q[bank][rule] & {SCOPE_W{read_rule_q[bank][rule]}};
        write_enable |= write_enable_q[bank][rule] & read_rule_q[bank][rule];
        read_enable |= read_enable_q[bank][rule] & read_rule_q[bank][rule];
      end
    end

    cls_rgs_tcam_rdata = '0;
    for (int word = 0; word < ValueWords; word++) begin
      cls_rgs_tcam_rdata |= value[word*APB_DATA_W+:APB_DATA_W] & {APB_DATA_W{read_word_q[word]}};
      cls_rgs_tcam_rdata |= mask[word*APB_DATA_W+:APB_DATA_W]
          & {APB_DATA_W{read_word_q[int'(WordMask0)+word]}};
    end
    cls_rgs_tcam_rdata[ControlValidBit] |= valid & read_word_q[WordControl];
    cls_rgs_tcam_rdata[TAG_INDEX_W-1:0] |= tag_index & {TAG_INDEX_W{read_word_q[WordControl]}};
    cls_rgs_tcam_rdata[ControlClassLow+:ClassW] |= rule_class & {ClassW{read_word_q[WordControl]}};
    cls_rgs_tcam_rdata[ControlScopeLow+:SCOPE_W] |= scope & {SCOPE_W{read_word_q[WordControl]}};
    cls_rgs_tcam_rdata[DirectionWriteBit] |= write_enable & read_word_q[WordDirection];
    cls_rgs_tcam_rdata[DirectionReadBit] |= read_enable & read_word_q[WordDirection];
  end

  // C1 COMPARE
  // A rule that does not apply to the line's scope or kind is skipped as if
  // it were invalid. Both direction vectors come from flops, so the line's
  // kind only picks one of them and stays off the compare.
  for (genvar rule = 0; rule < NUM_RULES; rule++) begin : g_compare
    logic rule_valid;
    logic [KEY_W-1:0] rule_value;
    logic [KEY_W-1:0] rule_mask;

    assign rule_class_c1[rule] = class_q[lookup_epoch_c1][rule];
    assign rule_scope_c1[rule] = scope_q[lookup_epoch_c1][rule];
    assign kind_enable_c1[rule] = lookup_read_c1 ? read_enable_q[lookup_epoch_c1][rule]
        : write_enable_q[lookup_epoch_c1][rule];
    assign rule_valid = valid_q[lookup_epoch_c1][rule] && kind_enable_c1[rule]
        && rule_applies_c1[rule];
    assign rule_value = value_q[lookup_epoch_c1][rule];
    assign rule_mask = mask_q[lookup_epoch_c1][rule];
    assign match_c1[rule] = rule_valid && ((lookup_key_c1 ^ rule_value) & rule_mask) == '0;
  end

  // C1 GROUP ENCODE
  // Every group of eight rules picks its lowest hit and that rule's tag index
  // in C1, so C2 only chooses among eight groups ahead of the tag-table
  // address. The tables of a line's bank cannot change while it is in flight,
  // so reading the tag index a cycle early gives the same result.
  //
  // The pick is a tree of two-way muxes that keep the lower half whenever it
  // has a hit, so only three mux levels follow the scope applicability, the
  // latest signal of C1. Synthesized with the scope match, it left about
  // 100 ps more slack than a one-hot first-hit select.
  for (genvar group = 0; group < NumGroups; group++) begin : g_group
    logic [2*GroupSize-2:0] node_hit;
    logic [2*GroupSize-2:0][TAG_INDEX_W-1:0] node_index;

    for (genvar slot = 0; slot < GroupSize; slot++) begin : g_leaf
      assign node_hit[GroupSize-1+slot]   = match_c1[group*GroupSize+slot];
      assign node_index[GroupSize-1+slot] = tag_index_q[lookup_epoch_c1][group*GroupSize+slot];
    end

    for (genvar node = 0; node < GroupSize - 1; node++) begin : g_node
      assign node_hit[node]   = node_hit[2*node+1] || node_hit[2*node+2];
      assign node_index[node] = node_hit[2*node+1] ? node_index[2*node+1] : node_index[2*node+2];
    end

    assign group_hit_c1[group]   = node_hit[0];
    assign group_index_c1[group] = node_index[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_c2_q <= 1'b0;
    end else begin
      lookup_valid_c2_q <= lookup_valid_c1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_hit_c2_q   <= '0;
      group_index_c2_q <= '0;
    end else if (lookup_valid_c1) begin
      group_hit_c2_q   <= group_hit_c1;
      group_index_c2_q <= group_index_c1;
    end
  end

  // C2 PRIORITY ENCODE
  for (genvar group = 0; group < NumGroups; group++) begin : g_first
    localparam logic [NumGroups-1:0] Below = NumGroups'((1 << group) - 1);
    assign first_one_hot[group] = group_hit_c2_q[group] && ((group_hit_c2_q & Below) == '0);
  end

  always_comb begin
    tag_index_c2 = '0;
    for (int group = 0; group < NumGroups; group++) begin
      tag_index_c2 |= group_index_c2_q[group] & {TAG_INDEX_W{first_one_hot[group]}};
    end
  end

  assign hit_c2 = lookup_valid_c2_q && (group_hit_c2_q != '0);

endmodule
