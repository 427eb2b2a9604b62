// Directed and random testbench for one slice port against a go-back-N slice model.
module tb_slice_port;
  import bss_pkg::*;

  localparam int Slice = 5;
  localparam int MaxCycles = 80000;
  localparam int PhaseCycles = 3000;
  localparam int SettleCycles = 400;

  typedef struct {
    pick_t        pick;
    buffer_word_t word;
    bit           restart;
  } expected_request_t;

  typedef struct {
    logic [INDEX_W-1:0] tag;
    bit                 restart;
    longint             due;
  } sent_request_t;

  logic clk;
  logic rst_n;
  int passed;
  int failed;
  longint cycle;

  // DUT
  logic trk_sp_pick_valid_c7;
  pick_t trk_sp_pick_c7;
  buffer_word_t dbuf_sp_word_c7;
  logic sp_trk_ready;
  logic slice_req_valid;
  logic slice_req_ready;
  logic [INDEX_W-1:0] slice_req_tag;
  logic [LINE_ADDR_W-1:0] slice_req_line_addr;
  logic [DATA_W-1:0] slice_req_data;
  logic [STRB_W-1:0] slice_req_strobe;
  logic [PARTITION_W-1:0] slice_req_partition;
  logic [WAY_W-1:0] slice_req_way_mask;
  logic slice_req_restart;
  logic slice_rsp_valid;
  logic [INDEX_W-1:0] slice_rsp_tag;
  logic slice_rsp_nack;
  index_event_t sp_trk_ack;
  index_event_t sp_trk_nack;
  err_event_t sp_evt_error;

  bss_slice_port #(
      .SLICE(Slice)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .trk_sp_pick_valid_c7(trk_sp_pick_valid_c7),
      .trk_sp_pick_c7      (trk_sp_pick_c7),
      .dbuf_sp_word_c7     (dbuf_sp_word_c7),
      .sp_trk_ready        (sp_trk_ready),
      .slice_req_valid     (slice_req_valid),
      .slice_req_ready     (slice_req_ready),
      .slice_req_tag       (slice_req_tag),
      .slice_req_line_addr (slice_req_line_addr),
      .slice_req_data      (slice_req_data),
      .slice_req_strobe    (slice_req_strobe),
      .slice_req_partition (slice_req_partition),
      .slice_req_way_mask  (slice_req_way_mask),
      .slice_req_restart   (slice_req_restart),
      .slice_rsp_valid     (slice_rsp_valid),
      .slice_rsp_tag       (slice_rsp_tag),
      .slice_rsp_nack      (slice_rsp_nack),
      .sp_trk_ack          (sp_trk_ack),
      .sp_trk_nack         (sp_trk_nack),
      .sp_evt_error        (sp_evt_error)
  );

  // TRAFFIC SETTINGS
  int pick_percent;
  int pick_budget;  // picks still allowed, or -1 for no limit
  int ready_percent;
  int latency_min;
  int latency_max;
  int nack_percent;
  int idle_error_percent;
  int tag_error_percent;
  int window_ack_percent;
  int response_budget;  // responses still allowed, or -1 for no limit
  bit force_nack;

  // TRACKER MODEL
  bit tag_busy[NUM_ENTRIES];
  int inflight;
  longint picks;
  logic [INDEX_W-1:0] last_pick_tag;
  expected_request_t expected_requests[$];
  bit restart_due;
  longint last_nack_cycle;
  longint last_nack_event_cycle;

  // SLICE MODEL
  sent_request_t sent_requests[$];
  bit window;

  // EXPECTED EVENTS FOR THE NEXT CYCLE
  index_event_t expected_ack;
  index_event_t expected_nack;
  err_event_t expected_error;

  // COVERAGE
  int idle_errors;
  int tag_errors;
  int window_errors;
  int window_nacks;
  int stalled_nacks;
  int picks_after_nack;
  int restarts_sent;
  int restarts_nacked;
  int acks;
  int nacks;
  int throughput_picks;
  bit case_stalled_restart;
  bit case_stalled_follower;
  bit first_cycle_pick;

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // The port leaves reset on the edge after rst_n rises, from its own reset
  // flop, so the model and the stimulus follow this copy of it.
  logic rst_unit_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rst_unit_n <= 1'b0;
    else rst_unit_n <= 1'b1;
  end

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $fatal(1, "watchdog: no result after %0d cycles", MaxCycles);
  end

  function automatic void check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] data;
    for (int k = 0; k < DATA_W / 32; k++) begin
      data[32*k+:32] = $urandom;
    end
    return data;
  endfunction

  function automatic logic [STRB_W-1:0] random_strobe();
    return {$urandom, $urandom};
  endfunction

  function automatic int random_free_tag();
    int start;
    start = $urandom_range(NUM_ENTRIES - 1);
    for (int k = 0; k < NUM_ENTRIES; k++) begin
      if (!tag_busy[(start+k)%NUM_ENTRIES]) return (start + k) % NUM_ENTRIES;
    end
    return -1;
  endfunction

  function automatic err_event_t slice_error(input err_cause_e cause,
                                             input logic [INDEX_W-1:0] tag);
    err_event_t error;
    error.valid = 1'b1;
    error.cause = cause;
    error.source = {1'b0, tag, 4'b0000, SLICE_W'(Slice)};
    error.line_addr = '0;
    error.tag = '0;
    error.port = '0;  // slice causes carry no requester ID
    error.scope = '0;
    error.scoped = 1'b0;
    error.read = 1'b0;
    return error;
  endfunction

  function automatic bit same_event(input index_event_t got, input index_event_t expected);
    return got.valid == expected.valid && (!expected.valid || got.index == expected.index);
  endfunction

  function automatic bit same_error(input err_event_t got, input err_event_t expected);
    return got.valid == expected.valid && (!expected.valid || got == expected);
  endfunction

  function automatic void reset_models();
    for (int k = 0; k < NUM_ENTRIES; k++) tag_busy[k] = 1'b0;
    inflight = 0;
    expected_requests.delete();
    sent_requests.delete();
    restart_due = 1'b0;
    window = 1'b0;
    last_nack_cycle = -10;
    last_nack_event_cycle = -10;
    expected_ack = '0;
    expected_nack = '0;
    expected_error = '0;
    force_nack = 1'b0;
  endfunction

  function automatic bit port_idle();
    return inflight == 0 && expected_requests.size() == 0 && sent_requests.size() == 0;
  endfunction

  // TRACKER PICK FOR THE NEXT CYCLE
  task automatic drive_pick(input bit allowed);
    pick_t pick;
    int tag;
    bit valid;
    tag = random_free_tag();
    valid = allowed && tag >= 0 && inflight < SLICE_OUTSTANDING && pick_budget != 0
        && $urandom_range(99) < pick_percent;
    pick.tag = INDEX_W'(tag);
    pick.line_addr = LINE_ADDR_W'({$urandom, $urandom});
    pick.partition = PARTITION_W'($urandom);
    pick.way_mask = WAY_W'($urandom);
    pick.awprot = AXI_PROT_W'($urandom);
    pick.awcache = AXI_CACHE_W'($urandom);
    if (valid) begin
      tag_busy[tag] = 1'b1;
      inflight++;
      picks++;
      last_pick_tag = INDEX_W'(tag);
      if (pick_budget > 0) pick_budget--;
    end
    trk_sp_pick_valid_c7 <= valid;
    trk_sp_pick_c7 <= pick;
    dbuf_sp_word_c7 <= '{strobe: random_strobe(), data: random_data()};
  endtask

  // SLICE RESPONSE FOR THE NEXT CYCLE
  // The slice answers in order, never in the cycle of the handshake, and
  // NACKs everything after a NACK until a restart request. Protocol errors
  // are injected on purpose at the given rates.
  task automatic drive_response();
    sent_request_t head;
    bit in_window;
    bit nack;
    logic [INDEX_W-1:0] tag;
    slice_rsp_valid <= 1'b0;
    slice_rsp_tag   <= INDEX_W'($urandom);
    slice_rsp_nack  <= 1'($urandom);
    if (sent_requests.size() > 0) begin
      head = sent_requests[0];
      if (response_budget == 0 || head.due > cycle + 1) return;
      in_window = window && !head.restart;
      nack = force_nack || in_window || $urandom_range(99) < nack_percent;
      if (in_window && !force_nack && $urandom_range(99) < window_ack_percent) nack = 1'b0;
      tag = head.tag;
      if ($urandom_range(99) < tag_error_percent) begin
        tag = tag ^ INDEX_W'($urandom_range(1, NUM_ENTRIES - 1));
      end
      force_nack = 1'b0;
      if (response_budget > 0) response_budget--;
      slice_rsp_valid <= 1'b1;
      slice_rsp_tag   <= tag;
      slice_rsp_nack  <= nack;
    end else if ($urandom_range(999) < idle_error_percent) begin
      slice_rsp_valid <= 1'b1;
    end
  endtask

  // MODEL AND CHECKS, ONE PASS PER CYCLE
  // Inputs were driven with nonblocking assignments at the previous edge, so
  // what is read here is exactly what the port saw in the cycle now ending.
  always @(posedge clk) begin
    sent_request_t head;
    expected_request_t expected;
    bit window_active;
    bit restart;
    cycle++;

    if (!rst_unit_n) begin
      check(!slice_req_valid, "slice request valid in reset");
      check(!sp_trk_ack.valid && !sp_trk_nack.valid && !sp_evt_error.valid, "event valid in reset");
      reset_models();
      drive_pick(sp_trk_ready);
      slice_req_ready <= 1'b0;
      slice_rsp_valid <= 1'b0;
    end else begin
      // EVENTS
      check(same_event(sp_trk_ack, expected_ack), $sformatf(
            "ACK event %p, expected %p", sp_trk_ack, expected_ack));
      check(same_event(sp_trk_nack, expected_nack), $sformatf(
            "NACK event %p, expected %p", sp_trk_nack, expected_nack));
      check(same_error(sp_evt_error, expected_error), $sformatf(
            "error event %p, expected %p", sp_evt_error, expected_error));
      if (sp_evt_error.valid && sp_evt_error == expected_error) begin
        case (sp_evt_error.cause)
          ERR_SLICE_RSP_IDLE: idle_errors++;
          ERR_SLICE_RSP_TAG: tag_errors++;
          ERR_SLICE_ACK_IN_WINDOW: window_errors++;
          default: ;
        endcase
      end
      if (expected_ack.valid) begin
        tag_busy[expected_ack.index] = 1'b0;
        inflight--;
        acks++;
      end
      if (expected_nack.valid) begin
        tag_busy[expected_nack.index] = 1'b0;
        inflight--;
        nacks++;
        last_nack_event_cycle = cycle;
      end

      // READY RULE
      if (sp_trk_ready) begin
        check(cycle > last_nack_event_cycle + 1, "ready within two cycles of a NACK event");
        if (restart_due) begin
          check(
              sent_requests.size() == 0 && expected_requests.size() == 0
                && cycle > last_nack_cycle + 1,
              "ready before every request sent ahead of the NACK was answered");
        end
      end

      // OFFERED REQUEST
      if (slice_req_valid) begin
        if (expected_requests.size() == 0) begin
          check(1'b0, "slice request valid with nothing picked");
        end else begin
          expected = expected_requests[0];
          check(
              slice_req_tag == expected.pick.tag && slice_req_line_addr
                == expected.pick.line_addr && slice_req_partition == expected.pick.partition
                && slice_req_way_mask == expected.pick.way_mask,
              $sformatf(
              "request tag %0d, expected %0d, or its address, partition or mask differ",
              slice_req_tag,
              expected.pick.tag
              ));
          check(slice_req_data == expected.word.data && slice_req_strobe == expected.word.strobe,
                $sformatf("request tag %0d data or strobe differ", slice_req_tag));
          check(slice_req_restart == expected.restart, $sformatf(
                "request tag %0d restart %0b, expected %0b",
                slice_req_tag,
                slice_req_restart,
                expected.restart
                ));
          if (expected.restart) begin
            check(sent_requests.size() == 0,
                  "restart request offered while earlier requests are unanswered");
          end
        end
      end

      // SLICE RESPONSE
      expected_ack   = '0;
      expected_nack  = '0;
      expected_error = '0;
      if (slice_rsp_valid) begin
        if (sent_requests.size() == 0) begin
          expected_error = slice_error(ERR_SLICE_RSP_IDLE, slice_rsp_tag);
        end else begin
          head = sent_requests.pop_front();
          window_active = window && !head.restart;
          if (slice_rsp_tag != head.tag) begin
            expected_error = slice_error(ERR_SLICE_RSP_TAG, slice_rsp_tag);
          end else if (!slice_rsp_nack && window_active) begin
            expected_error = slice_error(ERR_SLICE_ACK_IN_WINDOW, slice_rsp_tag);
          end
          if (slice_rsp_nack) begin
            expected_nack = '{valid: 1'b1, index: head.tag};
            restart_due = 1'b1;
            last_nack_cycle = cycle;
            if (window_active) window_nacks++;
            if (head.restart) restarts_nacked++;
            if (slice_req_valid && !slice_req_ready) stalled_nacks++;
          end else begin
            expected_ack = '{valid: 1'b1, index: head.tag};
          end
          window = slice_rsp_nack || window_active;
        end
      end

      // REQUEST HANDSHAKE
      if (slice_req_valid && slice_req_ready && expected_requests.size() > 0) begin
        expected = expected_requests.pop_front();
        sent_requests.push_back('{tag: expected.pick.tag, restart: expected.restart,
                                due: cycle + $urandom_range(latency_max, latency_min)});
        if (expected.restart) restarts_sent++;
      end

      // PICK
      if (trk_sp_pick_valid_c7) begin
        restart = restart_due && cycle > last_nack_cycle + 1;
        if (restart) restart_due = 1'b0;
        if (restart_due && cycle == last_nack_cycle + 1) picks_after_nack++;
        expected_requests.push_back('{pick: trk_sp_pick_c7, word: dbuf_sp_word_c7,
                                    restart: restart});
      end

      // INPUTS FOR THE NEXT CYCLE
      drive_pick(sp_trk_ready);
      slice_req_ready <= $urandom_range(99) < ready_percent;
      drive_response();
    end
  end

  // PHASES
  task automatic set_traffic(input int pick, input int ready, input int nack, input int latency_low,
                             input int latency_high, input int errors);
    pick_percent = pick;
    ready_percent = ready;
    nack_percent = nack;
    latency_min = latency_low;
    latency_max = latency_high;
    idle_error_percent = errors;
    tag_error_percent = errors / 4;
    window_ack_percent = errors;
    pick_budget = -1;
    response_budget = -1;
  endtask

  task automatic drain();
    int waited;
    pick_percent = 0;
    idle_error_percent = 0;
    response_budget = -1;
    ready_percent = 100;
    waited = 0;
    while (!port_idle() && waited < SettleCycles) begin
      @(posedge clk);
      waited++;
    end
    repeat (4) @(posedge clk);
    check(port_idle(), "port did not drain");
  endtask

  task automatic wait_until_sent(input int count);
    int waited;
    waited = 0;
    while (sent_requests.size() < count && waited < SettleCycles) begin
      @(posedge clk);
      waited++;
    end
  endtask

  // A request is stalled on the port when the previous request is NACKed. It
  // must go out unchanged with restart 0, and the next pick carries restart 1
  // only after the stalled request is answered.
  task automatic stalled_request_case();
    logic [INDEX_W-1:0] stalled_tag;
    longint picks_before;
    drain();
    set_traffic(100, 100, 0, 4, 4, 0);
    response_budget = 0;
    pick_budget = 1;
    wait_until_sent(1);
    check(sent_requests.size() == 1, "first request of the stalled case not sent");

    ready_percent = 0;
    pick_budget   = 1;
    while (!slice_req_valid) @(posedge clk);
    stalled_tag = slice_req_tag;

    force_nack = 1'b1;
    response_budget = 1;
    while (sent_requests.size() != 0) @(posedge clk);
    repeat (2) @(posedge clk);
    picks_before = picks;
    pick_budget  = 1;
    repeat (8) @(posedge clk);
    check(slice_req_valid && slice_req_tag == stalled_tag && !slice_req_restart,
          "stalled request changed after the NACK");
    check(picks == picks_before, "picked during the NACK pause");

    ready_percent = 100;
    wait_until_sent(1);
    check(
        sent_requests.size() == 1 && sent_requests[0].tag == stalled_tag
          && !sent_requests[0].restart,
        "stalled request did not go out with restart 0");
    case_stalled_follower = !sent_requests[0].restart;
    repeat (8) @(posedge clk);
    check(picks == picks_before, "picked before the stalled request was answered");

    response_budget = -1;
    while (picks == picks_before) @(posedge clk);
    wait_until_sent(1);
    check(
        sent_requests.size() == 1 && sent_requests[0].restart
          && sent_requests[0].tag == last_pick_tag,
        "request after the stalled one did not carry restart");
    case_stalled_restart = sent_requests.size() == 1 && sent_requests[0].restart;
    drain();
  endtask

  task automatic idle_response_case();
    drain();
    idle_error_percent = 1000;
    repeat (3) @(posedge clk);
    idle_error_percent = 0;
    drain();
  endtask

  task automatic throughput_case();
    longint picks_before;
    drain();
    set_traffic(100, 100, 0, 4, 24, 0);
    picks_before = picks;
    repeat (PhaseCycles) @(posedge clk);
    throughput_picks = int'(picks - picks_before);
    check(throughput_picks >= PhaseCycles * 95 / 100, $sformatf(
          "only %0d picks in %0d cycles with an always-ready slice", throughput_picks, PhaseCycles
          ));
    drain();
  endtask

  task automatic reset_case();
    set_traffic(90, 60, 10, 1, 12, 5);
    repeat (500) @(posedge clk);
    rst_n <= 1'b0;
    pick_percent = 100;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    first_cycle_pick = trk_sp_pick_valid_c7;
    check(first_cycle_pick, "no pick in the first cycle after reset");
    repeat (PhaseCycles) @(posedge clk);
    drain();
  endtask

  initial begin
    rst_n = 1'b0;
    trk_sp_pick_valid_c7 = 1'b0;
    slice_req_ready = 1'b0;
    slice_rsp_valid = 1'b0;
    cycle = 0;
    picks = 0;
    set_traffic(0, 100, 0, 1, 1, 0);
    reset_models();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    stalled_request_case();
    idle_response_case();
    throughput_case();

    // RANDOM TRAFFIC
    set_traffic(80, 70, 5, 1, 20, 0);
    repeat (PhaseCycles) @(posedge clk);
    set_traffic(100, 40, 15, 1, 6, 2);
    repeat (PhaseCycles) @(posedge clk);
    set_traffic(50, 90, 3, 8, 30, 4);
    repeat (PhaseCycles) @(posedge clk);
    set_traffic(100, 100, 25, 1, 3, 0);
    repeat (PhaseCycles) @(posedge clk);
    reset_case();
    set_traffic(70, 50, 10, 1, 40, 3);
    repeat (PhaseCycles) @(posedge clk);
    drain();

    // COVERAGE OF THE CASES
    check(case_stalled_follower && case_stalled_restart, "stalled request case not completed");
    check(idle_errors > 0, "no SLICE_RSP_IDLE raised");
    check(tag_errors > 0, "no SLICE_RSP_TAG raised");
    check(window_errors > 0, "no SLICE_ACK_IN_WINDOW raised");
    check(window_nacks > 0, "no NACK inside a go-back-N window");
    check(stalled_nacks > 0, "no NACK while a request was stalled");
    check(picks_after_nack > 0, "no pick delivered in the cycle after a NACK");
    check(restarts_sent > 10, "fewer than ten restart requests");
    check(restarts_nacked > 0, "no restart request NACKed");
    check(first_cycle_pick, "no pick in the first cycle after reset");
    $display("picks %0d, ACKs %0d, NACKs %0d, restarts %0d, errors idle %0d tag %0d window %0d",
             picks, acks, nacks, restarts_sent, idle_errors, tag_errors, window_errors);
    $display("throughput %0d picks in %0d cycles", throughput_picks, PhaseCycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_slice_port failed");
    end
    $finish;
  end

endmodule
