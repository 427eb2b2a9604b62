// Random and directed two-port testbench for the ingress arbiter against an acceptance-order and AR turn scoreboard.
module tb_ingress_arb;
  import bss_pkg::*;

  localparam int DirectedCycles = 300;  // directed cases, each from its own reset
  localparam int MaxCycles = DirectedCycles + 40000;
  localparam int ResetCycle = DirectedCycles + 21000;
  localparam int DrainCycles = 50;  // no new beats or ARs at the end of each run
  localparam int PhaseCycles = 2500;
  localparam int SaturatedPhase = 2;  // phases are counted from each reset
  localparam int FullPhase = 4;
  localparam int OnePortPhase = 6;
  localparam int MixedPhase = 7;  // both ports and both gates saturated
  localparam int BusyLimit = 24;  // tracker entries in use at most
  localparam int ReadChance = 30;  // percent per gate and cycle in the read phases

  typedef struct {
    int serial;
    int port;
    int cycle;  // acceptance cycle
    int free_cycles;  // cycles with an entry offered and no AR entering since acceptance
    line_t expected;  // without its tracker index
    buffer_word_t word;
  } accepted_t;

  logic clk;
  logic rst_n;
  int cycle;
  int run_cycle;  // cycles since the last reset ended
  int passed;
  int failed;
  bit directed;  // directed cases drive the beats, the free entry and the bank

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
  logic [NUM_PORTS-1:0] read_valid;
  read_request_t [NUM_PORTS-1:0] read;
  logic [NUM_PORTS-1:0] read_take;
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
      .rgt_ing_read_valid     (read_valid),
      .rgt_ing_read           (read),
      .ing_rgt_read_take      (read_take),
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
    directed = 1'b1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    run_directed();
    check(cycle < DirectedCycles, $sformatf("directed cases ran to cycle %0d", cycle));
    while (cycle < DirectedCycles) @(posedge clk);
    rst_n <= 1'b0;
    directed <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    while (cycle < ResetCycle) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  end

  // The arbiter leaves reset on the edge after rst_n rises, from its own
  // reset flop, so the scoreboard and the stimulus follow this copy of it.
  logic rst_unit_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rst_unit_n <= 1'b0;
    else rst_unit_n <= 1'b1;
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
  read_request_t read_queue[NUM_PORTS][$];  // ARs each gate has still to enter
  int pointer;  // round-robin pointer of the specification
  int read_pointer;  // gate whose AR goes first when both offer
  bit read_went_last;  // an AR entered C0 more recently than a write
  int serial;
  bit entry_busy[NUM_ENTRIES];
  int busy_count;
  bit c1_expected;
  bit c1_read_expected;
  line_t c1_line;
  buffer_word_t c1_word;
  int accepted_lines[NUM_PORTS];
  int taken_lines;
  int read_waits[NUM_PORTS];  // cycles the offered AR has been passed over
  int write_waits;  // cycles the wanting write candidate has been passed over

  // Counts for the saturated phases and for coverage.
  int saturated_accepts[NUM_PORTS];
  int saturated_cycles;
  int saturated_takes;
  int mixed_cycles;
  int mixed_writes;
  int mixed_reads[NUM_PORTS];
  int both_accept_cycles;
  int both_held_cycles;
  int held_takes;
  int held_take_behind_new;  // a held line went first while the other port accepted
  int epoch_changes_held;  // a held line kept an epoch that the bank had left
  int reads_taken[NUM_PORTS];
  int both_gates_cycles;
  int write_lost_to_read;
  int read_third_waits;  // an AR entered after three cycles passed over
  int read_held_epochs;  // an AR took a held line's epoch that the bank had left

  // Directed requests, applied at the next falling edge.
  logic [NUM_PORTS-1:0] want_beat;
  logic want_free;
  logic want_bank;

  function automatic int phase();
    return run_cycle / PhaseCycles;
  endfunction

  function automatic bit read_phase();
    return phase() == 3 || phase() == FullPhase || phase() == 5 || phase() > MixedPhase;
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

  function automatic read_request_t random_read();
    read_request_t request;
    request.slot = AR_SLOT_W'($urandom);
    request.line_addr = LINE_ADDR_W'({$urandom, $urandom});
    request.span = PAGE_LINE_W'($urandom);
    request.arid = AXI_ID_W'($urandom);
    request.user = awuser_t'(AWUSER_W'({$urandom, $urandom}));
    request.arprot = AXI_PROT_W'($urandom);
    request.arcache = AXI_CACHE_W'($urandom);
    return request;
  endfunction

  task automatic reset_model();
    order.delete();
    for (int p = 0; p < NUM_PORTS; p++) begin
      read_queue[p].delete();
      read_waits[p] = 0;
    end
    pointer = 0;
    read_pointer = 0;
    read_went_last = 1;
    write_waits = 0;
    for (int i = 0; i < NUM_ENTRIES; i++) entry_busy[i] = 0;
    busy_count = 0;
    c1_expected = 0;
    c1_read_expected = 0;
    run_cycle = 0;
  endtask

  // CHECKS AT THE EDGE
  // Inputs change at the falling edge, so at the rising edge the outputs
  // show what the design saw in this cycle.
  always @(posedge clk) begin
    int first_held;
    bit epoch_now;
    bit write_wants;
    bit read_enters;
    int read_port;
    logic [NUM_PORTS-1:0] read_take_expected;
    cycle++;
    if (!rst_unit_n) begin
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
      epoch_now = order.size() > 0 ? order[0].expected.epoch : active_bank;
      check(next_epoch == epoch_now, $sformatf(
            "next epoch %0b with %0d lines held", next_epoch, order.size()));
      check(accept_valid == beat_valid, "tracker accept differs from the beat valids");
      if (held_valid == '1) both_held_cycles++;

      // C1 of the line or AR taken in the last cycle.
      if (c1_expected) begin
        check(
            line_c1.valid && !line_c1.read && dbuf_write_valid_c1
              && dbuf_write_index_c1 == c1_line.index,
            "C1 line or data buffer write missing");
        check(line_c1 == c1_line, $sformatf("C1 line %p, expected %p", line_c1, c1_line));
        check(dbuf_write_word_c1 == c1_word, "data buffer word differs from the accepted beat");
      end else if (c1_read_expected) begin
        line_t seen;
        check(line_c1.read && !line_c1.valid && !dbuf_write_valid_c1,
              "C1 AR missing or marked as a write");
        seen = line_c1;
        seen.index = '0;
        seen.record = '0;
        check(seen == c1_line, $sformatf("C1 AR %p, expected %p", line_c1, c1_line));
      end else begin
        check(!line_c1.valid && !line_c1.read && !dbuf_write_valid_c1, "C1 line without a take");
      end
      c1_expected = 0;
      c1_read_expected = 0;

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
            read: 1'b0,
            read_slot: '0,
            read_span: '0,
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

      // An AR against the write candidate: the kind that did not enter last
      // goes first, and of two ARs the read pointer's.
      write_wants = free_valid && order.size() > 0;
      read_port = read_valid == '1 ? read_pointer : int'(read_valid[1]);
      read_enters = read_valid != '0 && (!write_wants || !read_went_last);
      read_take_expected = '0;
      if (read_enters) read_take_expected[read_port] = 1'b1;
      check(read_take == read_take_expected, $sformatf(
            "AR take %b, expected %b, write wants %0b", read_take, read_take_expected, write_wants
            ));
      if (read_valid == '1) both_gates_cycles++;
      if (read_enters && write_wants) write_lost_to_read++;

      // The oldest line enters C0 when an entry is offered and no AR goes.
      check(take_valid_c0 == (write_wants && !read_enters), $sformatf(
            "C0 take %0b with %0d candidates, free valid %0b and AR take %b",
            take_valid_c0,
            order.size(),
            free_valid,
            read_take
            ));
      for (int p = 0; p < NUM_PORTS; p++) begin
        bit expected_take_held;
        expected_take_held = take_valid_c0 && order.size() > 0 && order[0].port == p
            && order[0].cycle < cycle;
        check(take_held[p] == expected_take_held, $sformatf(
              "port %0d: take held %0b, expected %0b", p, take_held[p], expected_take_held));
      end
      if (free_valid && !read_enters) begin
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
        read_went_last = 0;
        if (phase() == SaturatedPhase) saturated_takes++;
        if (phase() == MixedPhase && !draining()) mixed_writes++;
        if (item.cycle < cycle) held_takes++;
        if (item.cycle < cycle && beat_valid[1-item.port]) held_take_behind_new++;
        if (item.cycle < cycle && item.expected.epoch != active_bank) epoch_changes_held++;
      end
      if (read_enters) begin
        read_request_t request;
        request = read_queue[read_port].pop_front();
        check(read[read_port] == request, $sformatf(
              "gate %0d offer differs from the testbench's queue", read_port));
        c1_read_expected = 1;
        c1_line = '{
            valid: 1'b0,
            read: 1'b1,
            read_slot: request.slot,
            read_span: request.span,
            port: PORT_W'(read_port),
            index: '0,
            record: '0,
            epoch: epoch_now,
            line_addr: request.line_addr,
            awid: request.arid,
            user: request.user,
            awprot: request.arprot,
            awcache: request.arcache
        };
        read_pointer = 1 - read_port;
        read_went_last = 1;
        reads_taken[read_port]++;
        if (phase() == MixedPhase && !draining()) mixed_reads[read_port]++;
        if (epoch_now != active_bank) read_held_epochs++;
      end

      // Alternation bounds: a wanting write is passed over at most once in a
      // row, and an offered AR at most three times.
      write_waits = write_wants && !take_valid_c0 ? write_waits + 1 : 0;
      check(write_waits <= 1, $sformatf("write candidate passed over %0d times", write_waits));
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (read_valid[p] && read_take[p] && read_waits[p] == 3) read_third_waits++;
        read_waits[p] = read_valid[p] && !read_take[p] ? read_waits[p] + 1 : 0;
        check(read_waits[p] <= 3, $sformatf("gate %0d AR passed over %0d times", p, read_waits[p]));
      end

      // Held-line bound: at most one waiting line per port, and a held line
      // enters no later than the second cycle with an entry offered and no
      // AR entering.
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
      if (phase() == MixedPhase && !draining()) mixed_cycles++;
    end
  end

  // STIMULUS
  always @(negedge clk) begin
    int chance;
    int full_chance;
    if (!rst_unit_n) begin
      beat_valid  <= '0;
      free_valid  <= 1'b0;
      active_bank <= 1'b0;
      read_valid  <= '0;
    end else begin
      // Tracker: entries free up at random, and none is offered in the full phase.
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        if (entry_busy[i] && $urandom_range(99) < 15) begin
          entry_busy[i] = 0;
          busy_count--;
        end
      end
      full_chance = (phase() == FullPhase) ? 10 : (phase() == SaturatedPhase
          || phase() == OnePortPhase || phase() == MixedPhase) ? 100 : 75;
      if (directed ? want_free && busy_count < NUM_ENTRIES
          : busy_count < BusyLimit && $urandom_range(
              99
          ) < full_chance) begin
        int choice;
        do choice = $urandom_range(NUM_ENTRIES - 1); while (entry_busy[choice]);
        free_valid <= 1'b1;
        free_index <= INDEX_W'(choice);
      end else begin
        free_valid <= 1'b0;
        free_index <= INDEX_W'($urandom);
      end
      if (directed) begin
        active_bank <= want_bank;
      end else if ($urandom_range(99) < 5) begin
        active_bank <= ~active_bank;
      end

      // Ports: a beat only while the holding register is empty.
      for (int p = 0; p < NUM_PORTS; p++) begin
        chance = (phase() == SaturatedPhase || phase() == FullPhase || phase() == MixedPhase)
            ? 100 : (phase() == OnePortPhase) ? (p == 0 ? 100 : 0) : 55;
        if (directed) begin
          beat_valid[p] <= hold_empty[p] && want_beat[p];
        end else begin
          beat_valid[p] <= hold_empty[p] && !draining() && $urandom_range(99) < chance;
        end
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

      // Gates: each offers its oldest AR until it enters.
      for (int p = 0; p < NUM_PORTS; p++) begin
        chance = read_phase() ? ReadChance : (phase() == MixedPhase) ? 100 : 0;
        if (!directed && !draining() && read_queue[p].size() < AR_QUEUE_DEPTH && $urandom_range(
                99
            ) < chance) begin
          read_queue[p].push_back(random_read());
        end
        read_valid[p] <= read_queue[p].size() > 0;
        read[p] <= read_queue[p].size() > 0 ? read_queue[p][0] : random_read();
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
    read_valid = '0;
    read = '0;
    want_beat = '0;
    want_free = 1'b0;
    want_bank = 1'b0;
  end

  // DIRECTED CASES
  // Each case starts from reset, so a write goes first and both pointers
  // name port 0. drive() applies one cycle's requests and returns just after
  // the falling edge, where the combinational outputs show that cycle.
  task automatic drive(input logic [NUM_PORTS-1:0] beats, input bit free, input bit bank);
    want_beat = beats;
    want_free = free;
    want_bank = bank;
    @(negedge clk);
    #1;
  endtask

  task automatic directed_reset();
    want_beat = '0;
    want_free = 1'b0;
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    #1;
  endtask

  task automatic offer(input int port, input int slot);
    read_request_t request;
    request = random_read();
    request.slot = AR_SLOT_W'(slot);
    read_queue[port].push_back(request);
  endtask

  function automatic void expect_c0(input string name, input bit write_take,
                                    input logic [NUM_PORTS-1:0] reads,
                                    input logic [NUM_PORTS-1:0] held);
    check(take_valid_c0 == write_take && read_take == reads && take_held == held, $sformatf(
          "%s: write take %0b, AR take %b, held take %b, expected %0b, %b, %b",
          name,
          take_valid_c0,
          read_take,
          take_held,
          write_take,
          reads,
          held
          ));
  endfunction

  function automatic void expect_c1_read(input string name, input int port, input int slot,
                                         input bit epoch);
    check(
        line_c1.read && !line_c1.valid && line_c1.port == PORT_W'(port)
          && line_c1.read_slot == AR_SLOT_W'(slot) && line_c1.epoch == epoch,
        $sformatf(
        "%s: C1 read %0b port %0d slot %0d epoch %0b, expected AR of gate %0d slot %0d epoch %0b",
        name,
        line_c1.read,
        line_c1.port,
        line_c1.read_slot,
        line_c1.epoch,
        port,
        slot,
        epoch
        ));
  endfunction

  task automatic run_directed();
    // A write goes first after reset, then an AR beats a new beat, which
    // waits in its holding register and enters in the next cycle.
    directed_reset();
    offer(1, 3);
    drive(2'b01, 1'b1, 1'b0);
    expect_c0("write first after reset", 1'b1, 2'b00, 2'b00);
    drive(2'b01, 1'b1, 1'b0);
    expect_c0("AR beats a new beat", 1'b0, 2'b10, 2'b00);
    drive(2'b00, 1'b1, 1'b0);
    expect_c0("losing beat enters from its holding register", 1'b1, 2'b00, 2'b01);
    expect_c1_read("AR of gate 1 in C1", 1, 3, 1'b0);
    drive(2'b00, 1'b0, 1'b0);
    check(line_c1.valid && !line_c1.read && line_c1.port == 0, "held line of port 0 not in C1");

    // Read pointer: with both gates offering and no write, the gates take
    // turns from port 0.
    directed_reset();
    offer(0, 1);
    offer(0, 2);
    offer(1, 5);
    offer(1, 6);
    drive(2'b00, 1'b0, 1'b0);
    expect_c0("read pointer at port 0", 1'b0, 2'b01, 2'b00);
    drive(2'b00, 1'b0, 1'b0);
    expect_c0("read pointer at port 1", 1'b0, 2'b10, 2'b00);
    expect_c1_read("first AR of gate 0", 0, 1, 1'b0);
    drive(2'b00, 1'b0, 1'b0);
    expect_c0("read pointer back at port 0", 1'b0, 2'b01, 2'b00);
    expect_c1_read("first AR of gate 1", 1, 5, 1'b0);
    drive(2'b00, 1'b0, 1'b0);
    expect_c0("one gate left", 1'b0, 2'b10, 2'b00);
    expect_c1_read("second AR of gate 0", 0, 2, 1'b0);
    drive(2'b00, 1'b0, 1'b0);
    expect_c0("gates empty", 1'b0, 2'b00, 2'b00);
    expect_c1_read("second AR of gate 1", 1, 6, 1'b0);

    // AR epoch: two lines held in bank 0 across a flip to bank 1. The ARs
    // take the held lines' epoch until both have entered.
    directed_reset();
    drive(2'b11, 1'b0, 1'b0);
    expect_c0("both ports held, no entry", 1'b0, 2'b00, 2'b00);
    offer(0, 0);
    drive(2'b00, 1'b0, 1'b1);
    expect_c0("AR enters with no entry free", 1'b0, 2'b01, 2'b00);
    check(next_epoch == 1'b0, "held epoch not offered to classify after the flip");
    offer(1, 7);
    drive(2'b00, 1'b1, 1'b1);
    expect_c1_read("AR in the held epoch", 0, 0, 1'b0);
    expect_c0("older held line after an AR", 1'b1, 2'b00, 2'b01);
    drive(2'b00, 1'b1, 1'b1);
    expect_c0("AR after the older held line", 1'b0, 2'b10, 2'b00);
    drive(2'b00, 1'b1, 1'b1);
    expect_c1_read("AR behind the younger held line", 1, 7, 1'b0);
    expect_c0("younger held line", 1'b1, 2'b00, 2'b10);
    offer(0, 4);
    drive(2'b00, 1'b0, 1'b1);
    check(line_c1.valid && line_c1.epoch == 1'b0, "held line lost its epoch");
    expect_c0("AR with nothing held", 1'b0, 2'b01, 2'b00);
    drive(2'b00, 1'b0, 1'b1);
    expect_c1_read("AR in the active bank", 0, 4, 1'b1);

    // Alternation bound: both ports and both gates busy. Gate 1's AR,
    // offered from the first cycle, enters in the fourth, behind a write,
    // gate 0's AR and a write again.
    directed_reset();
    offer(0, 1);
    offer(0, 2);
    offer(1, 5);
    offer(1, 6);
    drive(2'b11, 1'b1, 1'b0);
    expect_c0("saturated: write first", 1'b1, 2'b00, 2'b00);
    drive(2'b11, 1'b1, 1'b0);
    expect_c0("saturated: gate 0", 1'b0, 2'b01, 2'b00);
    drive(2'b11, 1'b1, 1'b0);
    expect_c0("saturated: older held line of port 1", 1'b1, 2'b00, 2'b10);
    drive(2'b11, 1'b1, 1'b0);
    expect_c0("saturated: gate 1 in the fourth cycle", 1'b0, 2'b10, 2'b00);
    drive(2'b11, 1'b1, 1'b0);
    expect_c0("saturated: held line of port 0", 1'b1, 2'b00, 2'b01);
    drive(2'b11, 1'b1, 1'b0);
    expect_c0("saturated: gate 0 again", 1'b0, 2'b01, 2'b00);
    drive(2'b11, 1'b1, 1'b0);
    expect_c0("saturated: held line of port 1", 1'b1, 2'b00, 2'b10);
    drive(2'b11, 1'b1, 1'b0);
    expect_c0("saturated: gate 1 again", 1'b0, 2'b10, 2'b00);
    drive(2'b00, 1'b1, 1'b0);
    drive(2'b00, 1'b1, 1'b0);
    drive(2'b00, 1'b1, 1'b0);
    check(read_queue[0].size() == 0 && read_queue[1].size() == 0 && order.size() == 0,
          "directed ARs or lines left over");
    directed_reset();
  endtask

  // RESULT
  initial begin
    int total;
    repeat (MaxCycles) @(posedge clk);
    #1;
    check(order.size() == 0, $sformatf("%0d accepted lines never entered C0", order.size()));
    check(read_queue[0].size() == 0 && read_queue[1].size() == 0, $sformatf(
          "%0d and %0d ARs never entered C0", read_queue[0].size(), read_queue[1].size()));
    total = saturated_accepts[0] + saturated_accepts[1];
    check(saturated_takes >= saturated_cycles - 4, $sformatf(
          "saturated ports: %0d takes in %0d cycles", saturated_takes, saturated_cycles));
    check(
        total > 0 && saturated_accepts[0] * 100 >= total * 48 && saturated_accepts[0] * 100
          <= total * 52,
        $sformatf("saturated ports: port 0 took %0d of %0d lines", saturated_accepts[0], total));
    total = mixed_writes + mixed_reads[0] + mixed_reads[1];
    check(
        total >= mixed_cycles - 4 && mixed_writes * 100 >= total * 48
          && mixed_writes * 100 <= total * 52 && mixed_reads[0] * 100 >= total * 23
          && mixed_reads[0] * 100 <= total * 27 && mixed_reads[1] * 100 >= total * 23
          && mixed_reads[1] * 100 <= total * 27,
        $sformatf(
        "mixed phase: %0d lines and %0d and %0d ARs in %0d cycles",
        mixed_writes,
        mixed_reads[0],
        mixed_reads[1],
        mixed_cycles
        ));
    check(
        both_accept_cycles > 100 && both_held_cycles > 100 && held_takes > 1000
          && held_take_behind_new > 100 && epoch_changes_held > 0,
        "a traffic case was never seen");
    check(
        reads_taken[0] > 1000 && reads_taken[1] > 1000 && both_gates_cycles > 100
          && write_lost_to_read > 100 && read_third_waits > 0 && read_held_epochs > 0,
        "a read case was never seen");
    $display("lines accepted %0d and %0d, taken %0d (before the reset's drop)", accepted_lines[0],
             accepted_lines[1], taken_lines);
    $display("saturated: %0d and %0d lines over %0d cycles, %0d takes", saturated_accepts[0],
             saturated_accepts[1], saturated_cycles, saturated_takes);
    $display("mixed: %0d lines, %0d and %0d ARs over %0d cycles", mixed_writes, mixed_reads[0],
             mixed_reads[1], mixed_cycles);
    $display("both accepting %0d cycles, both held %0d cycles, held takes %0d (%0d beside a beat)",
             both_accept_cycles, both_held_cycles, held_takes, held_take_behind_new);
    $display(
        "ARs %0d and %0d, both gates %0d cycles, writes passed over %0d, ARs on a fourth cycle %0d, in a held epoch %0d",
        reads_taken[0], reads_taken[1], both_gates_cycles, write_lost_to_read, read_third_waits,
        read_held_epochs);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_ingress_arb failed");
    end
    $finish;
  end

endmodule
