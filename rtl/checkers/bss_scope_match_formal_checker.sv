// Scope and rule applicability of bss_scope_match against the specified rules, proved formally.
module bss_scope_match_formal_checker
  import bss_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input scope_t      [NUM_BANKS-1:0][NUM_SCOPES-1:0] scopes,
    input logic                                        lookup_valid_c1,
    input logic                                        lookup_epoch_c1,
    input logic        [    RID_W-1:0]                 lookup_rid_c1,
    input logic        [  PASID_W-1:0]                 lookup_pasid_c1,
    input rule_class_e [NUM_RULES-1:0]                 rule_class_c1,
    input logic        [NUM_RULES-1:0][   SCOPE_W-1:0] rule_scope_c1,
    input logic        [NUM_RULES-1:0]                 rule_applies_c1,
    input scope_sel_t                                  scope_c2
);

  scope_sel_t expected_scope;
  logic [NUM_RULES-1:0] expected_applies;

  // HISTORY
  logic history_valid_q;  // out of reset for a full cycle
  logic lookup_q;
  scope_sel_t expected_scope_q;
  scope_sel_t scope_past_q;

  // SPECIFIED SCOPE
  // The entries are walked from the top down, so the last match written is
  // the lowest-numbered one.
  always_comb begin
    expected_scope = '0;
    for (int scope = NUM_SCOPES - 1; scope >= 0; scope--) begin
      scope_t entry;
      entry = scopes[lookup_epoch_c1][scope];
      if (entry.valid && ((lookup_rid_c1 ^ entry.rid_value) & entry.rid_mask) == '0
          && ((lookup_pasid_c1 ^ entry.pasid_value) & entry.pasid_mask) == '0) begin
        expected_scope = '{
            scoped: 1'b1,
            number: SCOPE_W'(scope),
            steer_mode: entry.steer_mode,
            tag_base: entry.tag_base,
            tag_size: entry.tag_size
        };
      end
    end
  end

  // SPECIFIED APPLICABILITY
  always_comb begin
    for (int rule = 0; rule < NUM_RULES; rule++) begin
      case (rule_class_c1[rule])
        RULE_UNSCOPED: expected_applies[rule] = !expected_scope.scoped;
        RULE_ALL: expected_applies[rule] = 1'b1;
        RULE_SCOPE:
        expected_applies[rule] = expected_scope.scoped
            && (expected_scope.number == rule_scope_c1[rule]);
        default: expected_applies[rule] = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_valid_q <= 1'b0;
      lookup_q <= 1'b0;
      expected_scope_q <= '0;
      scope_past_q <= '0;
    end else begin
      history_valid_q <= 1'b1;
      lookup_q <= lookup_valid_c1;
      expected_scope_q <= expected_scope;
      scope_past_q <= scope_c2;
    end
  end

  // PROPERTIES
  formal_rule_applies :
  assert property (@(posedge clk) disable iff (!rst_n) rule_applies_c1 == expected_applies)
  else $error("rule applicability differs from the rule classes");

  formal_scope_of_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      !history_valid_q || !lookup_q || scope_c2 == expected_scope_q)
  else $error("scope differs from the lowest valid match");

  formal_scope_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !history_valid_q || lookup_q || scope_c2 == scope_past_q)
  else $error("scope changed without a lookup");

endmodule
