// Directed and random testbench for bss_scope_match against a scope-list model.
module tb_bss_scope_match;
  import bss_pkg::*;

  localparam int RandomLookups = 20000;

  logic clk;
  logic rst_n;
  int passed;
  int failed;
  int cycle;

  scope_t [NUM_BANKS-1:0][NUM_SCOPES-1:0] scopes;
  logic lookup_valid_c1;
  logic lookup_epoch_c1;
  logic [RID_W-1:0] lookup_rid_c1;
  logic [PASID_W-1:0] lookup_pasid_c1;
  rule_class_e [NUM_RULES-1:0] rule_class_c1;
  logic [NUM_RULES-1:0][SCOPE_W-1:0] rule_scope_c1;
  logic [NUM_RULES-1:0] rule_applies_c1;
  scope_sel_t scope_c2;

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

  // MODEL
  // The tables the testbench drives, kept apart from the design's port.
  scope_t table_next[NUM_BANKS][NUM_SCOPES];
  rule_class_e class_next[NUM_RULES];
  logic [SCOPE_W-1:0] number_next[NUM_RULES];

  // Expectations one and two edges after the inputs were driven
  bit expect_applies_valid;
  logic [NUM_RULES-1:0] expect_applies;
  bit expect_scope_valid[2];
  scope_sel_t expect_scope[2];

  // Coverage of the cases the specification lists
  int multi_match_lookups;
  int invalid_lower_matches;
  int unscoped_with_valid;
  int scoped_lookups;
  int top_entry_lookups;
  int applied_by_class[4];
  int skipped_by_class[4];

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (200000) @(posedge clk);
    $fatal(1, "watchdog: no result after 200000 cycles");
  end

  function automatic void check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  // The scope is the smallest number among the valid entries whose compared
  // bits all agree with the line's.
  function automatic scope_sel_t model_scope(input bit bank, input logic [RID_W-1:0] rid,
                                             input logic [PASID_W-1:0] pasid,
                                             output int match_count);
    int lowest;
    int lowest_agreeing;  // valid or not
    scope_sel_t result;
    lowest = NUM_SCOPES;
    lowest_agreeing = NUM_SCOPES;
    match_count = 0;
    for (int scope = NUM_SCOPES - 1; scope >= 0; scope--) begin
      bit agrees;
      agrees = 1'b1;
      for (int bit_index = 0; bit_index < RID_W; bit_index++) begin
        if (table_next[bank][scope].rid_mask[bit_index]
            && rid[bit_index] != table_next[bank][scope].rid_value[bit_index]) begin
          agrees = 1'b0;
        end
      end
      for (int bit_index = 0; bit_index < PASID_W; bit_index++) begin
        if (table_next[bank][scope].pasid_mask[bit_index]
            && pasid[bit_index] != table_next[bank][scope].pasid_value[bit_index]) begin
          agrees = 1'b0;
        end
      end
      if (agrees) lowest_agreeing = scope;
      if (agrees && table_next[bank][scope].valid) begin
        match_count++;
        lowest = scope;
      end
    end
    if (lowest_agreeing < lowest && lowest < NUM_SCOPES) invalid_lower_matches++;
    result = '0;
    if (lowest < NUM_SCOPES) begin
      result.scoped = 1'b1;
      result.number = SCOPE_W'(lowest);
      result.steer_mode = table_next[bank][lowest].steer_mode;
      result.tag_base = table_next[bank][lowest].tag_base;
      result.tag_size = table_next[bank][lowest].tag_size;
    end
    return result;
  endfunction

  function automatic bit model_applies(input rule_class_e rule_class,
                                       input logic [SCOPE_W-1:0] number,
                                       input scope_sel_t line_scope);
    case (rule_class)
      RULE_UNSCOPED: return !line_scope.scoped;
      RULE_ALL: return 1'b1;
      RULE_SCOPE: return line_scope.scoped && line_scope.number == number;
      default: return 1'b0;
    endcase
  endfunction

  // ONE CYCLE
  // Applicability is checked one edge after its inputs are driven, and the
  // registered scope one edge later.
  task automatic step(input bit do_lookup, input bit epoch, input logic [RID_W-1:0] rid,
                      input logic [PASID_W-1:0] pasid);
    scope_sel_t line_scope;
    int match_count;

    @(posedge clk);
    cycle++;
    if (expect_applies_valid) begin
      check(rule_applies_c1 == expect_applies, $sformatf(
            "rules apply %h, expected %h", rule_applies_c1, expect_applies));
    end
    if (expect_scope_valid[1]) begin
      check(scope_c2 == expect_scope[1], $sformatf(
            "scope %p, expected %p", scope_c2, expect_scope[1]));
    end

    expect_scope_valid[1] = expect_scope_valid[0];
    expect_scope[1] = expect_scope[0];

    line_scope = model_scope(epoch, rid, pasid, match_count);
    expect_applies_valid = 1'b1;
    for (int rule = 0; rule < NUM_RULES; rule++) begin
      expect_applies[rule] = model_applies(class_next[rule], number_next[rule], line_scope);
    end
    expect_scope_valid[0] = do_lookup;
    expect_scope[0] = line_scope;
    if (do_lookup) begin
      if (match_count > 1) multi_match_lookups++;
      if (line_scope.scoped) scoped_lookups++;
      if (!line_scope.scoped && table_next[epoch][0].valid) unscoped_with_valid++;
      if (line_scope.scoped && line_scope.number == SCOPE_W'(NUM_SCOPES - 1)) top_entry_lookups++;
      for (int rule = 0; rule < NUM_RULES; rule++) begin
        if (expect_applies[rule]) applied_by_class[class_next[rule]]++;
        else skipped_by_class[class_next[rule]]++;
      end
    end

    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int scope = 0; scope < NUM_SCOPES; scope++) begin
        scopes[bank][scope] <= table_next[bank][scope];
      end
    end
    for (int rule = 0; rule < NUM_RULES; rule++) begin
      rule_class_c1[rule] <= class_next[rule];
      rule_scope_c1[rule] <= number_next[rule];
    end
    lookup_valid_c1 <= do_lookup;
    lookup_epoch_c1 <= epoch;
    lookup_rid_c1   <= rid;
    lookup_pasid_c1 <= pasid;
  endtask

  task automatic lookup(input bit epoch, input logic [RID_W-1:0] rid,
                        input logic [PASID_W-1:0] pasid);
    step(1'b1, epoch, rid, pasid);
  endtask

  // Idle cycles still check applicability, which holds for every input
  task automatic idle();
    step(1'b0, 1'($urandom), RID_W'($urandom), PASID_W'($urandom));
  endtask

  function automatic scope_t exact_entry(
      input logic [RID_W-1:0] rid, input logic [PASID_W-1:0] pasid, input steer_mode_e steer_mode,
      input logic [TAG_INDEX_W-1:0] tag_base, input logic [TAG_SIZE_W-1:0] tag_size);
    scope_t entry;
    entry.valid = 1'b1;
    entry.steer_mode = steer_mode;
    entry.tag_base = tag_base;
    entry.tag_size = tag_size;
    entry.rid_value = rid;
    entry.rid_mask = '1;
    entry.pasid_value = pasid;
    entry.pasid_mask = '1;
    return entry;
  endfunction

  function automatic void clear_tables();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int scope = 0; scope < NUM_SCOPES; scope++) table_next[bank][scope] = '0;
    end
  endfunction

  // One rule of each class for every scope number in turn
  function automatic void spread_classes();
    for (int rule = 0; rule < NUM_RULES; rule++) begin
      class_next[rule]  = rule_class_e'(rule % 4);
      number_next[rule] = SCOPE_W'(rule / 2);
    end
  endfunction

  // RANDOM TABLES
  // RID and PASID values come from a few small sets and masks are often
  // partial, so lines match several entries, one entry or none.
  function automatic logic [RID_W-1:0] random_rid();
    return RID_W'($urandom_range(7)) << ($urandom_range(1) * 8);
  endfunction

  function automatic logic [PASID_W-1:0] random_pasid();
    return PASID_W'($urandom_range(5)) << ($urandom_range(1) * 12);
  endfunction

  function automatic void random_tables();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int scope = 0; scope < NUM_SCOPES; scope++) begin
        scope_t entry;
        entry.valid = ($urandom_range(3) != 0);
        entry.steer_mode = steer_mode_e'($urandom);
        entry.tag_base = TAG_INDEX_W'($urandom);
        entry.tag_size = TAG_SIZE_W'($urandom);
        entry.rid_value = ($urandom_range(9) == 0) ? RID_W'($urandom) : random_rid();
        entry.pasid_value = ($urandom_range(9) == 0) ? PASID_W'($urandom) : random_pasid();
        case ($urandom_range(
            3
        ))
          0: entry.rid_mask = '0;
          1: entry.rid_mask = RID_W'($urandom);
          default: entry.rid_mask = '1;
        endcase
        case ($urandom_range(
            3
        ))
          0: entry.pasid_mask = '0;
          1: entry.pasid_mask = PASID_W'($urandom);
          default: entry.pasid_mask = '1;
        endcase
        // Few entries match every line, so higher entries still get lines
        if (entry.rid_mask == '0 && entry.pasid_mask == '0 && $urandom_range(3) != 0) begin
          entry.rid_mask = '1;
        end
        table_next[bank][scope] = entry;
      end
    end
  endfunction

  function automatic void random_classes();
    for (int rule = 0; rule < NUM_RULES; rule++) begin
      class_next[rule] = rule_class_e'($urandom);
      number_next[rule] = ($urandom_range(1) == 0) ? SCOPE_W'($urandom_range(3)) :
          SCOPE_W'($urandom);
    end
  endfunction

  // TEST SEQUENCE
  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    rst_n = 1'b0;
    scopes = '0;
    lookup_valid_c1 = 1'b0;
    lookup_epoch_c1 = 1'b0;
    lookup_rid_c1 = '0;
    lookup_pasid_c1 = '0;
    rule_class_c1 = '{default: RULE_UNSCOPED};
    rule_scope_c1 = '0;
    clear_tables();
    spread_classes();
    expect_applies_valid = 1'b0;
    expect_scope_valid   = '{default: 0};
    repeat (3) @(posedge clk);
    check(scope_c2 == '0, "scope not zero in reset");
    rst_n <= 1'b1;

    // EVERY ENTRY INVALID
    // Every line is unscoped, so only the UNSCOPED and ALL rules apply.
    for (int count = 0; count < 20; count++) begin
      lookup(1'($urandom), RID_W'($urandom), PASID_W'($urandom));
    end

    // Invalid entries that match are passed over in both banks
    for (int scope = 0; scope < NUM_SCOPES; scope++) begin
      table_next[0][scope] = exact_entry(16'h0100, 20'h00abc, STEER_RULE, 10'd5, 11'd8);
      table_next[0][scope].valid = 1'b0;
      table_next[1][scope] = table_next[0][scope];
    end
    lookup(1'b0, 16'h0100, 20'h00abc);
    lookup(1'b1, 16'h0100, 20'h00abc);

    // LOWEST VALID MATCH
    // Entries 3 and 9 both match, entry 1 matches but is invalid, and entry
    // 31 matches alone on another RID.
    clear_tables();
    table_next[0][1] = exact_entry(16'h0100, 20'h00abc, STEER_TPH, 10'd100, 11'd16);
    table_next[0][1].valid = 1'b0;
    table_next[0][3] = exact_entry(16'h0100, 20'h00abc, STEER_RULE, 10'd300, 11'd1024);
    table_next[0][3].pasid_mask = '0;
    table_next[0][9] = exact_entry(16'h0100, 20'h00abc, STEER_WINDOW, 10'd900, 11'd2047);
    table_next[0][NUM_SCOPES-1] = exact_entry(16'h0200, 20'hfffff, STEER_OFF, 10'd1023, 11'd1);
    lookup(1'b0, 16'h0100, 20'h00abc);
    lookup(1'b0, 16'h0100, 20'h12345);
    lookup(1'b0, 16'h0200, 20'hfffff);
    lookup(1'b0, 16'h0200, 20'hffffe);
    lookup(1'b0, 16'h0101, 20'h00abc);
    lookup(1'b1, 16'h0100, 20'h00abc);
    table_next[0][3].valid = 1'b0;
    lookup(1'b0, 16'h0100, 20'h00abc);
    lookup(1'b0, 16'h0100, 20'h12345);
    table_next[0][1].valid = 1'b1;
    lookup(1'b0, 16'h0100, 20'h00abc);

    // Every single-bit miss of an exact entry, RID and PASID
    for (int bit_index = 0; bit_index < RID_W + PASID_W; bit_index++) begin
      logic [RID_W+PASID_W-1:0] line;
      line = {16'h0200, 20'hfffff} ^ ((RID_W + PASID_W)'(1) << bit_index);
      lookup(1'b0, line[RID_W+PASID_W-1:PASID_W], line[PASID_W-1:0]);
    end

    // Mask bits of 0 are not compared
    table_next[1][4] = exact_entry(16'h0033, 20'h00000, STEER_TPH, 10'd44, 11'd4);
    table_next[1][4].pasid_mask = '0;
    table_next[1][6] = exact_entry(16'h0000, 20'h00777, STEER_RULE, 10'd66, 11'd6);
    table_next[1][6].rid_mask = '0;
    table_next[1][8] = exact_entry(16'h0a00, 20'h00070, STEER_WINDOW, 10'd88, 11'd8);
    table_next[1][8].rid_mask = 16'hff00;
    table_next[1][8].pasid_mask = 20'h000f0;
    lookup(1'b1, 16'h0033, 20'h55555);
    lookup(1'b1, 16'h0033, 20'h00777);
    lookup(1'b1, 16'h1234, 20'h00777);
    lookup(1'b1, 16'h0a5a, 20'hfff7f);
    lookup(1'b1, 16'h0b5a, 20'hfff7f);
    lookup(1'b1, 16'h0a5a, 20'hfff6f);

    // Each entry alone, in both banks, with a SCOPE rule for every number
    clear_tables();
    for (int scope = 0; scope < NUM_SCOPES; scope++) begin
      table_next[0][scope] = exact_entry(
          RID_W'(scope + 1),
          PASID_W'(scope * 3),
          steer_mode_e'(2'(scope)),
          TAG_INDEX_W'(scope * 31),
          TAG_SIZE_W'(scope * 33)
      );
      table_next[1][scope] = exact_entry(
          RID_W'(scope + 1),
          PASID_W'(scope * 3),
          steer_mode_e'(2'(scope + 1)),
          TAG_INDEX_W'(scope * 29),
          TAG_SIZE_W'(scope * 35)
      );
    end
    for (int rule = 0; rule < NUM_RULES; rule++) begin
      class_next[rule]  = (rule < NUM_SCOPES) ? RULE_SCOPE : rule_class_e'(rule % 4);
      number_next[rule] = SCOPE_W'(rule);
    end
    for (int scope = 0; scope < NUM_SCOPES; scope++) begin
      lookup(1'b0, RID_W'(scope + 1), PASID_W'(scope * 3));
      lookup(1'b1, RID_W'(scope + 1), PASID_W'(scope * 3));
      idle();
    end
    lookup(1'b0, 16'hffff, 20'hfffff);

    // A lookup in the cycle after another, with the scope of each
    for (int scope = NUM_SCOPES - 1; scope >= 0; scope -= 3) begin
      lookup(1'($urandom), RID_W'(scope + 1), PASID_W'(scope * 3));
    end
    repeat (2) idle();

    // RANDOM TABLES, LINES AND CLASSES
    for (int round = 0; round < 20; round++) begin
      random_tables();
      random_classes();
      for (int count = 0; count < RandomLookups / 20; count++) begin
        if ($urandom_range(7) == 0) idle();
        else lookup(1'($urandom), random_rid(), random_pasid());
        if ($urandom_range(63) == 0) random_classes();
      end
    end
    repeat (3) idle();

    // RESULT
    check(multi_match_lookups > 1000, $sformatf(
          "only %0d lookups matched several entries", multi_match_lookups));
    check(invalid_lower_matches > 100, $sformatf(
          "only %0d lookups passed over a lower matching invalid entry", invalid_lower_matches));
    check(unscoped_with_valid > 500, $sformatf(
          "only %0d unscoped lookups with entry 0 valid", unscoped_with_valid));
    check(top_entry_lookups >= 2, $sformatf("only %0d lookups of entry 31", top_entry_lookups));
    for (int rule_class = 0; rule_class < 3; rule_class++) begin
      check(applied_by_class[rule_class] > 1000, $sformatf(
            "class %0d applied %0d times", rule_class, applied_by_class[rule_class]));
    end
    for (int rule_class = 0; rule_class < 4; rule_class += 2) begin
      check(skipped_by_class[rule_class] > 1000, $sformatf(
            "class %0d skipped %0d times", rule_class, skipped_by_class[rule_class]));
    end
    $display("lookups with several matches %0d, scoped %0d, invalid matches passed over %0d",
             multi_match_lookups, scoped_lookups, invalid_lower_matches);
    $display("applied by class %0d %0d %0d %0d, skipped by class %0d %0d %0d %0d",
             applied_by_class[0], applied_by_class[1], applied_by_class[2], applied_by_class[3],
             skipped_by_class[0], skipped_by_class[1], skipped_by_class[2], skipped_by_class[3]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_bss_scope_match failed");
    end
    $finish;
  end

endmodule
