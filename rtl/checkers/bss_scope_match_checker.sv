// Scope choice and rule applicability assertions for bss_scope_match.
module bss_scope_match_checker
  import bss_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input scope_t      [ NUM_BANKS-1:0][NUM_SCOPES-1:0] scopes,
    input logic                                         lookup_valid_c1,
    input logic                                         lookup_epoch_c1,
    input logic        [     RID_W-1:0]                 lookup_rid_c1,
    input logic        [   PASID_W-1:0]                 lookup_pasid_c1,
    input rule_class_e [ NUM_RULES-1:0]                 rule_class_c1,
    input logic        [ NUM_RULES-1:0][   SCOPE_W-1:0] rule_scope_c1,
    input logic        [ NUM_RULES-1:0]                 rule_applies_c1,
    input scope_sel_t                                   scope_c2,
    input logic        [NUM_SCOPES-1:0]                 first_one_hot
);

  scope_sel_t line_scope;
  logic [NUM_RULES-1:0] unscoped_rules;
  logic [NUM_RULES-1:0] all_rules;
  logic [NUM_RULES-1:0] scope_rules;
  logic [NUM_RULES-1:0] none_rules;
  logic [NUM_RULES-1:0] own_scope_rules;  // SCOPE rules naming the line's scope
  scope_sel_t line_scope_q;
  scope_sel_t scope_q;

  // LINE SCOPE
  // Entries are searched upward and the search stops at the first match.
  always_comb begin
    bit found;

    line_scope = '0;
    found = 1'b0;
    for (int scope = 0; scope < NUM_SCOPES; scope++) begin
      scope_t entry;
      entry = scopes[lookup_epoch_c1][scope];
      if (!found && entry.valid
          && (lookup_rid_c1 & entry.rid_mask) == (entry.rid_value & entry.rid_mask)
          && (lookup_pasid_c1 & entry.pasid_mask) == (entry.pasid_value & entry.pasid_mask)) begin
        found = 1'b1;
        line_scope.scoped = 1'b1;
        line_scope.number = SCOPE_W'(scope);
        line_scope.steer_mode = entry.steer_mode;
        line_scope.tag_base = entry.tag_base;
        line_scope.tag_size = entry.tag_size;
      end
    end
  end

  // RULES BY CLASS
  always_comb begin
    for (int rule = 0; rule < NUM_RULES; rule++) begin
      unscoped_rules[rule] = (rule_class_c1[rule] == RULE_UNSCOPED);
      all_rules[rule] = (rule_class_c1[rule] == RULE_ALL);
      scope_rules[rule] = (rule_class_c1[rule] == RULE_SCOPE);
      none_rules[rule] = (rule_class_c1[rule] == RULE_NONE);
      own_scope_rules[rule] = scope_rules[rule] && line_scope.scoped
          && (rule_scope_c1[rule] == line_scope.number);
    end
  end

  // PREVIOUS CYCLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_scope_q <= '0;
      scope_q <= '0;
    end else begin
      line_scope_q <= line_scope;
      scope_q <= scope_c2;
    end
  end

  // SCOPE OF A LOOKUP
  scope_is_lowest_valid_match :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid_c1 |=> scope_c2 == line_scope_q)
  else $error("scope %p, expected %p", $sampled(scope_c2), $sampled(line_scope_q));

  scope_held_without_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) !lookup_valid_c1 |=> scope_c2 == scope_q)
  else $error("scope changed without a lookup");

  first_match_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(first_one_hot))
  else $error("more than one scope chosen: %h", $sampled(first_one_hot));

  // APPLICABILITY BY CLASS
  unscoped_rules_apply_to_unscoped_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rule_applies_c1 & unscoped_rules) == (line_scope.scoped ? '0 : unscoped_rules))
  else
    $error(
        "UNSCOPED rules apply %h, expected %h",
        $sampled(
            rule_applies_c1 & unscoped_rules
        ),
        $sampled(
            line_scope.scoped ? '0 : unscoped_rules
        )
    );

  all_rules_apply :
  assert property (@(posedge clk) disable iff (!rst_n) (rule_applies_c1 & all_rules) == all_rules)
  else
    $error("ALL rules apply %h of %h", $sampled(rule_applies_c1 & all_rules), $sampled(all_rules));

  scope_rules_apply_to_own_scope :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rule_applies_c1 & scope_rules) == own_scope_rules)
  else
    $error(
        "SCOPE rules apply %h, expected %h",
        $sampled(
            rule_applies_c1 & scope_rules
        ),
        $sampled(
            own_scope_rules
        )
    );

  class_3_never_applies :
  assert property (@(posedge clk) disable iff (!rst_n) (rule_applies_c1 & none_rules) == '0)
  else $error("class 3 rules apply %h", $sampled(rule_applies_c1 & none_rules));

  // KNOWN VALUES
  lookup_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(lookup_valid_c1))
  else $error("scope lookup valid is unknown");

  applies_known :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid_c1 |-> !$isunknown(
      rule_applies_c1
  ))
  else $error("rule applicability is unknown for a lookup");

endmodule
