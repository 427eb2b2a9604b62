// Two-port random traffic for bss_ingress_arb against a queue of accepted lines.
module tb_ingress_arb;
  import bss_pkg::*;

  localparam int PhaseCycles = 2000;
  localparam int NumPhases = 20;
  localparam int MaxCycles = PhaseCycles * NumPhases;
  localparam int ResetOffset = PhaseCycles + 777;  // inside each saturated phase with a half-free tracker

  typedef struct {
    logic [PORT_W-1:0] port;
    logic epoch;
    beat_t beat;
    buffer_word_t word;
    int free_passed;  // cycles with a free entry spent held
    bit held;
  } waiting_t;

  logic clk;
  logic rst_n;
  int passed;
  int failed;
  int cycle;

  // ARBITER PORTS
  logic rcf_ing_active_bank;
  logic [NUM_PORTS-1:0] ing_arb_beat_valid;
  beat_t [NUM_PORTS-1:0] ing_arb_beat;
  buffer_word_t [NUM_PORTS-1:0] ing_arb_word;
  logic [NUM_PORTS-1:0] arb_ing_hold_empty;
  logic trk_ing_free_valid;
  logic [INDEX_W-1:0] trk_ing_free_index;
  logic ing_all_take_valid_c0;
  logic [INDEX_W-1:0] ing_all_take_index_c0;
  logic [NUM_PORTS-1:0] ing_trk_accept_valid;
  line_t ing_all_line_c1;
  logic ing_dbuf_write_valid_c1;
  logic [INDEX_W-1:0] ing_dbuf_write_index_c1;
  buffer_word_t ing_dbuf_write_word_c1;
  logic [NUM_PORTS-1:0] ing_rgt_held_valid;
  logic [NUM_PORTS-1:0][LINE_ADDR_W-1:0] ing_rgt_held_line_addr;
  logic [NUM_PORTS-1:0] ing_rgt_take_held;
  logic ing_cls_next_epoch;

  // STIMULUS CONTROLS
  logic [NUM_PORTS-1:0] offer;
  int offer_percent[NUM_PORTS];
  int free_percent;

  // CASE COUNTS
  int both_accepted;
  int both_held;
  int second_held_takes;
  int second_free_takes;
  int resets_under_traffic;
  int held_epoch_differs;

  // CLOCK, RESET AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (MaxCycles + 1000) @(posedge clk);
    $fatal(1, "watchdog: no result after %0d cycles", MaxCycles + 1000);
  end

  function automatic void check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  bss_ingress_arb u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .rcf_ing_active_bank    (rcf_ing_active_bank),
      .ing_arb_beat_valid     (ing_arb_beat_valid),
      .ing_arb_beat           (ing_arb_beat),
      .ing_arb_word           (ing_arb_word),
      .arb_ing_hold_empty     (arb_ing_hold_empty),
      .trk_ing_free_valid     (trk_ing_free_valid),
      .trk_ing_free_index     (trk_ing_free_index),
      .ing_all_take_valid_c0  (ing_all_take_valid_c0),
      .ing_all_take_index_c0  (ing_all_take_index_c0),
      .ing_trk_accept_valid   (ing_trk_accept_valid),
      .ing_all_line_c1        (ing_all_line_c1),
      .ing_dbuf_write_valid_c1(ing_dbuf_write_valid_c1),
      .ing_dbuf_write_index_c1(ing_dbuf_write_index_c1),
      .ing_dbuf_write_word_c1 (ing_dbuf_write_word_c1),
      .ing_rgt_held_valid     (ing_rgt_held_valid),
      .ing_rgt_held_line_addr (ing_rgt_held_line_addr),
      .ing_rgt_take_held      (ing_rgt_take_held),
      .ing_cls_next_epoch     (ing_cls_next_epoch)
  );

  // INGRESS SIDE
  // A port hands over a beat only while its holding register is empty, as
  // the ingress gates WREADY.
  assign ing_arb_beat_valid = offer & arb_ing_hold_empty & {NUM_PORTS{rst_n}};

  initial begin
    rst_n = 1'b0;
    offer = '0;
    rcf_ing_active_bank = 1'b0;
    ing_arb_beat = '0;
    ing_arb_word = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (cycle = 0; cycle < MaxCycles; cycle++) begin
      if (cycle % PhaseCycles == 0) begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          offer_percent[port] = $urandom_range(100);
        end
        free_percent = $urandom_range(100);
        case ((cycle / PhaseCycles) % 5)
          0: begin
            offer_percent = '{100, 100};
            free_percent  = 75;
          end
          1: begin
            offer_percent = '{100, 100};
            free_percent  = 50;
          end
          2: offer_percent[$urandom_range(1)] = 0;
          3: begin
            offer_percent = '{85, 85};
            free_percent  = 90;
          end
          default: ;
        endcase
      end
      if (cycle % (5 * PhaseCycles) == ResetOffset) begin
        resets_under_traffic += (ing_rgt_held_valid != '0) ? 1 : 0;
        rst_n <= 1'b0;
        @(posedge clk);
        rst_n <= 1'b1;
      end
      @(negedge clk);
      for (int port = 0; port < NUM_PORTS; port++) begin
        offer[port] = $urandom_range(1, 100) <= offer_percent[port];
        ing_arb_beat[port] = beat_t'({$urandom, $urandom, $urandom, $urandom});
        for (int chunk = 0; chunk < $bits(buffer_word_t) / 32; chunk++) begin
          ing_arb_word[port][chunk*32+:32] = $urandom;
        end
      end
      if ($urandom_range(1, 100) <= 2) begin
        rcf_ing_active_bank = ~rcf_ing_active_bank;
      end
    end
  end

  // TRACKER SIDE
  // Full stretches of up to 200 cycles come between the random offers, and a
  // taken index is never offered in the next cycle.
  int full_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_ing_free_valid <= 1'b0;
      trk_ing_free_index <= '0;
      full_left <= 0;
    end else begin
      if (full_left > 0) begin
        full_left <= full_left - 1;
        trk_ing_free_valid <= 1'b0;
      end else if ($urandom_range(1, 1000) == 1) begin
        full_left <= $urandom_range(20, 200);
        trk_ing_free_valid <= 1'b0;
      end else begin
        trk_ing_free_valid <= $urandom_range(1, 100) <= free_percent;
      end
      if (ing_all_take_valid_c0 || $urandom_range(3) == 0) begin
        trk_ing_free_index <= trk_ing_free_index + INDEX_W'($urandom_range(1, 9));
      end
    end
  end

  // REFERENCE QUEUE
  // Lines wait in acceptance order. Of two lines accepted together the
  // pointer's port goes first, and the first line enters when an entry is free.
  waiting_t waiting[$];
  waiting_t entered;
  bit entered_valid;
  logic [INDEX_W-1:0] entered_index;
  logic pointer;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting.delete();
      entered_valid = 1'b0;
      pointer = 1'b0;
    end else begin
      logic [NUM_PORTS-1:0] held;
      logic next_epoch;
      waiting_t line;

      // C1 line of last cycle's entry
      check(ing_all_line_c1.valid == entered_valid && ing_dbuf_write_valid_c1 == entered_valid,
            $sformatf("C1 valid %b, expected %b", ing_all_line_c1.valid, entered_valid));
      if (entered_valid) begin
        check(ing_all_line_c1.port == entered.port, $sformatf(
              "C1 line from port %0d, expected port %0d", ing_all_line_c1.port, entered.port));
        check(ing_all_line_c1.index == entered_index && ing_dbuf_write_index_c1 == entered_index,
              "C1 line or data buffer write not at the taken index");
        check(ing_all_line_c1.epoch == entered.epoch, "C1 line epoch differs");
        check(
            ing_all_line_c1.record == entered.beat.record
              && ing_all_line_c1.line_addr == entered.beat.line_addr
              && ing_all_line_c1.awid == entered.beat.awid
              && ing_all_line_c1.user == entered.beat.user
              && ing_all_line_c1.awprot == entered.beat.awprot
              && ing_all_line_c1.awcache == entered.beat.awcache,
            "C1 line beat fields differ");
        check(ing_dbuf_write_word_c1 == entered.word, "data buffer word differs");
      end

      // Held lines as the cycle starts
      held = '0;
      next_epoch = rcf_ing_active_bank;
      foreach (waiting[position]) begin
        held[waiting[position].port] = 1'b1;
        check(ing_rgt_held_line_addr[waiting[position].port] == waiting[position].beat.line_addr,
              $sformatf("port %0d held line address differs", waiting[position].port));
      end
      if (waiting.size() > 0) begin
        next_epoch = waiting[0].epoch;
        held_epoch_differs += (waiting[0].epoch != rcf_ing_active_bank) ? 1 : 0;
      end
      both_held += (&held) ? 1 : 0;
      check(ing_rgt_held_valid == held && arb_ing_hold_empty == ~held, $sformatf(
            "held %b, expected %b", ing_rgt_held_valid, held));
      check(ing_cls_next_epoch == next_epoch, "next epoch differs");
      check(ing_trk_accept_valid == ing_arb_beat_valid, "accept valid differs from the beats");

      // New lines in acceptance order
      both_accepted += (&ing_arb_beat_valid) ? 1 : 0;
      for (int rank = 0; rank < NUM_PORTS; rank++) begin
        int port;
        port = rank == 0 ? int'(pointer) : int'(!pointer);
        if (ing_arb_beat_valid[port]) begin
          line.port = PORT_W'(port);
          line.epoch = rcf_ing_active_bank;
          line.beat = ing_arb_beat[port];
          line.word = ing_arb_word[port];
          line.free_passed = 0;
          line.held = 1'b0;
          waiting.push_back(line);
        end
      end
      if (&ing_arb_beat_valid) begin
        pointer = !pointer;
      end

      // Entry
      check(ing_all_take_valid_c0 == (trk_ing_free_valid && waiting.size() > 0), $sformatf(
            "take %b with %0d lines waiting and free %b",
            ing_all_take_valid_c0,
            waiting.size(),
            trk_ing_free_valid
            ));
      entered_valid = trk_ing_free_valid && waiting.size() > 0;
      entered_index = trk_ing_free_index;
      if (entered_valid) begin
        entered = waiting.pop_front();
        check(ing_all_take_index_c0 == trk_ing_free_index, "take index is not the free index");
        check(ing_rgt_take_held == (entered.held ? NUM_PORTS'(1) << entered.port : '0), $sformatf(
              "take_held %b for a line of port %0d", ing_rgt_take_held, entered.port));
        check(entered.free_passed < 2, "held line passed two free entries");
        second_held_takes += (entered.held && &held) ? 1 : 0;
        second_free_takes += (entered.free_passed == 1) ? 1 : 0;
      end else begin
        check(ing_rgt_take_held == '0, "take_held without a take");
      end
      foreach (waiting[position]) begin
        if (waiting[position].held && trk_ing_free_valid) begin
          waiting[position].free_passed++;
        end
        waiting[position].held = 1'b1;
      end
    end
  end

  // RESULT
  initial begin
    wait (cycle == MaxCycles);
    repeat (4) @(posedge clk);
    check(both_accepted > 400, $sformatf("only %0d cycles with two new lines", both_accepted));
    check(both_held > 1000, $sformatf("only %0d cycles with two held lines", both_held));
    check(second_free_takes > 100, $sformatf(
          "only %0d held lines entered on their second free entry", second_free_takes));
    check(held_epoch_differs > 100, "held lines rarely kept an old epoch");
    check(resets_under_traffic > 0, "no reset came while a line was held");
    $display("two new lines %0d, two held lines %0d, takes with both held %0d", both_accepted,
             both_held, second_held_takes);
    $display("entries on the second free cycle %0d, resets with a held line %0d",
             second_free_takes, resets_under_traffic);
    $display("cycles whose oldest held line is not in the active bank %0d", held_epoch_differs);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_ingress_arb failed");
    end
    $finish;
  end

endmodule
