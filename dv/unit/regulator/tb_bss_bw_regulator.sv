// Directed and random testbench for bss_bw_regulator against a token-bucket model.
module tb_bss_bw_regulator;
  import bss_pkg::*;

  localparam int Stages = 2;  // C2 and C3 reach the unit
  localparam int FirstStage = 2;
  localparam int PipeDepth = 5;  // C0 to C4
  localparam int RandomPhases = 24;
  localparam int PhaseCycles = 5000;
  localparam int LongPeriod = 65535;
  localparam int MaxToken = (1 << TOKEN_W) - 1;

  logic clk;
  logic rst_n;
  int passed;
  int failed;
  int cycle;

  regulator_cfg_t [NUM_BANKS-1:0] cfg;
  logic next_bank;
  logic [Stages-1:0] stage_valid;
  logic [Stages-1:0] stage_epoch;
  logic [PARTITION_W-1:0] primary_partition;
  logic [PARTITION_W-1:0] donor_partition;
  logic primary_allowed;
  logic donor_allowed;
  logic take_valid;
  logic take_donor;
  logic [6:0] take_lines;
  logic bank;
  logic [NUM_PARTITIONS-1:0] empty;

  bss_bw_regulator u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .next_bank        (next_bank),
      .stage_valid      (stage_valid),
      .stage_epoch      (stage_epoch),
      .primary_partition(primary_partition),
      .donor_partition  (donor_partition),
      .primary_allowed  (primary_allowed),
      .donor_allowed    (donor_allowed),
      .take_valid       (take_valid),
      .take_donor       (take_donor),
      .take_lines       (take_lines),
      .bank             (bank),
      .empty            (empty)
  );

  // STIMULUS OF ONE CYCLE
  typedef struct {
    bit             accept;        // a line is accepted and takes the active bank
    bit             second;        // the other port accepts a line too
    bit             full;          // no tracker entry is free, so no line enters C0
    bit             flip;          // the active bank changes at the start of the cycle
    bit             write;
    bit             write_bank;
    regulator_cfg_t write_value;
    bit             write_random;  // random settings into the bank that is not the regulator's
    int             primary;
    int             donor;
    bit             want;          // classify stashes the line in C4 if its regulator allows
    bit             use_donor;
    int             lines;         // lines the stash covers, 1 for a write
  } stimulus_t;

  // MODEL
  // The state is that of the start of the current cycle. Lines sit in pipe[k]
  // while in Ck, and their epoch is the active bank of their acceptance
  // cycle. A line that is not first, or finds no free entry, waits in a
  // holding register, and a port with a held line accepts none.
  typedef struct {
    int accepted;  // cycle of the W handshake
    bit epoch;
  } line_record_t;

  int count[NUM_PARTITIONS];
  int period_count;
  bit model_bank;
  regulator_cfg_t settings[NUM_BANKS];
  bit pipe_valid[PipeDepth];
  bit pipe_epoch[PipeDepth];
  bit model_active;
  bit model_active_past;  // active bank of the cycle before
  line_record_t undecided[$];  // accepted lines not yet decided, oldest first
  bit held_epoch[$];  // lines in the holding registers, oldest first
  bit took;
  int took_partition;
  int took_lines;
  bit releasing;  // the next cycle is the first out of reset

  // Cases met
  int takes;
  int donor_takes;
  int take_refills;  // a take and a refill of the same partition in one cycle
  int refills;
  int switches;
  int turn_ons;
  int clamps;  // a switch lowered a count to the new BURST
  int late_refills;  // a switch to a period that the counter had already passed
  int refused;  // a line in C4 whose primary was not allowed
  int emptied;  // a take that emptied its partition
  int held_lines;  // lines that waited in a holding register
  int held_old;  // cycles in which next_bank named a held line of the old epoch
  int multi_takes;  // takes of more than one line
  int overdrawn;  // takes that left a count below zero
  int repaid;  // refills of a count below zero
  int negative_clamps;  // switches that left an enabled count below zero as it was

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (RandomPhases * PhaseCycles + 3 * LongPeriod) @(posedge clk);
    $fatal(1, "watchdog: no result");
  end

  function automatic void check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic int min(input int first, input int second);
    return (first < second) ? first : second;
  endfunction

  function automatic bit enabled(input bit which, input int partition);
    return settings[which].partitions[partition].enable;
  endfunction

  function automatic bit expected_empty(input int partition);
    return enabled(model_bank, partition) && count[partition] <= 0;
  endfunction

  function automatic stimulus_t quiet();
    stimulus_t stimulus;
    stimulus.accept = 1'b0;
    stimulus.second = 1'b0;
    stimulus.full = 1'b0;
    stimulus.flip = 1'b0;
    stimulus.write = 1'b0;
    stimulus.write_bank = 1'b0;
    stimulus.write_value = '0;
    stimulus.write_random = 1'b0;
    stimulus.primary = 0;
    stimulus.donor = 0;
    stimulus.want = 1'b0;
    stimulus.use_donor = 1'b0;
    stimulus.lines = 1;
    return stimulus;
  endfunction

  function automatic regulator_cfg_t with_partition(input regulator_cfg_t value,
                                                    input int partition, input bit enable,
                                                    input int rate, input int burst);
    value.partitions[partition].enable = enable;
    value.partitions[partition].rate   = TOKEN_W'(rate);
    value.partitions[partition].burst  = TOKEN_W'(burst);
    return value;
  endfunction

  // END OF A CYCLE
  // Take, then switch, then refill, all with the settings seen in the cycle.
  function automatic void model_advance();
    bit upcoming_bank;
    regulator_cfg_t old_bank;
    regulator_cfg_t new_bank;
    int period;
    bit refill;

    // The oldest line accepted two or more cycles ago and not yet decided,
    // else the bank of a line accepted two cycles ago
    upcoming_bank = model_active_past;
    if (undecided.size() != 0 && undecided[0].accepted <= cycle - 2) begin
      upcoming_bank = undecided[0].epoch;
    end
    model_active_past = model_active;
    old_bank = settings[model_bank];
    new_bank = settings[upcoming_bank];
    period = int'(new_bank.refill_period);
    refill = period_count + 1 >= period;

    // Take
    if (took && old_bank.partitions[took_partition].enable) begin
      if (count[took_partition] > 0) begin
        count[took_partition] -= took_lines;
        if (count[took_partition] <= 0) emptied++;
        if (count[took_partition] < 0) overdrawn++;
      end
      if (refill && new_bank.partitions[took_partition].enable) take_refills++;
    end

    // Switch
    if (upcoming_bank != model_bank) begin
      switches++;
      if (refill && period_count > 0 && period <= period_count) late_refills++;
      for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
        if (new_bank.partitions[partition].enable && !old_bank.partitions[partition].enable) begin
          count[partition] = int'(new_bank.partitions[partition].burst);
          turn_ons++;
        end else if (count[partition] > int'(new_bank.partitions[partition].burst)) begin
          count[partition] = int'(new_bank.partitions[partition].burst);
          if (new_bank.partitions[partition].enable) clamps++;
        end else if (count[partition] < 0 && new_bank.partitions[partition].enable) begin
          negative_clamps++;
        end
      end
    end

    // Refill
    if (refill) begin
      period_count = 0;
      refills++;
      for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
        if (new_bank.partitions[partition].enable) begin
          if (count[partition] < 0) repaid++;
          count[partition] = min(
              count[partition] + int'(new_bank.partitions[partition].rate),
              int'(new_bank.partitions[partition].burst)
          );
        end
      end
    end else begin
      period_count++;
    end

    model_bank = upcoming_bank;
  endfunction

  function automatic void model_reset();
    for (int partition = 0; partition < NUM_PARTITIONS; partition++) count[partition] = 0;
    period_count = 0;
    model_bank = 1'b0;
    model_active = 1'b0;
    model_active_past = 1'b0;
    for (int stage = 0; stage < PipeDepth; stage++) begin
      pipe_valid[stage] = 1'b0;
      pipe_epoch[stage] = 1'b0;
    end
    settings[0] = '0;
    settings[1] = '0;
    took = 1'b0;
    took_partition = 0;
    took_lines = 0;
    undecided.delete();
    held_epoch.delete();
  endfunction

  // ONE CYCLE
  // Inputs are applied at the rising edge. The outputs are checked at the
  // falling edge, and the take is then raised only if the output that
  // classify would look at is high.
  task automatic step(input stimulus_t stimulus);
    bit allowed;
    int take_partition;
    bit next_value;
    int new_lines;

    @(posedge clk);
    cycle++;
    if (releasing) begin
      rst_n <= 1'b1;
      releasing = 1'b0;
    end else begin
      model_advance();
    end

    // Pipeline shift, acceptance and entry
    for (int stage = PipeDepth - 1; stage > 0; stage--) begin
      pipe_valid[stage] = pipe_valid[stage-1];
      pipe_epoch[stage] = pipe_epoch[stage-1];
    end
    if (stimulus.flip) model_active = !model_active;
    next_value = (held_epoch.size() != 0) ? held_epoch[0] : model_active;
    if (next_value != model_active) held_old++;
    new_lines = int'(stimulus.accept) + int'(stimulus.second);
    if (new_lines > NUM_PORTS - held_epoch.size()) new_lines = NUM_PORTS - held_epoch.size();
    for (int line = 0; line < new_lines; line++) begin
      held_epoch.push_back(model_active);
      undecided.push_back('{cycle, model_active});
    end
    pipe_valid[0] = 1'b0;
    pipe_epoch[0] = model_active;
    if (!stimulus.full && held_epoch.size() != 0) begin
      pipe_valid[0] = 1'b1;
      pipe_epoch[0] = held_epoch.pop_front();
    end
    held_lines += held_epoch.size();

    // Settings, only of the shadow bank while no line of it is in flight and
    // never in a commit cycle, as the lock and the APB timing give
    if (stimulus.write_random && !stimulus.flip && !old_epoch_in_flight()) begin
      stimulus.write = 1'b1;
      stimulus.write_bank = !model_active;
      stimulus.write_value = random_settings(settings[!model_active]);
    end
    if (stimulus.write) begin
      if (stimulus.write_bank == model_bank) begin
        $fatal(1, "cycle %0d: testbench writes the regulator's bank %0d", cycle, model_bank);
      end
      settings[stimulus.write_bank] = stimulus.write_value;
    end

    cfg[0] <= settings[0];
    cfg[1] <= settings[1];
    next_bank <= next_value;
    for (int stage = FirstStage; stage < FirstStage + Stages; stage++) begin
      stage_valid[stage-FirstStage] <= pipe_valid[stage];
      stage_epoch[stage-FirstStage] <= pipe_epoch[stage];
    end
    primary_partition <= PARTITION_W'(stimulus.primary);
    donor_partition <= PARTITION_W'(stimulus.donor);
    take_lines <= 7'(stimulus.lines);
    take_valid <= 1'b0;
    take_donor <= 1'b0;
    took = 1'b0;

    @(negedge clk);

    check(bank == model_bank, $sformatf("bank %0d, expected %0d", bank, model_bank));
    if (pipe_valid[PipeDepth-1]) begin
      check(bank == pipe_epoch[PipeDepth-1], $sformatf(
            "bank %0d while deciding a line of epoch %0d", bank, pipe_epoch[PipeDepth-1]));
    end
    for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
      check(empty[partition] == expected_empty(partition), $sformatf(
            "partition %0d empty %0b, expected %0b (count %0d, enable %0b)",
            partition,
            empty[partition],
            expected_empty(
                partition
            ),
            count[partition],
            enabled(
                model_bank, partition
            )
            ));
    end
    check(primary_allowed == !expected_empty(stimulus.primary), $sformatf(
          "primary %0d allowed %0b, count %0d",
          stimulus.primary,
          primary_allowed,
          count[stimulus.primary]
          ));
    check(donor_allowed == !expected_empty(stimulus.donor), $sformatf(
          "donor %0d allowed %0b, count %0d", stimulus.donor, donor_allowed, count[stimulus.donor]
          ));
    if (pipe_valid[PipeDepth-1] && expected_empty(stimulus.primary)) refused++;
    if (pipe_valid[PipeDepth-1]) void'(undecided.pop_front());

    // Take of the line in C4
    allowed = stimulus.use_donor ? donor_allowed : primary_allowed;
    take_partition = stimulus.use_donor ? stimulus.donor : stimulus.primary;
    if (stimulus.want && pipe_valid[PipeDepth-1] && allowed) begin
      take_valid = 1'b1;
      take_donor = stimulus.use_donor;
      took = 1'b1;
      took_partition = take_partition;
      took_lines = stimulus.lines;
      if (enabled(model_bank, take_partition)) begin
        takes++;
        if (stimulus.use_donor) donor_takes++;
        if (stimulus.lines > 1) multi_takes++;
      end
    end
  endtask

  task automatic quiet_steps(input int steps);
    repeat (steps) step(quiet());
  endtask

  // Back-to-back lines, each stashed when allowed, then one quiet cycle in
  // which the flags show the last take.
  task automatic stash_lines(input int lines, input int primary, input int donor,
                             input bit use_donor, input int charge = 1);
    stimulus_t stimulus;
    stimulus = quiet();
    stimulus.accept = 1'b1;
    stimulus.primary = primary;
    stimulus.donor = donor;
    stimulus.want = 1'b1;
    stimulus.use_donor = use_donor;
    stimulus.lines = charge;
    repeat (lines) step(stimulus);
    stimulus.accept = 1'b0;
    repeat (PipeDepth - 1) step(stimulus);
    step(quiet());
  endtask

  // Writes the settings into the bank that is not active, commits, and
  // waits until the regulator follows with an empty pipeline.
  task automatic commit_settings(input regulator_cfg_t value);
    stimulus_t stimulus;
    stimulus = quiet();
    stimulus.write = 1'b1;
    stimulus.write_bank = !model_active;
    stimulus.write_value = value;
    step(stimulus);
    stimulus = quiet();
    stimulus.flip = 1'b1;
    step(stimulus);
    quiet_steps(PipeDepth);
  endtask

  task automatic reset_block(input int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    model_reset();
    cfg <= '0;
    next_bank <= 1'b0;
    stage_valid <= '0;
    stage_epoch <= '0;
    take_valid <= 1'b0;
    take_donor <= 1'b0;
    repeat (cycles - 1) @(posedge clk);
    releasing = 1'b1;
  endtask

  // RANDOM TRAFFIC
  int accept_percent;
  int second_percent;
  int full_percent;
  int commit_percent;
  int write_percent;
  int take_percent;
  bit locked_commits;  // commit only when no old-epoch line is in the pipeline
  int burst_range;
  int rate_range;
  int period_range;

  function automatic int hot_partition();
    return ($urandom_range(3) != 0) ? $urandom_range(2) : $urandom_range(NUM_PARTITIONS - 1);
  endfunction

  function automatic int pick(input int range);
    if (range >= MaxToken && $urandom_range(3) == 0) return MaxToken;
    return $urandom_range(range);
  endfunction

  function automatic regulator_cfg_t random_settings(input regulator_cfg_t value);
    int changes;
    changes = ($urandom_range(3) == 0) ? NUM_PARTITIONS : 1 + $urandom_range(2);
    for (int change = 0; change < changes; change++) begin
      int partition;
      partition = (changes == NUM_PARTITIONS) ? change : hot_partition();
      value = with_partition(value, partition, $urandom_range(99) < 70, pick(rate_range),
                             pick(burst_range));
    end
    if ($urandom_range(3) == 0) begin
      value.refill_period = PERIOD_W'((period_range > 1000 && $urandom_range(3) == 0) ? LongPeriod :
                                      $urandom_range(period_range));
    end
    return value;
  endfunction

  function automatic bit old_epoch_in_flight();
    foreach (undecided[line]) begin
      if (undecided[line].epoch != model_active) return 1'b1;
    end
    return model_bank != model_active;
  endfunction

  function automatic stimulus_t random_stimulus();
    stimulus_t stimulus;
    stimulus = quiet();
    stimulus.accept = $urandom_range(99) < accept_percent;
    stimulus.second = $urandom_range(99) < second_percent;
    stimulus.full = $urandom_range(99) < full_percent;
    if ($urandom_range(99) < commit_percent) begin
      stimulus.flip = !locked_commits || !old_epoch_in_flight();
    end
    stimulus.write_random = $urandom_range(99) < write_percent;
    stimulus.primary = hot_partition();
    stimulus.donor = hot_partition();
    stimulus.want = $urandom_range(99) < take_percent;
    stimulus.use_donor = 1'($urandom_range(1));
    stimulus.lines = ($urandom_range(3) == 0) ? $urandom_range(READ_CHARGE_MAX, 1) : 1;
    return stimulus;
  endfunction

  // TEST SEQUENCE
  initial begin
    regulator_cfg_t value;
    stimulus_t stimulus;
    int takes_before;
    int held_before;

    passed = 0;
    failed = 0;
    cycle = 0;
    releasing = 1'b0;
    rst_n = 1'b0;
    cfg = '0;
    next_bank = 1'b0;
    stage_valid = '0;
    stage_epoch = '0;
    primary_partition = '0;
    donor_partition = '0;
    take_valid = 1'b0;
    take_donor = 1'b0;
    take_lines = 7'd1;
    multi_takes = 0;
    overdrawn = 0;
    repaid = 0;
    negative_clamps = 0;
    takes = 0;
    donor_takes = 0;
    take_refills = 0;
    refills = 0;
    switches = 0;
    turn_ons = 0;
    clamps = 0;
    late_refills = 0;
    refused = 0;
    emptied = 0;
    held_lines = 0;
    held_old = 0;
    second_percent = 0;
    full_percent = 0;
    reset_block(3);

    // FIRST CYCLE OUT OF RESET
    // A line in C4 right away, on a partition that no bank regulates.
    stash_lines(PipeDepth + 2, 4, 5, 1'b0);

    // TURN ON AND BACK-TO-BACK TAKES UNTIL EMPTY
    // Partition 3 is loaded to its BURST of 5 and lets exactly five lines
    // through, with no refill for 1,000 cycles.
    value = '0;
    value.refill_period = 1000;
    value = with_partition(value, 3, 1'b1, 2, 5);
    commit_settings(value);
    check(!empty[3], "partition 3 empty after turn-on");
    stash_lines(8, 3, 3, 1'b0);
    check(empty[3], "partition 3 not empty after eight lines");
    check(emptied >= 1, "the takes never emptied partition 3");

    // DONOR TAKES
    // Partition 7 is the donor with BURST 2, partition 3 stays empty.
    value = with_partition(value, 7, 1'b1, 1, 2);
    commit_settings(value);
    stash_lines(4, 3, 7, 1'b1);
    check(empty[7] && empty[3], "donor 7 or partition 3 not empty");

    // PERIOD 0 AND 1
    // Both refill at the end of every cycle, so a take and a refill meet on
    // every line, and a RATE of 1 keeps the count up.
    value.refill_period = 0;
    value = with_partition(value, 3, 1'b1, 1, 2);
    commit_settings(value);
    stash_lines(20, 3, 3, 1'b0);
    check(!empty[3], "period 0 left partition 3 empty");
    value.refill_period = 1;
    commit_settings(value);
    stash_lines(20, 3, 3, 1'b0);
    check(!empty[3], "period 1 left partition 3 empty");

    // RATE 0 AND BURST 0
    value.refill_period = 0;
    value = with_partition(value, 9, 1'b1, 0, 3);
    value = with_partition(value, 10, 1'b1, 5, 0);
    commit_settings(value);
    check(empty[10], "BURST 0 partition 10 not empty");
    stash_lines(10, 9, 10, 1'b0);
    check(empty[9], "RATE 0 partition 9 not empty after ten lines");
    quiet_steps(20);
    check(empty[9] && empty[10], "RATE 0 or BURST 0 partition refilled");

    // LOWERED BURST WITH A FULL BUCKET
    value.refill_period = 65535;
    value = with_partition(value, 12, 1'b1, 0, MaxToken);
    commit_settings(value);
    value = with_partition(value, 12, 1'b1, 0, 16);
    commit_settings(value);
    stash_lines(16, 12, 12, 1'b0);
    check(empty[12], "partition 12 not empty after 16 lines under a lowered BURST");

    // SHORTER PERIOD WITH THE COUNTER PAST IT
    // The counter stands near 60 when the period drops to 10, so the switch
    // cycle refills.
    value.refill_period = 65535;
    value = with_partition(value, 14, 1'b1, 1, 4);
    commit_settings(value);
    stash_lines(4, 14, 14, 1'b0);
    quiet_steps(50);
    value.refill_period = 10;
    commit_settings(value);
    check(late_refills >= 1, "no switch found the counter past the new period");
    quiet_steps(25);

    // PERIOD 65535
    // Partition 16 refills once in the 65,535 cycles after the counter restarts.
    value = '0;
    value.refill_period = 0;
    commit_settings(value);
    value.refill_period = PERIOD_W'(LongPeriod);
    value = with_partition(value, 16, 1'b1, 3, 3);
    commit_settings(value);
    stash_lines(3, 16, 16, 1'b0);
    check(empty[16], "partition 16 not empty after its burst");
    quiet_steps(LongPeriod - 20);
    check(empty[16], "partition 16 refilled early");
    quiet_steps(40);
    check(!empty[16], "partition 16 not refilled after one period");

    // SWITCH WITH LINES OF BOTH EPOCHS IN FLIGHT
    // The new bank turns partition 20 on and partition 16 off while the old
    // epoch still decides.
    value.refill_period = 6;
    value = with_partition(value, 20, 1'b1, 1, 3);
    value = with_partition(value, 16, 1'b0, 3, 3);
    stimulus = quiet();
    stimulus.write = 1'b1;
    stimulus.write_bank = !model_active;
    stimulus.write_value = value;
    step(stimulus);
    for (int line = 0; line < 12; line++) begin
      stimulus = quiet();
      stimulus.accept = 1'b1;
      stimulus.flip = (line == 3);
      stimulus.primary = (line % 2 == 0) ? 20 : 16;
      stimulus.donor = 20;
      stimulus.want = 1'b1;
      step(stimulus);
    end
    quiet_steps(8);

    // HELD LINES ACROSS A COMMIT
    // Two old-epoch lines wait for a tracker entry while the commit turns
    // partition 22 off. They still take its last two tokens on the old bank,
    // and the new-epoch lines behind them are not regulated.
    value = '0;
    value.refill_period = PERIOD_W'(LongPeriod);
    value = with_partition(value, 22, 1'b1, 0, 2);
    commit_settings(value);
    value = with_partition(value, 22, 1'b0, 0, 2);
    takes_before = takes;
    held_before = held_old;
    stimulus = quiet();
    stimulus.write = 1'b1;
    stimulus.write_bank = !model_active;
    stimulus.write_value = value;
    step(stimulus);
    stimulus = quiet();
    stimulus.accept = 1'b1;
    stimulus.second = 1'b1;
    stimulus.full = 1'b1;
    stimulus.primary = 22;
    stimulus.donor = 22;
    stimulus.want = 1'b1;
    step(stimulus);
    stimulus.flip = 1'b1;
    step(stimulus);
    stimulus.flip = 1'b0;
    repeat (3) step(stimulus);
    check(held_old - held_before == 4, $sformatf(
          "next_bank named the old held lines in %0d cycles", held_old - held_before));
    stimulus.full = 1'b0;
    repeat (8) step(stimulus);
    check(!empty[22] && takes - takes_before == 2, $sformatf(
          "%0d tokens of partition 22 taken across the commit", takes - takes_before));
    quiet_steps(8);

    // READ CHARGES AND A COUNT BELOW ZERO
    // Partition 24 starts at its BURST of 100 with no refill for 65,535
    // cycles. Takes of 64 and 30 lines leave 6 tokens, so a take of 10 lines
    // is still allowed and leaves -4, and the next one is refused.
    value = '0;
    value.refill_period = PERIOD_W'(LongPeriod);
    value = with_partition(value, 24, 1'b1, 3, 100);
    commit_settings(value);
    stash_lines(1, 24, 24, 1'b0, READ_CHARGE_MAX);
    stash_lines(1, 24, 24, 1'b0, 30);
    check(!empty[24], "partition 24 empty with 6 tokens left");
    takes_before = takes;
    stash_lines(2, 24, 24, 1'b0, 10);
    check(empty[24] && takes - takes_before == 1, $sformatf(
          "partition 24 empty %0b after %0d takes of 10 lines from 6 tokens",
          empty[24],
          takes - takes_before
          ));

    // REPAID BY REFILLS
    // RATE 3 every 10 cycles. The switch may refill once, which leaves -1,
    // and two more refills make the count positive.
    value.refill_period = 10;
    commit_settings(value);
    check(empty[24], "partition 24 not empty after at most one refill of -4");
    quiet_steps(25);
    check(!empty[24], "partition 24 still empty after three refills of -4");

    // SWITCH LIMIT WITH A COUNT BELOW ZERO
    // A take of 64 lines leaves between -63 and -14. A lower BURST leaves the
    // count as it is, a disabled partition keeps it, and turning it on again
    // loads BURST.
    value.refill_period = PERIOD_W'(LongPeriod);
    value = with_partition(value, 24, 1'b1, 3, 50);
    commit_settings(value);
    stash_lines(1, 24, 24, 1'b0, READ_CHARGE_MAX);
    check(empty[24], "partition 24 not empty after a take of 64 lines");
    value = with_partition(value, 24, 1'b1, 3, 5);
    commit_settings(value);
    check(empty[24], "the limit of BURST 5 lifted a count below zero");
    value = with_partition(value, 24, 1'b0, 3, 5);
    commit_settings(value);
    check(!empty[24], "disabled partition 24 shows empty");
    value = with_partition(value, 24, 1'b1, 3, 7);
    commit_settings(value);
    check(!empty[24], "partition 24 not loaded to BURST when turned on");
    stash_lines(6, 24, 24, 1'b0);
    check(!empty[24], "partition 24 empty after 6 of its 7 tokens");
    stash_lines(1, 24, 24, 1'b0);
    check(empty[24], "partition 24 not empty after its 7 tokens");
    check(overdrawn >= 2 && negative_clamps >= 1 && repaid >= 1 && multi_takes >= 4, $sformatf(
          "overdrawn %0d, clamps below zero %0d, repaid %0d, multi-line takes %0d",
          overdrawn,
          negative_clamps,
          repaid,
          multi_takes
          ));
    quiet_steps(8);

    // RESET IN MID-TRAFFIC
    second_percent = 30;
    full_percent = 20;
    accept_percent = 90;
    commit_percent = 2;
    write_percent = 20;
    take_percent = 90;
    locked_commits = 1'b1;
    burst_range = 4;
    rate_range = 2;
    period_range = 6;
    repeat (400) step(random_stimulus());
    reset_block(2);
    stash_lines(PipeDepth + 2, 3, 7, 1'b1);
    repeat (400) step(random_stimulus());

    // RANDOM TRAFFIC
    // Phases alternate commits that wait for the old epoch to leave the
    // pipeline with commits at any time, and small buckets with any size.
    for (int phase = 0; phase < RandomPhases; phase++) begin
      accept_percent = 30 + $urandom_range(70);
      second_percent = (phase % 3 == 1) ? 0 : $urandom_range(80);
      full_percent   = (phase % 3 == 1) ? 0 : $urandom_range(40);
      commit_percent = (phase % 3 == 0) ? 10 : 1;
      write_percent  = 5 + $urandom_range(30);
      take_percent   = 60 + $urandom_range(40);
      locked_commits = (phase % 2 == 0);
      case (phase % 4)
        0: begin
          burst_range  = 4;
          rate_range   = 2;
          period_range = 8;
        end
        1: begin
          burst_range  = 20;
          rate_range   = 6;
          period_range = 40;
        end
        2: begin
          burst_range  = 3;
          rate_range   = 1;
          period_range = 300;
        end
        default: begin
          burst_range  = MaxToken;
          rate_range   = MaxToken;
          period_range = LongPeriod;
        end
      endcase
      for (int count_step = 0; count_step < PhaseCycles; count_step++) begin
        step(random_stimulus());
      end
    end
    quiet_steps(8);

    // RESULT
    check(takes > 1000, $sformatf("only %0d takes", takes));
    check(donor_takes > 200, $sformatf("only %0d donor takes", donor_takes));
    check(take_refills > 100, $sformatf("only %0d takes met a refill", take_refills));
    check(emptied > 200, $sformatf("only %0d takes emptied a partition", emptied));
    check(refused > 500, $sformatf("only %0d lines found their partition empty", refused));
    check(switches > 100, $sformatf("only %0d switches", switches));
    check(turn_ons > 100, $sformatf("only %0d turn-ons", turn_ons));
    check(clamps > 20, $sformatf("only %0d clamps", clamps));
    check(late_refills > 2, $sformatf("only %0d late refills", late_refills));
    check(held_lines > 1000, $sformatf("only %0d line-cycles in a holding register", held_lines));
    check(held_old > 100, $sformatf("only %0d cycles named an old-epoch held line", held_old));
    check(multi_takes > 1000, $sformatf("only %0d takes of several lines", multi_takes));
    check(overdrawn > 200, $sformatf("only %0d takes left a count below zero", overdrawn));
    check(repaid > 200, $sformatf("only %0d refills of a count below zero", repaid));
    check(negative_clamps > 20, $sformatf(
          "only %0d switches kept a count below zero", negative_clamps));
    $display(
        "takes %0d, donor takes %0d, take with refill %0d, emptied %0d, refused %0d, refills %0d",
        takes, donor_takes, take_refills, emptied, refused, refills);
    $display("switches %0d, turn-ons %0d, clamps %0d, late refills %0d", switches, turn_ons,
             clamps, late_refills);
    $display("held line-cycles %0d, cycles naming an old held line %0d", held_lines, held_old);
    $display("multi-line takes %0d, overdrawn %0d, repaid %0d, switches below zero %0d",
             multi_takes, overdrawn, repaid, negative_clamps);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_bss_bw_regulator failed");
    end
    $finish;
  end

endmodule
