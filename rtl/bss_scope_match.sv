// Scope of a line and the rules that apply to it, beside the rule TCAM.
module bss_scope_match
  import bss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input scope_t [NUM_BANKS-1:0][NUM_SCOPES-1:0] scopes,

    input  logic                                     lookup_valid_c1,
    input  logic                                     lookup_epoch_c1,
    input  logic        [    RID_W-1:0]              lookup_rid_c1,
    input  logic        [  PASID_W-1:0]              lookup_pasid_c1,
    input  rule_class_e [NUM_RULES-1:0]              rule_class_c1,
    input  logic        [NUM_RULES-1:0][SCOPE_W-1:0] rule_scope_c1,
    output logic        [NUM_RULES-1:0]              rule_applies_c1,
    output scope_sel_t                               scope_c2
);

  localparam int ModeW = $bits(steer_mode_e);
  localparam int FieldW = ModeW + TAG_INDEX_W + TAG_SIZE_W;

  logic [NUM_BANKS-1:0][NUM_SCOPES-1:0] bank_match_c1;
  logic [NUM_SCOPES-1:0] match_c1;
  logic [NUM_SCOPES-1:0] first_one_hot;  // lowest valid match
  logic unscoped_c1;
  logic [NUM_BANKS-1:0] bank_scoped_c1;
  logic [NUM_BANKS-1:0][FieldW-1:0] bank_fields_c1;  // STEER, TAG_BASE, TAG_SIZE
  logic [SCOPE_W-1:0] number_c1;
  logic [ModeW-1:0] steer_mode_c1;
  logic [TAG_INDEX_W-1:0] tag_base_c1;
  logic [TAG_SIZE_W-1:0] tag_size_c1;
  scope_sel_t scope_c1;

  // C1 COMPARE
  // Both banks are compared and the epoch picks the result, so the epoch
  // selects 32 match bits rather than every compared bit of the entries.
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    for (genvar scope = 0; scope < NUM_SCOPES; scope++) begin : g_compare
      logic [  RID_W-1:0] rid_differ;
      logic [PASID_W-1:0] pasid_differ;

      assign rid_differ = (lookup_rid_c1 ^ scopes[bank][scope].rid_value)
          & scopes[bank][scope].rid_mask;
      assign pasid_differ = (lookup_pasid_c1 ^ scopes[bank][scope].pasid_value)
          & scopes[bank][scope].pasid_mask;
      assign bank_match_c1[bank][scope] = scopes[bank][scope].valid && (rid_differ == '0)
          && (pasid_differ == '0);
    end
  end

  assign match_c1 = bank_match_c1[lookup_epoch_c1];

  // LOWEST MATCH
  // Each entry looks at every entry below it at once, so no carry chain
  // forms as it would in the add-one form.
  for (genvar scope = 0; scope < NUM_SCOPES; scope++) begin : g_first
    localparam logic [NUM_SCOPES-1:0] Below = NUM_SCOPES'((64'd1 << scope) - 64'd1);
    assign first_one_hot[scope] = match_c1[scope] && ((match_c1 & Below) == '0);
  end

  assign unscoped_c1 = (match_c1 == '0);

  // RULE APPLICABILITY
  // A SCOPE rule of scope n applies when entry n matches and no entry below
  // it does. That is one compare of the match vector under a mask decoded
  // from the rule's registered scope number, so the rules do not wait for
  // the lowest-match one-hot.
  for (genvar rule = 0; rule < NUM_RULES; rule++) begin : g_rule
    logic [NUM_SCOPES-1:0] number_one_hot;
    logic [NUM_SCOPES-1:0] number_and_below;
    logic in_scope;

    always_comb begin
      for (int scope = 0; scope < NUM_SCOPES; scope++) begin
        number_one_hot[scope]   = (rule_scope_c1[rule] == SCOPE_W'(scope));
        number_and_below[scope] = (rule_scope_c1[rule] >= SCOPE_W'(scope));
      end
    end

    assign in_scope = ((match_c1 ^ number_one_hot) & number_and_below) == '0;

    always_comb begin
      case (rule_class_c1[rule])
        RULE_UNSCOPED: rule_applies_c1[rule] = unscoped_c1;
        RULE_ALL: rule_applies_c1[rule] = 1'b1;
        RULE_SCOPE: rule_applies_c1[rule] = in_scope;
        default: rule_applies_c1[rule] = 1'b0;
      endcase
    end
  end

  // SCOPE FIELDS
  // Each bank picks the fields of its lowest match with a tree of two-way
  // muxes that keeps the lower half whenever it has a match, and the epoch
  // picks a bank at the end. The tree takes the top entry when nothing
  // matches, so only that entry's fields are gated, and an unscoped line
  // reads zero fields.
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_fields
    logic [2*NUM_SCOPES-2:0] node_match;
    logic [2*NUM_SCOPES-2:0][FieldW-1:0] node_fields;

    for (genvar scope = 0; scope < NUM_SCOPES; scope++) begin : g_leaf
      logic [FieldW-1:0] fields;

      assign fields = {
        scopes[bank][scope].steer_mode, scopes[bank][scope].tag_base, scopes[bank][scope].tag_size
      };
      assign node_match[NUM_SCOPES-1+scope] = bank_match_c1[bank][scope];

      if (scope == NUM_SCOPES - 1) begin : g_top
        assign node_fields[NUM_SCOPES-1+scope] = fields & {FieldW{bank_match_c1[bank][scope]}};
      end else begin : g_lower
        assign node_fields[NUM_SCOPES-1+scope] = fields;
      end
    end

    for (genvar node = 0; node < NUM_SCOPES - 1; node++) begin : g_node
      assign node_match[node] = node_match[2*node+1] || node_match[2*node+2];
      assign node_fields[node] = node_match[2*node+1] ? node_fields[2*node+1]
          : node_fields[2*node+2];
    end

    assign bank_scoped_c1[bank] = node_match[0];
    assign bank_fields_c1[bank] = node_fields[0];
  end

  always_comb begin
    number_c1 = '0;
    for (int scope = 0; scope < NUM_SCOPES; scope++) begin
      number_c1 |= SCOPE_W'(scope) & {SCOPE_W{first_one_hot[scope]}};
    end
  end

  assign {steer_mode_c1, tag_base_c1, tag_size_c1} = bank_fields_c1[lookup_epoch_c1];

  assign scope_c1 = '{
          scoped: bank_scoped_c1[lookup_epoch_c1],
          number: number_c1,
          steer_mode: steer_mode_e'(steer_mode_c1),
          tag_base: tag_base_c1,
          tag_size: tag_size_c1
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scope_c2 <= '0;
    end else if (lookup_valid_c1) begin
      scope_c2 <= scope_c1;
    end
  end

endmodule
