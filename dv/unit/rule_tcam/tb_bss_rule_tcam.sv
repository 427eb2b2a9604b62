// Directed and random testbench for bss_rule_tcam against a rule-list model.
module tb_bss_rule_tcam;
  import bss_pkg::*;

  localparam int RandomLookups = 6000;
  localparam int RandomAccesses = 3000;
  localparam int WordControl = 8;
  localparam int WordDirection = 9;
  localparam int ScopesInUse = 4;  // SCOPE rules name scopes 0 to 3, so random lines hit them

  logic clk;
  logic rst_n;
  int passed;
  int failed;
  int cycle;

  logic active_bank;
  logic lookup_valid_c1;
  logic lookup_epoch_c1;
  logic lookup_read_c1;
  class_key_t lookup_key_c1;
  logic hit_c2;
  logic [TAG_INDEX_W-1:0] tag_index_c2;
  rule_class_e [NUM_RULES-1:0] rule_class_c1;
  logic [NUM_RULES-1:0][SCOPE_W-1:0] rule_scope_c1;
  logic [NUM_RULES-1:0] rule_applies_c1;
  tcam_access_t rgs_cls_tcam_access;
  logic [APB_DATA_W-1:0] cls_rgs_tcam_rdata;

  bss_rule_tcam u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .active_bank        (active_bank),
      .lookup_valid_c1    (lookup_valid_c1),
      .lookup_epoch_c1    (lookup_epoch_c1),
      .lookup_read_c1     (lookup_read_c1),
      .lookup_key_c1      (lookup_key_c1),
      .hit_c2             (hit_c2),
      .tag_index_c2       (tag_index_c2),
      .rule_class_c1      (rule_class_c1),
      .rule_scope_c1      (rule_scope_c1),
      .rule_applies_c1    (rule_applies_c1),
      .rgs_cls_tcam_access(rgs_cls_tcam_access),
      .cls_rgs_tcam_rdata (cls_rgs_tcam_rdata)
  );

  // MODEL
  logic [KEY_W-1:0] model_value[NUM_BANKS][NUM_RULES];
  logic [KEY_W-1:0] model_mask[NUM_BANKS][NUM_RULES];
  bit model_valid[NUM_BANKS][NUM_RULES];
  logic [TAG_INDEX_W-1:0] model_tag[NUM_BANKS][NUM_RULES];
  logic [1:0] model_class[NUM_BANKS][NUM_RULES];
  logic [SCOPE_W-1:0] model_scope[NUM_BANKS][NUM_RULES];
  bit model_write_enable[NUM_BANKS][NUM_RULES];
  bit model_read_enable[NUM_BANKS][NUM_RULES];

  // Expectations two edges after the inputs were driven
  bit expect_lookup[2];
  bit expect_hit[2];
  logic [TAG_INDEX_W-1:0] expect_tag[2];
  bit expect_read[2];
  logic [APB_DATA_W-1:0] expect_rdata[2];

  // Class and scope number of every rule in the lookup bank, one edge later
  bit expect_classes;
  logic [NUM_RULES-1:0][1:0] expect_class;
  logic [NUM_RULES-1:0][SCOPE_W-1:0] expect_scope;

  // A write lands in the rules at the end of the cycle after its access
  bit pending_write;
  bit pending_bank;
  int pending_rule;
  int pending_word;
  logic [APB_DATA_W-1:0] pending_data;

  // Coverage of the cases the plan asks for
  int multi_match_lookups;
  int dont_care_hits;
  int hits_by_bank[NUM_BANKS];
  int misses;
  int skipped_first_match;  // the lowest matching rule did not apply
  int class_hits[4];
  int kind_hits[2];  // write, read
  int skipped_by_direction;  // the lowest matching rule lacked the enable of the kind

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (100000) @(posedge clk);
    $fatal(1, "watchdog: no result after 100000 cycles");
  end

  function automatic void check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  // A rule that does not apply, or lacks the enable of the lookup's kind,
  // is passed over as if it were invalid
  function automatic int model_first_match(
      input bit bank, input logic [KEY_W-1:0] key, input logic [NUM_RULES-1:0] applies,
      input bit read, output int match_count, output bit skipped, output bit skipped_direction);
    int first;
    first = -1;
    match_count = 0;
    skipped = 1'b0;
    skipped_direction = 1'b0;
    for (int rule = 0; rule < NUM_RULES; rule++) begin
      logic [KEY_W-1:0] differ;
      bit enabled;
      differ  = (key ^ model_value[bank][rule]) & model_mask[bank][rule];
      enabled = read ? model_read_enable[bank][rule] : model_write_enable[bank][rule];
      if (model_valid[bank][rule] && differ == '0) begin
        if (!enabled) begin
          if (first < 0) skipped_direction = 1'b1;
        end else if (!applies[rule]) begin
          if (first < 0) skipped = 1'b1;
        end else begin
          match_count++;
          if (first < 0) first = rule;
        end
      end
    end
    return first;
  endfunction

  function automatic logic [APB_DATA_W-1:0] model_read(input bit bank, input int rule,
                                                       input int word);
    logic [4*APB_DATA_W-1:0] value;
    logic [4*APB_DATA_W-1:0] mask;
    value = {16'b0, model_value[bank][rule]};
    mask  = {16'b0, model_mask[bank][rule]};
    if (word < 4) return value[word*APB_DATA_W+:APB_DATA_W];
    if (word < 8) return mask[(word-4)*APB_DATA_W+:APB_DATA_W];
    if (word == WordControl) begin
      return {
        model_valid[bank][rule],
        6'b0,
        model_scope[bank][rule],
        2'b0,
        model_class[bank][rule],
        6'b0,
        model_tag[bank][rule]
      };
    end
    if (word == WordDirection) begin
      return {30'b0, model_read_enable[bank][rule], model_write_enable[bank][rule]};
    end
    return '0;
  endfunction

  function automatic void model_write(input bit bank, input int rule, input int word,
                                      input logic [APB_DATA_W-1:0] data);
    logic [4*APB_DATA_W-1:0] value;
    logic [4*APB_DATA_W-1:0] mask;
    value = {16'b0, model_value[bank][rule]};
    mask  = {16'b0, model_mask[bank][rule]};
    if (word < 4) value[word*APB_DATA_W+:APB_DATA_W] = data;
    else if (word < 8) mask[(word-4)*APB_DATA_W+:APB_DATA_W] = data;
    else if (word == WordControl) begin
      model_valid[bank][rule] = data[31];
      model_scope[bank][rule] = data[24:20];
      model_class[bank][rule] = data[17:16];
      model_tag[bank][rule]   = data[TAG_INDEX_W-1:0];
    end else if (word == WordDirection) begin
      model_write_enable[bank][rule] = data[0];
      model_read_enable[bank][rule]  = data[1];
    end
    model_value[bank][rule] = value[KEY_W-1:0];
    model_mask[bank][rule]  = mask[KEY_W-1:0];
  endfunction

  // ONE CYCLE
  // Outputs are checked before this edge's inputs are driven. A lookup sees
  // the writes of two or more cycles before it, and a read also sees the
  // write of the cycle before it.
  task automatic step(input bit do_lookup, input bit epoch, input logic [KEY_W-1:0] key,
                      input logic [NUM_RULES-1:0] applies, input bit do_access, input bit write,
                      input int rule, input int word, input logic [APB_DATA_W-1:0] data,
                      input bit read = 1'b0);
    int first;
    int match_count;
    bit skipped;
    bit skipped_direction;

    @(posedge clk);
    cycle++;
    if (expect_classes) begin
      check(rule_class_c1 == expect_class, $sformatf(
            "rule classes %h, expected %h", rule_class_c1, expect_class));
      check(rule_scope_c1 == expect_scope, $sformatf(
            "rule scope numbers %h, expected %h", rule_scope_c1, expect_scope));
    end
    if (expect_lookup[1]) begin
      check(hit_c2 == expect_hit[1], $sformatf("hit %0b, expected %0b", hit_c2, expect_hit[1]));
      if (expect_hit[1]) begin
        check(tag_index_c2 == expect_tag[1], $sformatf(
              "tag index %0d, expected %0d", tag_index_c2, expect_tag[1]));
      end
    end else begin
      check(!hit_c2, "hit without a lookup");
    end
    if (expect_read[1]) begin
      check(cls_rgs_tcam_rdata == expect_rdata[1], $sformatf(
            "read data %h, expected %h", cls_rgs_tcam_rdata, expect_rdata[1]));
    end

    expect_lookup[1] = expect_lookup[0];
    expect_hit[1] = expect_hit[0];
    expect_tag[1] = expect_tag[0];
    expect_read[1] = expect_read[0];
    expect_rdata[1] = expect_rdata[0];

    expect_lookup[0] = do_lookup;
    expect_hit[0] = 1'b0;
    expect_read[0] = do_access && !write;
    expect_classes = 1'b1;
    for (int index = 0; index < NUM_RULES; index++) begin
      expect_class[index] = model_class[epoch][index];
      expect_scope[index] = model_scope[epoch][index];
    end
    if (do_lookup) begin
      first = model_first_match(epoch, key, applies, read, match_count, skipped, skipped_direction);
      expect_hit[0] = (first >= 0);
      expect_tag[0] = (first >= 0) ? model_tag[epoch][first] : '0;
      if (skipped) skipped_first_match++;
      if (skipped_direction) skipped_by_direction++;
      if (first >= 0) kind_hits[read]++;
      if (first >= 0) class_hits[model_class[epoch][first]]++;
      if (match_count > 1) multi_match_lookups++;
      if (first >= 0 && model_mask[epoch][first] == '0) dont_care_hits++;
      if (first >= 0) hits_by_bank[epoch]++;
      else misses++;
    end
    if (pending_write) begin
      model_write(pending_bank, pending_rule, pending_word, pending_data);
    end
    if (do_access && !write) begin
      expect_rdata[0] = model_read(!active_bank, rule, word);
    end
    pending_write = do_access && write;
    pending_bank  = !active_bank;
    pending_rule  = rule;
    pending_word  = word;
    pending_data  = data;

    lookup_valid_c1 <= do_lookup;
    lookup_epoch_c1 <= epoch;
    lookup_read_c1 <= read;
    lookup_key_c1 <= key;
    rule_applies_c1 <= applies;
    rgs_cls_tcam_access.valid <= do_access;
    rgs_cls_tcam_access.write <= write;
    rgs_cls_tcam_access.rule <= RULE_W'(rule);
    rgs_cls_tcam_access.word <= 4'(word);
    rgs_cls_tcam_access.wdata <= data;
  endtask

  task automatic idle();
    step(1'b0, 1'($urandom), '0, '1, 1'b0, 1'b0, 0, 0, '0);
  endtask

  task automatic write_word(input int rule, input int word, input logic [APB_DATA_W-1:0] data);
    step(1'b0, 1'b0, '0, '1, 1'b1, 1'b1, rule, word, data);
  endtask

  task automatic read_word(input int rule, input int word);
    step(1'b0, 1'b0, '0, '1, 1'b1, 1'b0, rule, word, '0);
  endtask

  task automatic lookup_applies(input bit epoch, input logic [KEY_W-1:0] key,
                                input logic [NUM_RULES-1:0] applies);
    step(1'b1, epoch, key, applies, 1'b0, 1'b0, 0, 0, '0);
  endtask

  // Every rule applies, as for an unscoped line with every rule UNSCOPED
  task automatic lookup(input bit epoch, input logic [KEY_W-1:0] key);
    lookup_applies(epoch, key, '1);
  endtask

  task automatic lookup_read(input bit epoch, input logic [KEY_W-1:0] key);
    step(1'b1, epoch, key, '1, 1'b0, 1'b0, 0, 0, '0, 1'b1);
  endtask

  // Bits 31:2 of the direction word are not stored.
  task automatic write_direction(input int rule, input bit write, input bit read);
    write_word(rule, WordDirection, {30'($urandom), read, write});
  endtask

  // The rules of the model's classes that apply to a line of the given
  // scope, or to an unscoped line when the scope is negative
  function automatic logic [NUM_RULES-1:0] applies_for_scope(input bit bank, input int scope);
    logic [NUM_RULES-1:0] applies;
    for (int rule = 0; rule < NUM_RULES; rule++) begin
      case (model_class[bank][rule])
        2'd0: applies[rule] = (scope < 0);
        2'd1: applies[rule] = 1'b1;
        2'd2: applies[rule] = (scope >= 0) && (int'(model_scope[bank][rule]) == scope);
        default: applies[rule] = 1'b0;
      endcase
    end
    return applies;
  endfunction

  // Mostly the applicability of a random line scope, sometimes any vector
  function automatic logic [NUM_RULES-1:0] random_applies(input bit bank);
    case ($urandom_range(
        7
    ))
      0: return {$urandom, $urandom};
      1: return '1;
      default: return applies_for_scope(bank, int'($urandom_range(ScopesInUse)) - 1);
    endcase
  endfunction

  // Bits 30:25, 19:18 and 15:10 of the control word are not stored, so they
  // are written with random values.
  task automatic write_control(input int rule, input bit valid, input logic [1:0] rule_class,
                               input logic [SCOPE_W-1:0] scope, input logic [TAG_INDEX_W-1:0] tag);
    write_word(rule, WordControl, {
               valid, 6'($urandom), scope, 2'($urandom), rule_class, 6'($urandom), tag});
  endtask

  task automatic write_rule(input int rule, input logic [KEY_W-1:0] value,
                            input logic [KEY_W-1:0] mask, input bit valid,
                            input logic [TAG_INDEX_W-1:0] tag, input logic [1:0] rule_class = 2'd0,
                            input logic [SCOPE_W-1:0] scope = '0);
    logic [4*APB_DATA_W-1:0] value_words;
    logic [4*APB_DATA_W-1:0] mask_words;
    value_words = {16'b0, value};
    mask_words  = {16'b0, mask};
    for (int word = 0; word < 4; word++) begin
      write_word(rule, word, value_words[word*APB_DATA_W+:APB_DATA_W]);
      write_word(rule, 4 + word, mask_words[word*APB_DATA_W+:APB_DATA_W]);
    end
    write_control(rule, valid, rule_class, scope, tag);
  endtask

  // Idle cycles on both sides keep every expectation on one side of the flip.
  task automatic set_active(input bit bank);
    repeat (2) idle();
    active_bank <= bank;
    idle();
  endtask

  function automatic logic [KEY_W-1:0] random_key();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // A sparse mask compares a few fields, so random keys still hit.
  function automatic logic [KEY_W-1:0] random_mask();
    logic [KEY_W-1:0] mask;
    case ($urandom_range(
        5
    ))
      0: mask = '0;
      1: mask = random_key();
      default: begin
        mask = '0;
        repeat ($urandom_range(1, 6)) mask[$urandom_range(KEY_W-1)] = 1'b1;
      end
    endcase
    return mask;
  endfunction

  // A key built from a rule with its don't-care bits randomized, or one
  // compared bit flipped for a near miss.
  function automatic logic [KEY_W-1:0] key_near_rule(input bit bank);
    int rule;
    logic [KEY_W-1:0] key;
    rule = $urandom_range(NUM_RULES - 1);
    key = (model_value[bank][rule] & model_mask[bank][rule])
        | (random_key() & ~model_mask[bank][rule]);
    if ($urandom_range(3) == 0) key[$urandom_range(KEY_W-1)] ^= 1'b1;
    return key;
  endfunction

  function automatic logic [1:0] random_class();
    int pick;
    pick = $urandom_range(19);
    if (pick < 8) return 2'd0;
    if (pick < 13) return 2'd1;
    if (pick < 18) return 2'd2;
    return 2'd3;
  endfunction

  // Most rules take both kinds, so random lookups of either kind hit often.
  task automatic program_random_bank();
    for (int rule = 0; rule < NUM_RULES; rule++) begin
      write_rule(rule, random_key(), random_mask(), ($urandom_range(7) != 0),
                 TAG_INDEX_W'($urandom), random_class(), SCOPE_W'($urandom_range(ScopesInUse - 1)));
      case ($urandom_range(
          5
      ))
        0: write_direction(rule, 1'b1, 1'b0);
        1: write_direction(rule, 1'b0, 1'b1);
        2: write_direction(rule, 1'b0, 1'b0);
        default: write_direction(rule, 1'b1, 1'b1);
      endcase
    end
  endtask

  // TEST SEQUENCE
  initial begin
    logic [KEY_W-1:0] key;

    passed = 0;
    failed = 0;
    cycle = 0;
    rst_n = 1'b0;
    active_bank = 1'b1;
    lookup_valid_c1 = 1'b0;
    lookup_epoch_c1 = 1'b0;
    lookup_read_c1 = 1'b0;
    lookup_key_c1 = '0;
    rule_applies_c1 = '1;
    rgs_cls_tcam_access = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int rule = 0; rule < NUM_RULES; rule++) begin
        model_value[bank][rule] = '0;
        model_mask[bank][rule] = '0;
        model_valid[bank][rule] = 1'b0;
        model_tag[bank][rule] = '0;
        model_class[bank][rule] = 2'd0;
        model_scope[bank][rule] = '0;
        model_write_enable[bank][rule] = 1'b1;
        model_read_enable[bank][rule] = 1'b0;
      end
    end
    expect_classes = 1'b0;
    expect_lookup = '{default: 0};
    expect_read = '{default: 0};
    pending_write = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Reset state: every rule invalid, every word zero and every rule for
    // writes only, in both banks
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      set_active(!bank);
      for (int rule = 0; rule < NUM_RULES; rule += 9) begin
        for (int word = 0; word <= WordDirection; word++) read_word(rule, word);
      end
      for (int rule = 0; rule < NUM_RULES; rule++) read_word(rule, WordDirection);
      lookup(bank, random_key());
      lookup(bank, '0);
    end

    // PRIORITY AMONG OVERLAPPING RULES
    // Bank 0 is the shadow while bank 1 is active.
    set_active(1'b1);
    key = random_key();
    write_rule(40, '0, '0, 1'b1, 10'd400);
    write_rule(9, key, {KEY_W{1'b1}}, 1'b1, 10'd90);
    write_rule(5, key & {{LINE_ADDR_W{1'b1}}, {(KEY_W - LINE_ADDR_W) {1'b0}}}, {
               {LINE_ADDR_W{1'b1}}, {(KEY_W - LINE_ADDR_W) {1'b0}}}, 1'b1, 10'd50);
    write_rule(7, key, {KEY_W{1'b1}}, 1'b0, 10'd70);
    lookup(1'b0, key);
    lookup(1'b0, key ^ 1'b1);
    lookup(1'b0, key ^ {1'b1, {(KEY_W - 1) {1'b0}}});
    write_word(5, WordControl, 32'd50);
    lookup(1'b0, key);
    write_word(9, WordControl, 32'd90);
    lookup(1'b0, key);
    write_word(7, WordControl, {1'b1, 31'd70});
    lookup(1'b0, key);
    lookup(1'b0, random_key());
    write_word(40, WordControl, 32'd400);
    lookup(1'b0, random_key());
    lookup(1'b1, key);
    repeat (2) idle();

    // Each rule alone matches only its own key, and every slot can win
    for (int rule = 0; rule < NUM_RULES; rule++) begin
      write_rule(rule, random_key(), {KEY_W{1'b1}}, 1'b1, TAG_INDEX_W'(rule * 13 + 1));
    end
    for (int rule = NUM_RULES - 1; rule >= 0; rule--) begin
      lookup(1'b0, model_value[0][rule]);
    end

    // RULES THAT DO NOT APPLY
    // With one rule per key, a rule left out of the applicability vector
    // misses, and a rule that applies alone still hits.
    for (int rule = 0; rule < NUM_RULES; rule++) begin
      logic [NUM_RULES-1:0] one_rule;
      one_rule = '0;
      one_rule[rule] = 1'b1;
      lookup_applies(1'b0, model_value[0][rule], ~one_rule);
      lookup_applies(1'b0, model_value[0][rule], one_rule);
    end
    lookup_applies(1'b0, model_value[0][17], '0);

    // A lower rule that matches every key is skipped when it does not apply
    write_rule(2, '0, '0, 1'b1, 10'd222, 2'd0);
    repeat (2) idle();
    lookup_applies(1'b0, model_value[0][20], '1);
    lookup_applies(1'b0, model_value[0][20], ~(64'd1 << 2));
    lookup_applies(1'b0, model_value[0][20], ~((64'd1 << 2) | (64'd1 << 20)));
    lookup_applies(1'b0, model_value[0][1], ~(64'd1 << 2));

    // Class and scope number of the control word, read back and exported for
    // the lookup bank only
    for (int rule = 0; rule < NUM_RULES; rule++) begin
      write_control(rule, 1'b1, 2'(rule), SCOPE_W'(rule * 7), TAG_INDEX_W'(rule * 13 + 1));
    end
    repeat (2) idle();
    for (int rule = 0; rule < NUM_RULES; rule += 5) begin
      read_word(rule, WordControl);
      lookup(1'b0, model_value[0][rule]);
      lookup(1'b1, model_value[0][rule]);
    end
    for (int rule = 0; rule < NUM_RULES; rule += 3) begin
      write_control(rule, 1'b1, 2'd0, '0, TAG_INDEX_W'(rule * 13 + 1));
      read_word(rule, WordControl);
    end
    repeat (2) idle();

    // DIRECTION ENABLES
    // A rule valid from reset hits writes and misses reads. Then each of the
    // four enable settings on a rule of its own key, looked up as a read and
    // as a write, and a read-only rule below a write-only rule of the same
    // key, so each kind finds its own rule.
    write_rule(30, model_value[0][30], {KEY_W{1'b1}}, 1'b1, 10'd300);
    repeat (2) idle();
    lookup(1'b0, model_value[0][30]);
    lookup_read(1'b0, model_value[0][30]);
    for (int setting = 0; setting < 4; setting++) begin
      for (int rule = setting; rule < NUM_RULES; rule += 4) begin
        write_direction(rule, setting[0], setting[1]);
        read_word(rule, WordDirection);
      end
    end
    repeat (2) idle();
    for (int rule = 0; rule < NUM_RULES; rule++) begin
      lookup(1'b0, model_value[0][rule]);
      lookup_read(1'b0, model_value[0][rule]);
    end
    key = random_key();
    write_rule(11, key, {KEY_W{1'b1}}, 1'b1, 10'd111);
    write_direction(11, 1'b0, 1'b1);
    write_rule(12, key, {KEY_W{1'b1}}, 1'b1, 10'd121);
    write_direction(12, 1'b1, 1'b0);
    repeat (2) idle();
    lookup(1'b0, key);
    lookup_read(1'b0, key);
    write_direction(11, 1'b1, 1'b1);
    lookup(1'b0, key);
    lookup_read(1'b0, key);
    repeat (2) idle();
    lookup(1'b0, key);
    lookup_read(1'b0, key);

    // The control word leaves the enables as they are, and the other bank
    // keeps its own.
    write_control(11, 1'b1, 2'd0, '0, 10'd112);
    read_word(11, WordDirection);
    repeat (2) idle();
    lookup_read(1'b0, key);
    lookup_read(1'b1, key);
    lookup(1'b1, model_value[1][0]);
    repeat (2) idle();

    // BOTH BANKS, RANDOM RULES
    program_random_bank();
    set_active(1'b0);
    program_random_bank();
    write_rule(NUM_RULES - 1, '0, '0, 1'b1, 10'd1023);
    repeat (2) idle();
    for (int lookup_count = 0; lookup_count < RandomLookups; lookup_count++) begin
      bit epoch;
      epoch = 1'($urandom);
      step(1'b1, epoch, ($urandom_range(3) == 0) ? random_key() : key_near_rule(epoch),
           random_applies(epoch), 1'b0, 1'b0, 0, 0, '0, 1'($urandom));
    end

    // APB ACCESS WHILE THE ACTIVE BANK IS LOOKED UP
    for (int access_count = 0; access_count < RandomAccesses; access_count++) begin
      bit epoch;
      epoch = active_bank;
      step(1'($urandom), epoch, key_near_rule(epoch), random_applies(epoch), 1'b1, 1'($urandom),
           $urandom_range(NUM_RULES - 1), $urandom_range(WordDirection), $urandom, 1'($urandom));
      if (access_count % 1000 == 999) set_active(!active_bank);
    end
    repeat (3) idle();

    // RESULT
    check(multi_match_lookups > 100, $sformatf(
          "only %0d lookups matched several rules", multi_match_lookups));
    check(dont_care_hits > 10, $sformatf("only %0d all-don't-care hits", dont_care_hits));
    check(hits_by_bank[0] > 100 && hits_by_bank[1] > 100, "a bank saw few hits");
    check(misses > 100, $sformatf("only %0d misses", misses));
    check(skipped_first_match > 100, $sformatf(
          "only %0d lookups skipped a matching rule", skipped_first_match));
    check(kind_hits[0] > 1000 && kind_hits[1] > 1000, $sformatf(
          "only %0d write and %0d read hits", kind_hits[0], kind_hits[1]));
    check(skipped_by_direction > 100, $sformatf(
          "only %0d lookups skipped a rule by its enable", skipped_by_direction));
    for (int rule_class = 0; rule_class < 3; rule_class++) begin
      check(class_hits[rule_class] > 50, $sformatf(
            "only %0d hits on rules of class %0d", class_hits[rule_class], rule_class));
    end
    $display("lookups with several matches %0d, all-don't-care hits %0d, misses %0d",
             multi_match_lookups, dont_care_hits, misses);
    $display("skipped matches %0d, hits by class %0d %0d %0d %0d", skipped_first_match,
             class_hits[0], class_hits[1], class_hits[2], class_hits[3]);
    $display("write hits %0d, read hits %0d, skipped by enable %0d", kind_hits[0], kind_hits[1],
             skipped_by_direction);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_bss_rule_tcam failed");
    end
    $finish;
  end

endmodule
