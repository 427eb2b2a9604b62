// Random two-port testbench for the ingress arbiter against an acceptance-order scoreboard.
module tb_ingress_arb;
  import bss_pkg::*;

  localparam int MaxCycles = 40000;
  localparam int ResetCycle = 21000;
  localparam int DrainCycles = 50;  // no new beats at the end of each run
  localparam int PhaseCycles = 2500;
  localparam int SaturatedPhase = 2;  // phases are counted from each reset
  localparam int FullPhase = 4;
  localparam int OnePortPhase = 6;
  localparam int BusyLimit = 24;  // tracker entries in use at most

  typedef struct {
    int serial;
    int port;
    int cycle;  // acceptance cycle
    int free_cycles;  // cycles with an entry offered since acceptance
    line_t expected;  // without its tracker index
    buffer_word_t word;
  } accepted_t;

  logic clk;
  logic rst_n;
  int cycle;
  int run_cycle;  // cycles since the last reset ended
  int passed;
  int failed;

  // DUT PORTS
  logic active_bank;
  logic [NUM_PORTS-1:0] beat_valid;
  beat_t [NUM_PORTS-1:0] beat;
  buffer_word_t [NUM_PORTS-1:0] word;
  logic [NUM_PORTS-1:0] hold_empty;
  logic free_valid;
  logic [INDEX_W-1:0] free_index;
  logic take_valid_c0;
  logic [INDEX_W-1:0] take_index_c0;
  logic [NUM_PORTS-1:0] accept_valid;
  line_t line_c1;
  logic dbuf_write_valid_c1;
  logic [INDEX_W-1:0] dbuf_write_index_c1;
  buffer_word_t dbuf_write_word_c1;
  logic [NUM_PORTS-1:0] held_valid;
  logic [NUM_PORTS-1:0][LINE_ADDR_W-1:0] held_line_addr;
  logic [NUM_PORTS-1:0] take_held;
  logic next_epoch;

  bss_ingress_arb u_ingress_arb (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .rcf_ing_active_bank    (active_bank),
      .ing_arb_beat_valid     (beat_valid),
      .ing_arb_beat           (beat),
      .ing_arb_word           (word),
      .arb_ing_hold_empty     (hold_empty),
      .trk_ing_free_valid     (free_valid),
      .trk_ing_free_index     (free_index),
      .ing_all_take_valid_c0  (take_valid_c0),
      .ing_all_take_index_c0  (take_index_c0),
      .ing_trk_accept_valid   (accept_valid),
      .ing_all_line_c1        (line_c1),
      .ing_dbuf_write_valid_c1(dbuf_write_valid_c1),
      .ing_dbuf_write_index_c1(dbuf_write_index_c1),
      .ing_dbuf_write_word_c1 (dbuf_write_word_c1),
      .ing_rgt_held_valid     (held_valid),
      .ing_rgt_held_line_addr (held_line_addr),
      .ing_rgt_take_held      (take_held),
      .ing_cls_next_epoch     (next_epoch)
  );

  // CLOCK, RESET AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (ResetCycle - 3) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  end

  initial begin
    repeat (MaxCycles + 100) @(posedge clk);
    $fatal(1, "watchdog: no result after %0d cycles", MaxCycles + 100);
  end

  function automatic void check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  // MODEL STATE
  accepted_t order[$];  // accepted lines not yet in C0, in acceptance order
  int pointer;  // round-robin pointer of the specification
  int serial;
  bit entry_busy[NUM_ENTRIES];
  int busy_count;
  bit c1_expected;
  line_t c1_line;
  buffer_word_t c1_word;
  int accepted_lines[NUM_PORTS];
  int taken_lines;

  // Counts for the saturated phase and for coverage.
  int saturated_accepts[NUM_PORTS];
  int saturated_cycles;
  int saturated_takes;
  int both_accept_cycles;
  int both_held_cycles;
  int held_takes;
  int held_take_behind_new;  // a held line went first while the other port accepted
  int epoch_changes_held;  // a held line kept an epoch that the bank had left

  function automatic int phase();
    return run_cycle / PhaseCycles;
  endfunction

  function automatic bit draining();
    return (cycle >= ResetCycle - DrainCycles && cycle < ResetCycle) || cycle >= MaxCycles
        - DrainCycles;
  endfunction

  function automatic int waiting_index(input int port);
    foreach (order[i]) begin
      if (order[i].port == port) return i;
    end
    return -1;
  endfunction

  task automatic reset_model();
    order.delete();
    pointer = 0;
    for (int i = 0; i < NUM_ENTRIES; i++) entry_busy[i] = 0;
    busy_count  = 0;
    c1_expected = 0;
    run_cycle   = 0;
  endtask

  // CHECKS AT THE EDGE
  // Inputs change at the falling edge, so at the rising edge the outputs
  // show what the design saw in this cycle.
  always @(posedge clk) begin
    int first_held;
    cycle++;
    if (!rst_n) begin
      reset_model();
    end else begin
      run_cycle++;

      // Outputs that come from the lines held before this cycle.
      first_held = order.size() > 0 ? order[0].port : -1;
      for (int p = 0; p < NUM_PORTS; p++) begin
        int i;
        i = waiting_index(p);
        check(hold_empty[p] == (i < 0) && held_valid[p] == (i >= 0), $sformatf(
              "port %0d: hold empty %0b, held valid %0b, %0d lines waiting",
              p,
              hold_empty[p],
              held_valid[p],
              order.size()
              ));
        if (i >= 0) begin
          check(held_line_addr[p] == order[i].expected.line_addr, $sformatf(
                "port %0d: held line address %h, expected %h",
                p,
                held_line_addr[p],
                order[i].expected.line_addr
                ));
        end
        check(!(beat_valid[p] && i >= 0), $sformatf(
              "testbench offered a beat on port %0d with a held line", p));
      end
      check(next_epoch == (order.size() > 0 ? order[0].expected.epoch : active_bank), $sformatf(
            "next epoch %0b with %0d lines held", next_epoch, order.size()));
      check(accept_valid == beat_valid, "tracker accept differs from the beat valids");
      if (held_valid == '1) both_held_cycles++;

      // C1 of the line taken in the last cycle.
      if (c1_expected) begin
        check(line_c1.valid && dbuf_write_valid_c1 && dbuf_write_index_c1 == c1_line.index,
              "C1 line or data buffer write missing");
        check(line_c1 == c1_line, $sformatf("C1 line %p, expected %p", line_c1, c1_line));
        check(dbuf_write_word_c1 == c1_word, "data buffer word differs from the accepted beat");
      end else begin
        check(!line_c1.valid && !dbuf_write_valid_c1, "C1 line without a take");
      end
      c1_expected = 0;

      // Acceptances of this cycle, the pointer's port first.
      if (beat_valid == '1) both_accept_cycles++;
      for (int k = 0; k < NUM_PORTS; k++) begin
        int p;
        accepted_t item;
        p = (pointer + k) % NUM_PORTS;
        if (!beat_valid[p]) continue;
        item.serial = serial++;
        item.port = p;
        item.cycle = cycle;
        item.free_cycles = 0;
        item.expected = '{
            valid: 1'b1,
            port: PORT_W'(p),
            index: '0,
            record: beat[p].record,
            epoch: active_bank,
            line_addr: beat[p].line_addr,
            awid: beat[p].awid,
            user: beat[p].user,
            awprot: beat[p].awprot,
            awcache: beat[p].awcache
        };
        item.word = word[p];
        order.push_back(item);
        accepted_lines[p]++;
        if (phase() == SaturatedPhase) saturated_accepts[p]++;
      end
      if (beat_valid == '1) pointer = 1 - pointer;

      // The oldest line enters C0 whenever an entry is offered.
      check(take_valid_c0 == (free_valid && order.size() > 0), $sformatf(
            "C0 take %0b with %0d candidates and free valid %0b",
            take_valid_c0,
            order.size(),
            free_valid
            ));
      for (int p = 0; p < NUM_PORTS; p++) begin
        bit expected_take_held;
        expected_take_held = take_valid_c0 && order.size() > 0 && order[0].port == p
            && order[0].cycle < cycle;
        check(take_held[p] == expected_take_held, $sformatf(
              "port %0d: take held %0b, expected %0b", p, take_held[p], expected_take_held));
      end
      if (free_valid) begin
        foreach (order[i]) begin
          if (order[i].cycle < cycle) order[i].free_cycles++;
        end
      end
      if (take_valid_c0 && order.size() > 0) begin
        accepted_t item;
        item = order.pop_front();
        check(take_index_c0 == free_index, "C0 take index differs from the tracker offer");
        check(!entry_busy[take_index_c0], "C0 take of a busy entry");
        entry_busy[take_index_c0] = 1;
        busy_count++;
        c1_expected = 1;
        c1_line = item.expected;
        c1_line.index = take_index_c0;
        c1_word = item.word;
        taken_lines++;
        if (phase() == SaturatedPhase) saturated_takes++;
        if (item.cycle < cycle) held_takes++;
        if (item.cycle < cycle && beat_valid[1-item.port]) held_take_behind_new++;
        if (item.cycle < cycle && item.expected.epoch != active_bank) epoch_changes_held++;
      end

      // Held-line bound: at most one waiting line per port, and a held line
      // enters no later than the second cycle with an entry offered.
      foreach (order[i]) begin
        check(order[i].free_cycles < 2, $sformatf(
              "line %0d of port %0d still held after %0d offered entries",
              order[i].serial,
              order[i].port,
              order[i].free_cycles
              ));
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        int count;
        count = 0;
        foreach (order[i]) if (order[i].port == p) count++;
        check(count <= 1, $sformatf("port %0d has %0d lines waiting", p, count));
      end
      if (phase() == SaturatedPhase) saturated_cycles++;
    end
  end

  // STIMULUS
  always @(negedge clk) begin
    int chance;
    int full_chance;
    if (!rst_n) begin
      beat_valid  <= '0;
      free_valid  <= 1'b0;
      active_bank <= 1'b0;
    end else begin
      // Tracker: entries free up at random, and none is offered in the full phase.
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        if (entry_busy[i] && $urandom_range(99) < 15) begin
          entry_busy[i] = 0;
          busy_count--;
        end
      end
      full_chance = (phase() == FullPhase) ? 10 : (phase() == SaturatedPhase
          || phase() == OnePortPhase) ? 100 : 75;
      if (busy_count < BusyLimit && $urandom_range(99) < full_chance) begin
        int choice;
        do choice = $urandom_range(NUM_ENTRIES - 1); while (entry_busy[choice]);
        free_valid <= 1'b1;
        free_index <= INDEX_W'(choice);
      end else begin
        free_valid <= 1'b0;
        free_index <= INDEX_W'($urandom);
      end
      if ($urandom_range(99) < 5) active_bank <= ~active_bank;

      // Ports: a beat only while the holding register is empty.
      for (int p = 0; p < NUM_PORTS; p++) begin
        chance = (phase() == SaturatedPhase || phase() == FullPhase) ? 100
            : (phase() == OnePortPhase) ? (p == 0 ? 100 : 0) : 55;
        beat_valid[p] <= hold_empty[p] && !draining() && $urandom_range(99) < chance;
        beat[p] <= '{
            record: RECORD_W'($urandom),
            line_addr: {$urandom, $urandom},
            awid: AXI_ID_W'($urandom),
            user: {$urandom, $urandom},
            awprot: AXI_PROT_W'($urandom),
            awcache: AXI_CACHE_W'($urandom)
        };
        for (int w = 0; w < DATA_W / 32; w++) word[p].data[32*w+:32] <= $urandom;
        word[p].strobe <= {$urandom, $urandom};
      end
    end
  end

  initial begin
    reset_model();
    serial = 0;
    taken_lines = 0;
    beat_valid = '0;
    beat = '0;
    word = '0;
    free_valid = 1'b0;
    free_index = '0;
    active_bank = 1'b0;
  end

  // RESULT
  initial begin
    int total;
    repeat (MaxCycles) @(posedge clk);
    #1;
    check(order.size() == 0, $sformatf("%0d accepted lines never entered C0", order.size()));
    total = saturated_accepts[0] + saturated_accepts[1];
    check(saturated_takes >= saturated_cycles - 4, $sformatf(
          "saturated ports: %0d takes in %0d cycles", saturated_takes, saturated_cycles));
    check(
        total > 0 && saturated_accepts[0] * 100 >= total * 48 && saturated_accepts[0] * 100
          <= total * 52,
        $sformatf("saturated ports: port 0 took %0d of %0d lines", saturated_accepts[0], total));
    check(
        both_accept_cycles > 100 && both_held_cycles > 100 && held_takes > 1000
          && held_take_behind_new > 100 && epoch_changes_held > 0,
        "a traffic case was never seen");
    $display("lines accepted %0d and %0d, taken %0d (before the reset's drop)", accepted_lines[0],
             accepted_lines[1], taken_lines);
    $display("saturated: %0d and %0d lines over %0d cycles, %0d takes", saturated_accepts[0],
             saturated_accepts[1], saturated_cycles, saturated_takes);
    $display("both accepting %0d cycles, both held %0d cycles, held takes %0d (%0d beside a beat)",
             both_accept_cycles, both_held_cycles, held_takes, held_take_behind_new);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_ingress_arb failed");
    end
    $finish;
  end

endmodule
