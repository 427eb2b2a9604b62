// Directed and random testbench for bss_credit_tracker against a count model.
module tb_bss_credit_tracker;
  import bss_pkg::*;

  localparam int RandomCycles = 40000;
  localparam int PhaseCycles = 2000;
  localparam int ReturnDelay = 2;  // a return offered in cycle c is seen by checks from c+2

  logic clk;
  logic rst_n;
  int passed;
  int failed;
  int cycle;

  logic [SLICE_W-1:0] check_slice;
  logic [PARTITION_W-1:0] primary_partition;
  logic [CREDIT_W-1:0] primary_limit;
  logic primary_available;
  logic [PARTITION_W-1:0] donor_partition;
  logic [CREDIT_W-1:0] donor_limit;
  logic donor_available;
  logic consume_valid;
  logic consume_donor;
  logic [NUM_SLICES-1:0] slice_credit_valid;
  logic [NUM_SLICES-1:0][PARTITION_W-1:0] slice_credit_partition;
  part_event_t [NUM_SLICES-1:0] trk_cls_nack_credit;
  credit_event_t trk_cls_redirect_credit;
  err_event_t [NUM_SLICES-1:0] cls_evt_credit;
  logic [NUM_SLICES-1:0] check_slice_one_hot;
  logic [NUM_PARTITIONS-1:0] primary_one_hot;
  logic [NUM_PARTITIONS-1:0] donor_one_hot;

  // ONE-HOT SELECTS
  always_comb begin
    check_slice_one_hot = '0;
    primary_one_hot = '0;
    donor_one_hot = '0;
    check_slice_one_hot[check_slice] = 1'b1;
    primary_one_hot[primary_partition] = 1'b1;
    donor_one_hot[donor_partition] = 1'b1;
  end

  bss_credit_tracker u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .check_slice_one_hot    (check_slice_one_hot),
      .primary_one_hot        (primary_one_hot),
      .primary_limit          (primary_limit),
      .primary_available      (primary_available),
      .donor_one_hot          (donor_one_hot),
      .donor_limit            (donor_limit),
      .donor_available        (donor_available),
      .consume_valid          (consume_valid),
      .consume_donor          (consume_donor),
      .slice_credit_valid     (slice_credit_valid),
      .slice_credit_partition (slice_credit_partition),
      .trk_cls_nack_credit    (trk_cls_nack_credit),
      .trk_cls_redirect_credit(trk_cls_redirect_credit),
      .cls_evt_credit         (cls_evt_credit)
  );

  // STIMULUS OF ONE CYCLE
  typedef struct {
    int slice;
    int primary;
    int primary_limit;
    int donor;
    int donor_limit;
    bit want;                        // the line asks for a credit
    bit donor_allowed;
    bit port_valid[NUM_SLICES];
    int port_partition[NUM_SLICES];
    bit nack_valid[NUM_SLICES];
    int nack_partition[NUM_SLICES];
    bit redirect_valid;
    int redirect_slice;
    int redirect_partition;
  } stimulus_t;

  // MODEL
  // count is what checks see in the current cycle. A return waits in pending
  // until the counts of cycle c+ReturnDelay are formed.
  localparam int PendingDepth = ReturnDelay - 1;

  int count[NUM_SLICES][NUM_PARTITIONS];
  stimulus_t pending[PendingDepth];
  bit pending_valid[PendingDepth];

  bit expect_primary;
  bit expect_donor;
  bit expect_checked;
  bit expect_event[2][NUM_SLICES];
  int expect_event_partition[2][NUM_SLICES];

  // Coverage of the cases the plan asks for
  int underflows;
  int ignored_by_consume;
  int pile_ups;  // consume and two or more returns on one pair in one cycle
  int exhausted_checks;
  int donor_consumes;
  int limit_below_count;

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (RandomCycles + 10000) @(posedge clk);
    $fatal(1, "watchdog: no result after %0d cycles", RandomCycles + 10000);
  end

  function automatic void check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic stimulus_t quiet();
    stimulus_t stimulus;
    stimulus.slice = 0;
    stimulus.primary = 0;
    stimulus.primary_limit = 0;
    stimulus.donor = 0;
    stimulus.donor_limit = 0;
    stimulus.want = 1'b0;
    stimulus.donor_allowed = 1'b0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      stimulus.port_valid[slice] = 1'b0;
      stimulus.port_partition[slice] = 0;
      stimulus.nack_valid[slice] = 1'b0;
      stimulus.nack_partition[slice] = 0;
    end
    stimulus.redirect_valid = 1'b0;
    stimulus.redirect_slice = 0;
    stimulus.redirect_partition = 0;
    return stimulus;
  endfunction

  // ONE CYCLE
  // The outputs of the previous cycle are checked first. The model then
  // decides this cycle's consume, as the classify pipeline would, and moves
  // on to the counts of the next cycle.
  task automatic step(input stimulus_t stimulus, output bit consume, output int consume_partition);
    bit use_donor;
    int returns_here;
    stimulus_t due;

    @(posedge clk);
    cycle++;

    if (expect_checked) begin
      check(primary_available == expect_primary, $sformatf(
            "primary available %0b, expected %0b", primary_available, expect_primary));
      check(donor_available == expect_donor, $sformatf(
            "donor available %0b, expected %0b", donor_available, expect_donor));
    end
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      check(cls_evt_credit[slice].valid == expect_event[1][slice], $sformatf(
            "slice %0d underflow event %0b, expected %0b",
            slice,
            cls_evt_credit[slice].valid,
            expect_event[1][slice]
            ));
      if (expect_event[1][slice] && cls_evt_credit[slice].valid) begin
        check(
            cls_evt_credit[slice].cause == ERR_SLICE_CREDIT_UNDERFLOW
              && cls_evt_credit[slice].source[3:0] == 4'(slice)
              && cls_evt_credit[slice].source[12:8] == 5'(expect_event_partition[1][slice])
              && cls_evt_credit[slice].source[15:13] == '0
              && cls_evt_credit[slice].source[7:4] == '0
              && cls_evt_credit[slice].line_addr == '0,
            $sformatf("slice %0d underflow event fields %p", slice, cls_evt_credit[slice]));
      end
    end
    expect_event[1] = expect_event[0];
    expect_event_partition[1] = expect_event_partition[0];

    // Credit check of this cycle
    expect_checked = stimulus.want;
    expect_primary = count[stimulus.slice][stimulus.primary] < stimulus.primary_limit;
    expect_donor = count[stimulus.slice][stimulus.donor] < stimulus.donor_limit;
    consume = stimulus.want && (expect_primary || (stimulus.donor_allowed && expect_donor));
    use_donor = consume && !expect_primary;
    consume_partition = use_donor ? stimulus.donor : stimulus.primary;
    if (stimulus.want && !expect_primary) exhausted_checks++;
    if (use_donor) donor_consumes++;
    if (stimulus.want && count[stimulus.slice][stimulus.primary] > stimulus.primary_limit) begin
      limit_below_count++;
    end

    // Counts for the next cycle: the consume first, then the returns offered
    // in the previous cycle, credit port before NACK and redirect.
    due = pending[PendingDepth-1];
    if (consume) count[stimulus.slice][consume_partition]++;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      expect_event[0][slice] = 1'b0;
      expect_event_partition[0][slice] = 0;
    end
    if (pending_valid[PendingDepth-1]) begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (due.port_valid[slice]) begin
          if (count[slice][due.port_partition[slice]] == 0) begin
            expect_event[0][slice] = 1'b1;
            expect_event_partition[0][slice] = due.port_partition[slice];
            underflows++;
          end else begin
            if (consume && slice == stimulus.slice
                && due.port_partition[slice] == consume_partition
                && count[slice][consume_partition] == 1) begin
              ignored_by_consume++;
            end
            count[slice][due.port_partition[slice]]--;
          end
        end
        if (due.nack_valid[slice] && count[slice][due.nack_partition[slice]] > 0) begin
          count[slice][due.nack_partition[slice]]--;
        end
      end
      if (due.redirect_valid && count[due.redirect_slice][due.redirect_partition] > 0) begin
        count[due.redirect_slice][due.redirect_partition]--;
      end
      if (consume) begin
        returns_here = 0;
        if (due.port_valid[stimulus.slice]
            && due.port_partition[stimulus.slice] == consume_partition)
          returns_here++;
        if (due.nack_valid[stimulus.slice]
            && due.nack_partition[stimulus.slice] == consume_partition)
          returns_here++;
        if (due.redirect_valid && due.redirect_slice == stimulus.slice
            && due.redirect_partition == consume_partition)
          returns_here++;
        if (returns_here >= 2) pile_ups++;
      end
    end
    for (int stage = PendingDepth - 1; stage > 0; stage--) begin
      pending[stage] = pending[stage-1];
      pending_valid[stage] = pending_valid[stage-1];
    end
    pending[0] = stimulus;
    pending_valid[0] = 1'b1;

    // Inputs of this cycle
    check_slice <= SLICE_W'(stimulus.slice);
    primary_partition <= PARTITION_W'(stimulus.primary);
    primary_limit <= CREDIT_W'(stimulus.primary_limit);
    donor_partition <= PARTITION_W'(stimulus.donor);
    donor_limit <= CREDIT_W'(stimulus.donor_limit);
    consume_valid <= consume;
    consume_donor <= use_donor;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      slice_credit_valid[slice] <= stimulus.port_valid[slice];
      slice_credit_partition[slice] <= PARTITION_W'(stimulus.port_partition[slice]);
      trk_cls_nack_credit[slice].valid <= stimulus.nack_valid[slice];
      trk_cls_nack_credit[slice].partition <= PARTITION_W'(stimulus.nack_partition[slice]);
    end
    trk_cls_redirect_credit.valid <= stimulus.redirect_valid;
    trk_cls_redirect_credit.slice <= SLICE_W'(stimulus.redirect_slice);
    trk_cls_redirect_credit.partition <= PARTITION_W'(stimulus.redirect_partition);
  endtask

  task automatic quiet_step();
    bit consume;
    int partition;
    step(quiet(), consume, partition);
  endtask

  task automatic directed_step(input stimulus_t stimulus);
    bit consume;
    int partition;
    step(stimulus, consume, partition);
  endtask

  task automatic consume_on(input int slice, input int partition, input int limit);
    stimulus_t stimulus;
    stimulus = quiet();
    stimulus.want = 1'b1;
    stimulus.slice = slice;
    stimulus.primary = partition;
    stimulus.primary_limit = limit;
    directed_step(stimulus);
  endtask

  task automatic probe(input int slice, input int partition, input int limit);
    stimulus_t stimulus;
    stimulus = quiet();
    stimulus.want = 1'b1;
    stimulus.slice = slice;
    stimulus.primary = partition;
    stimulus.primary_limit = limit;
    stimulus.donor = partition;
    stimulus.donor_limit = 0;
    directed_step(stimulus);
  endtask

  // RANDOM TRAFFIC
  // Most traffic falls on two slices and three partitions so that consumes
  // and returns meet on one pair. Returns mostly name pairs that still hold
  // credits after the returns already in flight, and sometimes any pair, which
  // drives underflows.
  int outstanding[NUM_SLICES][NUM_PARTITIONS];
  int phase_limit[NUM_PARTITIONS];
  bit hot_phase;  // nearly everything on slice 0, partition 0

  function automatic int busy_slice();
    if (hot_phase && $urandom_range(7) != 0) return 0;
    return ($urandom_range(1) == 0) ? $urandom_range(1) : $urandom_range(NUM_SLICES - 1);
  endfunction

  function automatic int busy_partition();
    if (hot_phase && $urandom_range(7) != 0) return 0;
    return ($urandom_range(1) == 0) ? $urandom_range(2) : $urandom_range(NUM_PARTITIONS - 1);
  endfunction

  function automatic int held_partition(input int slice, input int wrong_percent);
    int partition;
    if ($urandom_range(99) < wrong_percent) return busy_partition();
    for (int attempt = 0; attempt < 8; attempt++) begin
      partition = busy_partition();
      if (outstanding[slice][partition] > 0) return partition;
    end
    return -1;
  endfunction

  function automatic stimulus_t random_stimulus(input int return_percent, input int wrong_percent);
    stimulus_t stimulus;
    int partition;
    stimulus = quiet();
    stimulus.want = ($urandom_range(99) < 80);
    stimulus.slice = busy_slice();
    stimulus.primary = busy_partition();
    stimulus.primary_limit = phase_limit[stimulus.primary];
    stimulus.donor = busy_partition();
    stimulus.donor_limit = phase_limit[stimulus.donor];
    stimulus.donor_allowed = ($urandom_range(1) == 0);
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      if ($urandom_range(99) < return_percent) begin
        partition = held_partition(slice, wrong_percent);
        if (partition >= 0) begin
          stimulus.port_valid[slice] = 1'b1;
          stimulus.port_partition[slice] = partition;
          if (outstanding[slice][partition] > 0) outstanding[slice][partition]--;
        end
      end
      if ($urandom_range(99) < return_percent / 2) begin
        partition = held_partition(slice, 0);
        if (partition >= 0) begin
          stimulus.nack_valid[slice] = 1'b1;
          stimulus.nack_partition[slice] = partition;
          outstanding[slice][partition]--;
        end
      end
    end
    if ($urandom_range(99) < return_percent / 2) begin
      stimulus.redirect_slice = busy_slice();
      partition = held_partition(stimulus.redirect_slice, 0);
      if (partition >= 0) begin
        stimulus.redirect_valid = 1'b1;
        stimulus.redirect_partition = partition;
        outstanding[stimulus.redirect_slice][partition]--;
      end
    end
    return stimulus;
  endfunction

  // Tracks the credits the random stream may still return.
  task automatic random_step(input int return_percent, input int wrong_percent);
    stimulus_t stimulus;
    bit consume;
    int partition;
    stimulus = random_stimulus(return_percent, wrong_percent);
    step(stimulus, consume, partition);
    if (consume) outstanding[stimulus.slice][partition]++;
  endtask

  // TEST SEQUENCE
  initial begin
    stimulus_t stimulus;

    passed = 0;
    failed = 0;
    cycle = 0;
    rst_n = 1'b0;
    check_slice = '0;
    primary_partition = '0;
    primary_limit = '0;
    donor_partition = '0;
    donor_limit = '0;
    consume_valid = 1'b0;
    consume_donor = 1'b0;
    slice_credit_valid = '0;
    slice_credit_partition = '0;
    trk_cls_nack_credit = '0;
    trk_cls_redirect_credit = '0;
    expect_checked = 1'b0;
    hot_phase = 1'b0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
        count[slice][partition] = 0;
        outstanding[slice][partition] = 0;
      end
      expect_event[0][slice] = 1'b0;
      expect_event[1][slice] = 1'b0;
    end
    for (int stage = 0; stage < PendingDepth; stage++) pending_valid[stage] = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // BACK-TO-BACK CONSUMES ON ONE PAIR
    // Limit 3 lets exactly three of five consecutive lines through.
    repeat (5) consume_on(3, 7, 3);
    probe(3, 7, 4);

    // CONSUME AND EVERY RETURN ON ONE PAIR IN ONE CYCLE
    stimulus = quiet();
    stimulus.port_valid[3] = 1'b1;
    stimulus.port_partition[3] = 7;
    stimulus.nack_valid[3] = 1'b1;
    stimulus.nack_partition[3] = 7;
    stimulus.redirect_valid = 1'b1;
    stimulus.redirect_slice = 3;
    stimulus.redirect_partition = 7;
    directed_step(stimulus);
    consume_on(3, 7, 4);
    probe(3, 7, 1);
    probe(3, 7, 2);

    // EXACT RETURN TIMING
    // At its limit, the pair regains a credit two cycles after the return.
    consume_on(5, 1, 2);
    consume_on(5, 1, 2);
    stimulus = quiet();
    stimulus.port_valid[5] = 1'b1;
    stimulus.port_partition[5] = 1;
    stimulus.want = 1'b1;
    stimulus.slice = 5;
    stimulus.primary = 1;
    stimulus.primary_limit = 2;
    directed_step(stimulus);
    probe(5, 1, 2);
    probe(5, 1, 2);

    // UNDERFLOW
    // A return to an empty pair is dropped and reported. A return that meets
    // a consume on an empty pair is not.
    stimulus = quiet();
    stimulus.port_valid[9] = 1'b1;
    stimulus.port_partition[9] = 30;
    stimulus.port_valid[10] = 1'b1;
    stimulus.port_partition[10] = 2;
    directed_step(stimulus);
    consume_on(10, 2, 1);
    probe(9, 30, 1);
    probe(10, 2, 1);
    repeat (3) probe(10, 2, 1);

    // LIMIT CHANGES
    // A lower limit stops consumes until returns bring the count under it.
    repeat (6) consume_on(12, 4, 8);
    probe(12, 4, 3);
    for (int returned = 0; returned < 4; returned++) begin
      stimulus = quiet();
      stimulus.port_valid[12] = 1'b1;
      stimulus.port_partition[12] = 4;
      directed_step(stimulus);
      probe(12, 4, 3);
    end
    repeat (2) probe(12, 4, 3);

    // RANDOM TRAFFIC
    // Phases move between tight and ample limits, light and heavy returns,
    // and spread and single-pair traffic, with a few wrong returns in each.
    // An ample phase with light returns fills counts that the next, tight
    // phase finds above its limits.
    for (int phase = 0; phase < RandomCycles / PhaseCycles; phase++) begin
      int return_percent;
      hot_phase = (phase % 5 == 2);
      for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
        phase_limit[partition] = (phase % 4 == 3) ? $urandom_range(CREDIT_W'('1)) :
            $urandom_range(phase % 3 == 0 ? 2 : 12);
      end
      return_percent = (phase % 2 == 0) ? 15 : 60;
      if (phase % 4 == 3) return_percent = 4;
      if (hot_phase) return_percent = 90;
      for (int step_count = 0; step_count < PhaseCycles; step_count++) begin
        random_step(return_percent, 1);
      end
    end
    repeat (4) quiet_step();

    // RESULT
    check(underflows > 20, $sformatf("only %0d underflows", underflows));
    check(ignored_by_consume > 0, "no return met a consume on a pair with one credit");
    check(pile_ups > 20, $sformatf("only %0d consumes met two or more returns", pile_ups));
    check(exhausted_checks > 1000, $sformatf("only %0d checks found no credit", exhausted_checks));
    check(donor_consumes > 100, $sformatf("only %0d donor consumes", donor_consumes));
    check(limit_below_count > 50, $sformatf(
          "only %0d checks with the count above the limit", limit_below_count));
    $display(
        "underflows %0d, pile-ups %0d, exhausted checks %0d, donor consumes %0d, over limit %0d",
        underflows, pile_ups, exhausted_checks, donor_consumes, limit_below_count);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_bss_credit_tracker failed");
    end
    $finish;
  end

endmodule
