// Formal harness for bss_scope_match with free scope tables, lines and rule classes.
module bss_scope_match_harness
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
    input logic        [NUM_RULES-1:0][   SCOPE_W-1:0] rule_scope_c1
);

  logic [NUM_RULES-1:0] rule_applies_c1;
  scope_sel_t scope_c2;
  logic started_q = 1'b0;

  // RESET AT THE START
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // REACHED CASES
  formal_cover_top_entry :
  cover property (@(posedge clk) disable iff (!rst_n)
      scope_c2.scoped && scope_c2.number == 5'd31 && scope_c2.steer_mode == STEER_WINDOW);

  formal_cover_two_matches :
  cover property (@(posedge clk) disable iff (!rst_n)
      lookup_valid_c1 && !u_dut.match_c1[0] && (u_dut.match_c1 & (u_dut.match_c1 - 1'b1)) != '0);

  formal_cover_scope_rule_over_unscoped :
  cover property (@(posedge clk) disable iff (!rst_n)
      rule_class_c1[0] == RULE_UNSCOPED && !rule_applies_c1[0]
      && rule_class_c1[1] == RULE_SCOPE && rule_applies_c1[1]
      && rule_class_c1[2] == RULE_SCOPE && !rule_applies_c1[2]);

  formal_cover_unscoped_with_valid_entries :
  cover property (@(posedge clk) disable iff (!rst_n)
      rule_class_c1[NUM_RULES-1] == RULE_UNSCOPED && rule_applies_c1[NUM_RULES-1]
      && scopes[0][0].valid && scopes[0][NUM_SCOPES-1].valid && !lookup_epoch_c1);

  bss_scope_match u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .scopes         (scopes),
      .lookup_valid_c1(lookup_valid_c1),
      .lookup_epoch_c1(lookup_epoch_c1),
      .lookup_rid_c1  (lookup_rid_c1),
      .lookup_pasid_c1(lookup_pasid_c1),
      .rule_class_c1  (rule_class_c1),
      .rule_scope_c1  (rule_scope_c1),
      .rule_applies_c1(rule_applies_c1),
      .scope_c2       (scope_c2)
  );

endmodule
