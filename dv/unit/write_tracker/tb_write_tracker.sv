// Write tracker testbench with slice and memory responders and an ordering model.
module tb_write_tracker;
  import bss_pkg::*;

  localparam int MaxCycles = 120000;
  localparam int MaxFailures = 100;
  localparam int StallLimit = 3000;
  localparam int DrainSlack = 140;  // cycles for the one-per-cycle redirects to reach a stash

  logic clk;
  logic rst_n;
  int passed;
  int failed;
  longint cycle;

  // DUT PORTS
  logic ing_trk_take_valid_c0;
  logic [NUM_PORTS-1:0] ing_trk_accept_valid;
  line_t ing_trk_line_c1;
  logic trk_ing_free_valid;
  logic [INDEX_W-1:0] trk_ing_free_index;
  retire_event_t [1:0] trk_ing_retire;
  decision_t cls_trk_decision_c5;
  logic rcf_trk_active_bank;
  logic rcf_trk_shadow_locked;
  logic rcf_trk_commit;
  logic [NUM_PARTITIONS-1:0] rcf_trk_shrink;
  logic [NUM_BANKS-1:0][INDEX_W:0] trk_rcf_inflight_count;
  logic [NUM_SLICES-1:0] sp_trk_ready;
  logic mm_trk_ready;
  logic trk_dbuf_read_valid_c6;
  logic [INDEX_W-1:0] trk_dbuf_read_index_c6;
  logic [NUM_SLICES-1:0] trk_sp_pick_valid_c7;
  logic trk_mm_pick_valid_c7;
  pick_t trk_all_pick_c7;
  index_event_t [NUM_SLICES-1:0] sp_trk_ack;
  index_event_t [NUM_SLICES-1:0] sp_trk_nack;
  logic mm_trk_b_valid;
  logic [INDEX_W-1:0] mm_trk_b_index;
  axi_resp_e mm_trk_b_resp;
  part_event_t [NUM_SLICES-1:0] trk_cls_nack_credit;
  credit_event_t trk_cls_redirect_credit;
  part_event_t [NUM_SLICES-1:0] trk_rgs_stash;
  part_event_t [NUM_SLICES-1:0] trk_rgs_nack_fallback;
  part_event_t trk_rgs_redirect_fallback;
  err_event_t trk_evt_mem;
  logic [NUM_ENTRIES-1:0] trk_rgt_pending;
  logic [NUM_ENTRIES-1:0] trk_rgt_retire;
  logic [NUM_ENTRIES-1:0][LINE_ADDR_W-1:0] trk_rgt_line_addr;

  bss_write_tracker u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ing_trk_take_valid_c0    (ing_trk_take_valid_c0),
      .ing_trk_accept_valid     (ing_trk_accept_valid),
      .ing_trk_line_c1          (ing_trk_line_c1),
      .trk_ing_free_valid       (trk_ing_free_valid),
      .trk_ing_free_index       (trk_ing_free_index),
      .trk_ing_retire           (trk_ing_retire),
      .cls_trk_decision_c5      (cls_trk_decision_c5),
      .rcf_trk_active_bank      (rcf_trk_active_bank),
      .rcf_trk_shadow_locked    (rcf_trk_shadow_locked),
      .rcf_trk_commit           (rcf_trk_commit),
      .rcf_trk_shrink           (rcf_trk_shrink),
      .trk_rcf_inflight_count   (trk_rcf_inflight_count),
      .sp_trk_ready             (sp_trk_ready),
      .mm_trk_ready             (mm_trk_ready),
      .trk_dbuf_read_valid_c6   (trk_dbuf_read_valid_c6),
      .trk_dbuf_read_index_c6   (trk_dbuf_read_index_c6),
      .trk_sp_pick_valid_c7     (trk_sp_pick_valid_c7),
      .trk_mm_pick_valid_c7     (trk_mm_pick_valid_c7),
      .trk_all_pick_c7          (trk_all_pick_c7),
      .sp_trk_ack               (sp_trk_ack),
      .sp_trk_nack              (sp_trk_nack),
      .mm_trk_b_valid           (mm_trk_b_valid),
      .mm_trk_b_index           (mm_trk_b_index),
      .mm_trk_b_resp            (mm_trk_b_resp),
      .trk_cls_nack_credit      (trk_cls_nack_credit),
      .trk_cls_redirect_credit  (trk_cls_redirect_credit),
      .trk_rgs_stash            (trk_rgs_stash),
      .trk_rgs_nack_fallback    (trk_rgs_nack_fallback),
      .trk_rgs_redirect_fallback(trk_rgs_redirect_fallback),
      .trk_evt_mem              (trk_evt_mem),
      .trk_rgt_pending          (trk_rgt_pending),
      .trk_rgt_retire           (trk_rgt_retire),
      .trk_rgt_line_addr        (trk_rgt_line_addr)
  );

  // CLOCK, RESET AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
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
      // A broken tracker fails every later check, and printing them all
      // takes longer than the run itself.
      if (failed >= MaxFailures) begin
        $display("%0d passed, %0d failed", passed, failed);
        $fatal(1, "stopped after %0d failures", failed);
      end
    end
  endfunction

  // MODEL STATE
  typedef struct {
    int index;
    int port;
    int awid;
    logic [LINE_ADDR_W-1:0] line_addr;
    bit epoch;
    int record;
    int rid;
    int awprot;
    int awcache;
    longint accept_cycle;
    longint take_cycle;
    longint decide_cycle;
    bit stash;
    int slice;
    int partition;
    int way_mask;
    bit nacked;
    bit redirected;
    int id_pred;
    int line_pred;
    bit outstanding;
    int pick_channel;
    longint pick_cycle;
    bit landed;
    longint land_cycle;
    int land_channel;
    axi_resp_e resp;
    bit reported;
    int trigger_slice;  // slice whose head is ACKed in this line's C1 cycle, -1 for none
  } line_rec_t;

  typedef struct {
    int serial;
    longint due;
    bit restart;
  } request_t;

  typedef struct {
    int awid;
    logic [LINE_ADDR_W-1:0] line_addr;
    bit stash;
    int slice;
    int partition;
    bit ack_trigger;  // ACK the head of ack_slice in this line's C1 cycle
    int ack_slice;
    int port;
  } script_t;

  typedef struct {
    longint at;
    bit [NUM_PARTITIONS-1:0] shrink;
    longint unlock;  // first unlocked cycle, -1 while locked
  } commit_t;

  line_rec_t lines[$];
  int occupant[NUM_ENTRIES];
  int last_by_id[int];
  int last_by_line[logic [LINE_ADDR_W-1:0]];
  int decide_at[longint];
  int c1_serial;
  script_t script[$];
  script_t port_script[NUM_PORTS][$];  // offered whenever the port holds no line
  line_rec_t held_line[NUM_PORTS];
  bit held_valid[NUM_PORTS];
  int held_order[$];  // ports with a held line, oldest first
  int pointer;  // port that goes first when both accept in one cycle
  request_t slice_queue[NUM_SLICES][$];
  request_t mem_queue[$];
  bit window[NUM_SLICES];
  bit pause[NUM_SLICES];
  bit restart_owed[NUM_SLICES];
  longint last_nack[NUM_SLICES];
  longint nack_log[NUM_SLICES][$];  // cycles of NACK events
  logic [NUM_SLICES-1:0] frozen;
  bit force_not_ready[NUM_SLICES];
  bit force_nack[NUM_SLICES];
  longint forced_ack_cycle[NUM_SLICES];
  bit mem_frozen;
  commit_t commits[$];
  bit commit_request;
  bit commit_flip_pending;
  bit unlock_pending;
  bit [NUM_PARTITIONS-1:0] commit_shrink_request;
  int expected_count[NUM_BANKS];
  int final_now[NUM_BANKS];  // paths made final in this cycle
  int final_last[NUM_BANKS];  // and in the last one, still counted
  part_event_t [NUM_SLICES-1:0] expect_stash;
  part_event_t [NUM_SLICES-1:0] expect_nack;
  err_event_t expect_mem_error;
  credit_event_t redirects_seen[$];
  longint redirect_cycles[$];
  longint mem_release_cycle;
  int mem_release_offset;  // memory answers this many cycles after a commit, -1 for never
  int nack_at_commit[NUM_SLICES];  // cycles from a commit to a forced NACK, -1 for none
  longint nack_due[NUM_SLICES];
  int slice_outstanding[NUM_SLICES];
  int mem_outstanding;
  int slice_peak[NUM_SLICES];
  int mem_peak;
  bit previous_locked;
  bit dbuf_seen;
  int dbuf_index;
  longint last_progress;
  int in_flight;

  // Knobs
  bit traffic_on;
  int take_percent;
  int stash_percent;
  int slice_span;
  int id_span;
  int line_span;
  int partition_span;
  int nack_percent;
  int ready_percent;
  int mem_ready_percent;
  int slice_latency_max;
  int mem_latency_min;
  int mem_latency_max;
  int error_percent;
  int commit_percent;
  int shrink_percent;
  int dual_percent;  // per port and cycle, offered whatever the tracker holds

  // Coverage of the cases the directed phases aim at
  int cover_cross_channel;
  int cover_same_channel;
  int cover_nack;
  int cover_redirect;
  int cover_full;
  int cover_reuse;
  int cover_commit;
  int cover_shrink_redirect;
  int cover_drain_redirect;
  int cover_recheck_parked;
  int cover_pick_release;
  int cover_nack_drain;
  int cover_old_below;  // cycles with only old heads below the pointer beside a new head above it
  int cover_two_accepts;
  int cover_held_entry;
  int cover_port_retire[NUM_PORTS];
  int cover_port_mem_error[NUM_PORTS];
  longint redirect_log[$];  // cycles of applied redirects
  int reuse_index;
  int unpark_wait[NUM_ENTRIES];  // unpark choices of other entries while ready
  int unpark_wait_peak;

  function automatic bit old_in_commit(input int serial, output int commit_slot);
    commit_slot = -1;
    foreach (commits[k]) begin
      if (commits[k].at >= lines[serial].accept_cycle) begin
        commit_slot = k;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit locked_in(input int commit_slot, input longint at);
    return at > commits[commit_slot].at
        && (commits[commit_slot].unlock < 0 || at < commits[commit_slot].unlock);
  endfunction

  // An old-epoch stash is drained from cycle at on when its slice had a NACK
  // event at least three cycles earlier in the same lock, after the commit
  // pulse cycle.
  function automatic bit drained_at(input int serial, input longint at);
    int slot;
    if (!old_in_commit(serial, slot) || !locked_in(slot, at - 1)) begin
      return 1'b0;
    end
    foreach (nack_log[lines[serial].slice][k]) begin
      longint nacked;
      nacked = nack_log[lines[serial].slice][k];
      if (nacked >= commits[slot].at + 2 && locked_in(slot, nacked) && nacked + 3 <= at) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A stash may be redirected in cycle at - 1 when its partition shrank, when
  // its slice drained, or when an ordered predecessor that had not landed by
  // then was bound for another channel.
  function automatic bit redirect_legal(input int serial, input longint at);
    int slot;
    if (old_in_commit(
            serial, slot
        ) && locked_in(
            slot, at - 1
        ) && commits[slot].shrink[lines[serial].partition]) begin
      return 1'b1;
    end
    if (drained_at(serial, at + 1)) begin
      return 1'b1;
    end
    for (int kind = 0; kind < 2; kind++) begin
      int pred;
      pred = (kind == 0) ? lines[serial].id_pred : lines[serial].line_pred;
      if (pred >= 0 && (!lines[pred].landed || lines[pred].land_cycle >= at - 1)
          && !(lines[pred].stash && !lines[pred].nacked && !lines[pred].redirected
               && lines[pred].slice == lines[serial].slice)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // LANDING CHECKS
  // Ordered lines land in acceptance order. A predecessor on the same channel
  // sent its final request first, and one on another channel landed before
  // the later line's final request was sent.
  function automatic void land(input int serial, input int channel, input axi_resp_e resp);
    check(lines[serial].outstanding && lines[serial].pick_channel == channel, $sformatf(
          "line %0d lands on channel %0d without a request there", serial, channel));
    check(!lines[serial].landed, $sformatf("line %0d lands twice", serial));
    for (int kind = 0; kind < 2; kind++) begin
      int pred;
      pred = (kind == 0) ? lines[serial].id_pred : lines[serial].line_pred;
      if (pred >= 0) begin
        check(lines[pred].landed && lines[pred].land_cycle < cycle, $sformatf(
              "line %0d lands before its predecessor %0d", serial, pred));
        if (lines[pred].landed) begin
          if (lines[pred].land_channel == channel) begin
            cover_same_channel++;
            check(lines[pred].pick_cycle < lines[serial].pick_cycle, $sformatf(
                  "line %0d was sent before its predecessor %0d on one channel", serial, pred));
          end else begin
            int slot;
            cover_cross_channel++;
            check(lines[pred].land_cycle < lines[serial].pick_cycle, $sformatf(
                  "line %0d was sent before its predecessor %0d landed", serial, pred));
            if (channel != MEM_CHANNEL && old_in_commit(
                    serial, slot
                ) && locked_in(
                    slot, lines[pred].land_cycle
                )) begin
              longint start;
              start = (commits[slot].at > lines[serial].decide_cycle) ? commits[slot].at
                  : lines[serial].decide_cycle;
              check(lines[pred].land_cycle <= start + DrainSlack, $sformatf(
                    "old-epoch stash %0d waited for predecessor %0d while the old bank was locked",
                    serial,
                    pred
                    ));
            end
          end
        end
      end
    end
    lines[serial].landed = 1'b1;
    lines[serial].outstanding = 1'b0;
    lines[serial].land_cycle = cycle;
    lines[serial].land_channel = channel;
    lines[serial].resp = resp;
    if (channel != MEM_CHANNEL) begin
      final_now[lines[serial].epoch]++;
    end
    in_flight--;
    last_progress = cycle;
  endfunction

  function automatic bit same_event(input part_event_t seen, input part_event_t expected);
    return seen.valid == expected.valid && (!seen.valid || seen.partition == expected.partition);
  endfunction

  // OBSERVE REGISTERED OUTPUTS
  task automatic observe();
    // In-flight counts, which drop two cycles after a path is final
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      expected_count[bank] -= final_last[bank];
      final_last[bank] = final_now[bank];
      final_now[bank]  = 0;
      check(int'(trk_rcf_inflight_count[bank]) == expected_count[bank], $sformatf(
            "bank %0d in-flight count %0d, expected %0d",
            bank,
            trk_rcf_inflight_count[bank],
            expected_count[bank]
            ));
    end

    // Counter, credit and error events
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      check(
          same_event(trk_rgs_stash[slice], expect_stash[slice]), $sformatf(
          "slice %0d stash event %p, expected %p", slice, trk_rgs_stash[slice], expect_stash[slice]
          ));
      check(same_event(trk_cls_nack_credit[slice], expect_nack[slice]) && same_event(
            trk_rgs_nack_fallback[slice], expect_nack[slice]), $sformatf(
            "slice %0d NACK credit or fallback event is wrong", slice));
    end
    check(
        trk_evt_mem.valid == expect_mem_error.valid &&
          (!expect_mem_error.valid || trk_evt_mem == expect_mem_error),
        $sformatf("memory error event %p, expected %p", trk_evt_mem, expect_mem_error));

    // Redirects come while locked, with a matching fallback event
    check(
        trk_cls_redirect_credit.valid == trk_rgs_redirect_fallback.valid &&
          (!trk_cls_redirect_credit.valid ||
           trk_cls_redirect_credit.partition == trk_rgs_redirect_fallback.partition),
        "redirect credit and fallback events disagree");
    if (trk_cls_redirect_credit.valid) begin
      check(previous_locked, "redirect while the old bank was not locked");
      redirects_seen.push_back(trk_cls_redirect_credit);
      redirect_cycles.push_back(cycle);
    end

    // Retire reports
    for (int slot = 0; slot < 2; slot++) begin
      if (trk_ing_retire[slot].valid) begin
        bit found;
        found = 1'b0;
        for (int index = 0; index < NUM_ENTRIES && !found; index++) begin
          int serial;
          serial = occupant[index];
          if (serial >= 0 && lines[serial].landed && !lines[serial].reported
              && lines[serial].port == int'(trk_ing_retire[slot].port)
              && lines[serial].record == int'(trk_ing_retire[slot].record)
              && lines[serial].resp == trk_ing_retire[slot].resp) begin
            lines[serial].reported = 1'b1;
            found = 1'b1;
            cover_port_retire[lines[serial].port]++;
          end
        end
        check(found, $sformatf("retire report %p matches no landed line", trk_ing_retire[slot]));
      end
    end

    // Read gate view
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      int serial;
      bit pending;
      bit retire;
      serial  = occupant[index];
      pending = serial >= 0 && !lines[serial].landed && lines[serial].take_cycle + 2 <= cycle;
      retire  = serial >= 0 && lines[serial].landed && lines[serial].land_cycle == cycle - 1;
      check(trk_rgt_pending[index] == pending && trk_rgt_retire[index] == retire, $sformatf(
            "entry %0d pending %0b retire %0b, expected %0b %0b",
            index,
            trk_rgt_pending[index],
            trk_rgt_retire[index],
            pending,
            retire
            ));
      if (pending) begin
        check(trk_rgt_line_addr[index] == lines[serial].line_addr, $sformatf(
              "entry %0d line address is wrong", index));
      end
    end

    // Picks delivered in this cycle
    check($onehot0({trk_sp_pick_valid_c7, trk_mm_pick_valid_c7}), "two picks in one cycle");
    if (|trk_sp_pick_valid_c7 || trk_mm_pick_valid_c7) begin
      int serial;
      int channel;
      channel = MEM_CHANNEL;
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (trk_sp_pick_valid_c7[slice]) begin
          channel = slice;
        end
      end
      check(dbuf_seen && dbuf_index == int'(trk_all_pick_c7.tag),
            "pick without the matching data buffer read");
      serial = occupant[trk_all_pick_c7.tag];
      check(serial >= 0, "pick of an empty entry");
      if (serial >= 0) begin
        check(!lines[serial].landed && !lines[serial].outstanding, $sformatf(
              "line %0d picked while landed or outstanding", serial));
        check(
            trk_all_pick_c7.line_addr == lines[serial].line_addr &&
              int'(trk_all_pick_c7.awprot) == lines[serial].awprot &&
              int'(trk_all_pick_c7.awcache) == lines[serial].awcache,
            $sformatf("pick payload of line %0d is wrong", serial));
        if (channel != MEM_CHANNEL) begin
          int slot;
          check(
              lines[serial].stash && !lines[serial].nacked && !lines[serial].redirected &&
                lines[serial].slice == channel,
              $sformatf("line %0d picked for slice %0d", serial, channel));
          check(
              int'(trk_all_pick_c7.partition) == lines[serial].partition &&
                int'(trk_all_pick_c7.way_mask) == lines[serial].way_mask,
              $sformatf("slice pick payload of line %0d is wrong", serial));
          if (old_in_commit(
                  serial, slot
              ) && locked_in(
                  slot, cycle - 1
              ) && commits[slot].shrink[lines[serial].partition]) begin
            check(1'b0, $sformatf("line %0d of a shrunk partition picked for a slice", serial));
          end
          check(!drained_at(serial, cycle), $sformatf(
                "old-epoch line %0d picked for slice %0d after its NACK drain", serial, channel));
          slice_outstanding[channel]++;
          if (restart_owed[channel] && !pause[channel]) begin
            restart_owed[channel] = 1'b0;
            slice_queue[channel].push_back('{serial, cycle + $urandom_range(1, slice_latency_max),
                                           1'b1});
          end else begin
            slice_queue[channel].push_back('{serial, cycle + $urandom_range(1, slice_latency_max),
                                           1'b0});
          end
        end else begin
          if (lines[serial].stash && !lines[serial].nacked && !lines[serial].redirected) begin
            int first;
            int legal;
            first = -1;
            legal = -1;
            foreach (redirects_seen[k]) begin
              if (int'(redirects_seen[k].slice) == lines[serial].slice
                  && int'(redirects_seen[k].partition) == lines[serial].partition) begin
                if (first < 0) first = k;
                if (redirect_legal(serial, redirect_cycles[k])) legal = k;
              end
            end
            check(first >= 0, $sformatf("stash line %0d sent to memory without a redirect", serial
                  ));
            check(first < 0 || legal >= 0, $sformatf(
                  "stash line %0d redirected while no predecessor was bound elsewhere", serial));
            if (first >= 0) begin
              if (legal < 0) legal = first;
              redirects_seen.delete(legal);
              redirect_cycles.delete(legal);
            end
            lines[serial].redirected = 1'b1;
            cover_redirect++;
          end
          mem_outstanding++;
          mem_queue.push_back('{serial, cycle + $urandom_range(mem_latency_min, mem_latency_max),
                              1'b0});
          final_now[lines[serial].epoch]++;
        end
        lines[serial].outstanding  = 1'b1;
        lines[serial].pick_channel = channel;
        lines[serial].pick_cycle   = cycle;
      end
    end else begin
      check(!dbuf_seen, "data buffer read without a pick");
    end

    // Outstanding limits
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      check(slice_outstanding[slice] <= SLICE_OUTSTANDING, $sformatf(
            "slice %0d has %0d requests outstanding", slice, slice_outstanding[slice]));
      if (slice_outstanding[slice] > slice_peak[slice])
        slice_peak[slice] = slice_outstanding[slice];
    end
    check(mem_outstanding <= MEM_OUTSTANDING, $sformatf(
          "memory has %0d writes outstanding", mem_outstanding));
    if (mem_outstanding > mem_peak) mem_peak = mem_outstanding;
  endtask

  // RESPONDERS
  task automatic respond();
    sp_trk_ack = '0;
    sp_trk_nack = '0;
    expect_stash = '0;
    expect_nack = '0;
    expect_mem_error = '0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      bit forced;
      forced = forced_ack_cycle[slice] == cycle;
      if (nack_due[slice] == cycle) begin
        force_nack[slice] = 1'b1;
      end
      if (slice_queue[slice].size() > 0
          && ((!frozen[slice] && slice_queue[slice][0].due <= cycle) || forced || force_nack[slice]))
      begin
        request_t request;
        int serial;
        bit nack;
        request = slice_queue[slice].pop_front();
        serial  = request.serial;
        slice_outstanding[slice]--;
        if (request.restart) begin
          window[slice] = 1'b0;
        end
        nack = !forced &&
            (window[slice] || force_nack[slice] || ($urandom_range(0, 99) < nack_percent));
        force_nack[slice] = 1'b0;
        if (nack) begin
          window[slice] = 1'b1;
          sp_trk_nack[slice] = '{1'b1, INDEX_W'(lines[serial].index)};
          expect_nack[slice] = '{1'b1, PARTITION_W'(lines[serial].partition)};
          lines[serial].nacked = 1'b1;
          lines[serial].outstanding = 1'b0;
          pause[slice] = 1'b1;
          restart_owed[slice] = 1'b1;
          last_nack[slice] = cycle;
          nack_log[slice].push_back(cycle);
          cover_nack++;
        end else begin
          sp_trk_ack[slice]   = '{1'b1, INDEX_W'(lines[serial].index)};
          expect_stash[slice] = '{1'b1, PARTITION_W'(lines[serial].partition)};
          land(serial, slice, RESP_OKAY);
        end
      end
      if (pause[slice] && slice_queue[slice].size() == 0 && cycle >= last_nack[slice] + 2) begin
        pause[slice] = 1'b0;
      end
      sp_trk_ready[slice] = !pause[slice] && !force_not_ready[slice] &&
          ($urandom_range(0, 99) < ready_percent);
    end

    mm_trk_b_valid = 1'b0;
    mm_trk_b_index = '0;
    mm_trk_b_resp  = RESP_OKAY;
    if (cycle == mem_release_cycle) begin
      mem_frozen = 1'b0;
    end
    if (!mem_frozen && mem_queue.size() > 0 && mem_queue[0].due <= cycle) begin
      request_t  request;
      axi_resp_e resp;
      request = mem_queue.pop_front();
      mem_outstanding--;
      resp = RESP_OKAY;
      if ($urandom_range(0, 99) < error_percent) begin
        resp = $urandom_range(0, 1) ? RESP_SLVERR : RESP_DECERR;
      end
      mm_trk_b_valid = 1'b1;
      mm_trk_b_index = INDEX_W'(lines[request.serial].index);
      mm_trk_b_resp  = resp;
      if (resp != RESP_OKAY) begin
        expect_mem_error = '{
            1'b1,
            ERR_MEM_WRITE,
            PORT_W'(lines[request.serial].port),
            16'(lines[request.serial].rid),
            lines[request.serial].line_addr,
            '0,
            1'b0,
            '0,
            1'b0
        };
        cover_port_mem_error[lines[request.serial].port]++;
      end
      land(request.serial, MEM_CHANNEL, resp);
    end
    mm_trk_ready = $urandom_range(0, 99) < mem_ready_percent;
  endtask

  // RECONFIGURATION
  task automatic reconfigure();
    rcf_trk_commit = 1'b0;
    if (unlock_pending) begin
      unlock_pending = 1'b0;
      rcf_trk_shadow_locked = 1'b0;
      rcf_trk_shrink = '0;
      commits[$].unlock = cycle;
    end
    if (commit_flip_pending) begin
      commit_flip_pending = 1'b0;
      rcf_trk_active_bank = !rcf_trk_active_bank;
      rcf_trk_shadow_locked = 1'b1;
      rcf_trk_commit = 1'b1;
      rcf_trk_shrink = commits[$].shrink;
      if (mem_release_offset >= 0) begin
        mem_release_cycle = cycle + mem_release_offset;
      end
      foreach (nack_at_commit[slice]) begin
        if (nack_at_commit[slice] >= 0) begin
          nack_due[slice] = cycle + nack_at_commit[slice];
          nack_at_commit[slice] = -1;
        end
      end
    end else if (rcf_trk_shadow_locked && trk_rcf_inflight_count[!rcf_trk_active_bank] == 0) begin
      unlock_pending = 1'b1;
    end
  endtask

  task automatic maybe_commit();
    if (!rcf_trk_shadow_locked && !commit_flip_pending && !unlock_pending
        && (commit_request || ($urandom_range(
            0, 999
        ) < commit_percent))) begin
      bit [NUM_PARTITIONS-1:0] shrink;
      shrink = commit_shrink_request;
      if (!commit_request) begin
        for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
          shrink[partition] = $urandom_range(0, 99) < shrink_percent;
        end
      end
      commits.push_back('{cycle, shrink, -1});
      commit_request = 1'b0;
      commit_flip_pending = 1'b1;
      cover_commit++;
    end
  endtask

  // INGRESS AND CLASSIFY
  task automatic drive_ingress();
    int serial;
    ing_trk_line_c1 = '0;
    if (c1_serial >= 0) begin
      serial = c1_serial;
      ing_trk_line_c1.valid = 1'b1;
      ing_trk_line_c1.index = INDEX_W'(lines[serial].index);
      ing_trk_line_c1.port = PORT_W'(lines[serial].port);
      ing_trk_line_c1.record = RECORD_W'(lines[serial].record);
      ing_trk_line_c1.epoch = lines[serial].epoch;
      ing_trk_line_c1.line_addr = lines[serial].line_addr;
      ing_trk_line_c1.awid = AXI_ID_W'(lines[serial].awid);
      ing_trk_line_c1.user.rid = RID_W'(lines[serial].rid);
      ing_trk_line_c1.awprot = AXI_PROT_W'(lines[serial].awprot);
      ing_trk_line_c1.awcache = AXI_CACHE_W'(lines[serial].awcache);
    end
    c1_serial = -1;

    // C5 decision, kept to the classify contract for shrunk partitions
    cls_trk_decision_c5 = '0;
    if (decide_at.exists(cycle)) begin
      int slot;
      serial = decide_at[cycle];
      decide_at.delete(cycle);
      if (lines[serial].stash && old_in_commit(
              serial, slot
          ) && cycle >= commits[slot].at + 2 && commits[slot].shrink[lines[serial].partition] &&
              locked_in(
              slot, cycle - 1
          )) begin
        lines[serial].stash = 1'b0;
      end
      lines[serial].decide_cycle = cycle;
      cls_trk_decision_c5.valid = 1'b1;
      cls_trk_decision_c5.index = INDEX_W'(lines[serial].index);
      cls_trk_decision_c5.epoch = lines[serial].epoch;
      cls_trk_decision_c5.stash = lines[serial].stash;
      cls_trk_decision_c5.slice = SLICE_W'(lines[serial].slice);
      cls_trk_decision_c5.partition = PARTITION_W'(lines[serial].partition);
      cls_trk_decision_c5.way_mask = WAY_W'(lines[serial].way_mask);
    end

    // Acceptance. A port offers only while it holds no line. Lines of the
    // plain script and of one-port traffic are offered only when they can
    // enter at once, as with one port in use.
    ing_trk_take_valid_c0 = 1'b0;
    ing_trk_accept_valid  = '0;
    begin
      int candidates[$];
      int accepted  [$];
      bit dual;
      dual = dual_percent > 0 || held_order.size() > 0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        dual |= port_script[port].size() > 0;
      end
      foreach (held_order[k]) candidates.push_back(held_order[k]);
      if (dual) begin
        for (int offset = 0; offset < NUM_PORTS; offset++) begin
          int port;
          port = (pointer + offset) % NUM_PORTS;
          if (!held_valid[port] && port_script[port].size() > 0) begin
            held_line[port] = new_line(port, 1'b1, port_script[port].pop_front());
            accepted.push_back(port);
          end else if (!held_valid[port] && traffic_on && $urandom_range(
                  0, 99
              ) < dual_percent) begin
            held_line[port] = new_line(port, 1'b0, item(0, 0, 1'b0, 0, 0));
            accepted.push_back(port);
          end
        end
      end else if (trk_ing_free_valid && (script.size() > 0 || (traffic_on && $urandom_range(
              0, 99
          ) < take_percent))) begin
        if (script.size() > 0) begin
          script_t first;
          first = script.pop_front();
          held_line[first.port] = new_line(first.port, 1'b1, first);
          accepted.push_back(first.port);
        end else begin
          held_line[0] = new_line(0, 1'b0, item(0, 0, 1'b0, 0, 0));
          accepted.push_back(0);
        end
      end
      foreach (accepted[k]) begin
        ing_trk_accept_valid[accepted[k]] = 1'b1;
        expected_count[held_line[accepted[k]].epoch]++;
        candidates.push_back(accepted[k]);
      end
      if (accepted.size() == NUM_PORTS) begin
        pointer = (pointer + 1) % NUM_PORTS;
        cover_two_accepts++;
      end

      // C0 entry of the first candidate, and the rest wait
      if (candidates.size() > 0 && trk_ing_free_valid) begin
        int port;
        port = candidates.pop_front();
        if (held_valid[port]) begin
          held_valid[port] = 1'b0;
          void'(held_order.pop_front());
          cover_held_entry++;
        end
        take(held_line[port]);
      end
      foreach (candidates[k]) begin
        if (!held_valid[candidates[k]]) begin
          held_valid[candidates[k]] = 1'b1;
          held_order.push_back(candidates[k]);
        end
      end
    end
  endtask

  // A new line in the active bank of its acceptance cycle, from a script
  // item or at random
  function automatic line_rec_t new_line(input int port, input bit scripted, input script_t entry);
    line_rec_t line;
    line = '{default: 0, resp: RESP_OKAY};
    line.port = port;
    line.epoch = rcf_trk_active_bank;
    line.accept_cycle = cycle;
    line.record = $urandom_range(0, NUM_RECORDS - 1);
    line.rid = $urandom_range(0, 65535);
    line.awprot = $urandom_range(0, 7);
    line.awcache = $urandom_range(0, 15);
    line.way_mask = $urandom_range(1, 65535);
    line.id_pred = -1;
    line.line_pred = -1;
    line.trigger_slice = -1;
    if (scripted) begin
      line.awid = entry.awid;
      line.line_addr = entry.line_addr;
      line.stash = entry.stash;
      line.slice = entry.slice;
      line.partition = entry.partition;
      if (entry.ack_trigger) begin
        line.trigger_slice = entry.ack_slice;
      end
    end else begin
      line.awid = $urandom_range(0, id_span - 1);
      line.line_addr = LINE_ADDR_W'(64'h100 + $urandom_range(0, line_span - 1));
      line.stash = $urandom_range(0, 99) < stash_percent;
      line.slice = $urandom_range(0, slice_span - 1);
      line.partition = $urandom_range(0, partition_span - 1);
    end
    return line;
  endfunction

  // C0 entry at the offered free index. Lines enter in acceptance order, and
  // an AXI ID orders lines of its own port only.
  task automatic take(input line_rec_t line);
    int index;
    int serial;
    int id_key;
    index = int'(trk_ing_free_index);
    // A report names only the port, record and response, so an earlier
    // report may have been matched to another landed line with the same
    // triple. That line takes over as unreported, and the final check still
    // finds a report that never came.
    if (occupant[index] >= 0 && lines[occupant[index]].landed
        && !lines[occupant[index]].reported) begin
      int previous;
      previous = occupant[index];
      foreach (occupant[other]) begin
        int other_serial;
        other_serial = occupant[other];
        if (!lines[previous].reported && other != index && other_serial >= 0
            && lines[other_serial].reported && lines[other_serial].port == lines[previous].port
            && lines[other_serial].record == lines[previous].record
            && lines[other_serial].resp == lines[previous].resp) begin
          lines[other_serial].reported = 1'b0;
          lines[previous].reported = 1'b1;
        end
      end
    end
    check(occupant[index] < 0 || (lines[occupant[index]].landed && lines[occupant[index]].reported),
          $sformatf("free index %0d still holds an unreported line", index));
    line.index = index;
    line.take_cycle = cycle;
    if (line.trigger_slice >= 0) begin
      forced_ack_cycle[line.trigger_slice] = cycle + 1;
    end
    id_key = line.port * 256 + line.awid;
    if (last_by_id.exists(id_key)) begin
      line.id_pred = last_by_id[id_key];
    end
    if (last_by_line.exists(line.line_addr)) begin
      line.line_pred = last_by_line[line.line_addr];
    end
    if (occupant[index] >= 0 && reuse_index == index) begin
      cover_reuse++;
    end
    lines.push_back(line);
    serial = lines.size() - 1;
    last_by_id[id_key] = serial;
    last_by_line[line.line_addr] = serial;
    occupant[index] = serial;
    c1_serial = serial;
    decide_at[cycle+5] = serial;
    ing_trk_take_valid_c0 = 1'b1;
    in_flight++;
    last_progress = cycle;
  endtask

  // CYCLE LOOP
  // Every input is set just after the falling edge and every registered
  // output is read there, so one pass models one cycle of the unit.
  always @(posedge clk) begin
    if (rst_n) begin
      dbuf_seen  <= trk_dbuf_read_valid_c6;
      dbuf_index <= int'(trk_dbuf_read_index_c6);
    end
  end

  always @(posedge clk) begin
    if (rst_n && u_dut.redirect_valid) begin
      redirect_log.push_back(cycle);
    end
  end

  // Redirects chosen a cycle ahead and then dropped, counted for coverage only
  always @(posedge clk) begin
    if (rst_n && u_dut.u_redirect.redirect_chosen_q && !u_dut.redirect_valid) begin
      cover_recheck_parked++;
    end
  end

  // Old-epoch heads eligible only below the round-robin pointer while a
  // new-epoch head above it is eligible, counted for coverage only
  always @(posedge clk) begin
    if (rst_n && |u_dut.u_egress_sched.eligible_old
        && !(|(u_dut.u_egress_sched.eligible_old & u_dut.u_egress_sched.pick_above_q))
        && |(u_dut.u_egress_sched.eligible & ~u_dut.u_egress_sched.eligible_old
             & u_dut.u_egress_sched.pick_above_q)) begin
      cover_old_below++;
    end
  end

  // Unpark wait of every ready entry, in choices that are applied or dropped
  always @(posedge clk) begin
    if (rst_n) begin
      for (int index = 0; index < NUM_ENTRIES; index++) begin
        if (!u_dut.u_redirect.unpark_candidates[index] || u_dut.unpark_vector[index]) begin
          unpark_wait[index] <= 0;
        end else if (u_dut.u_redirect.unpark_chosen_q && !u_dut.u_redirect.unpark_stop) begin
          unpark_wait[index] <= unpark_wait[index] + 1;
          if (unpark_wait[index] + 1 > unpark_wait_peak) unpark_wait_peak <= unpark_wait[index] + 1;
        end
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      observe();
      reconfigure();
      previous_locked = rcf_trk_shadow_locked;
      respond();
      drive_ingress();
      maybe_commit();
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        check(expected_count[bank] >= 0, "negative in-flight count in the model");
      end
      if (in_flight > 0 && cycle - last_progress > StallLimit && mem_frozen == 1'b0
          && frozen == '0) begin
        $fatal(1, "cycle %0d: no line landed for %0d cycles with %0d in flight", cycle, StallLimit,
               in_flight);
      end
    end
  end

  // PHASES
  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  // COMMIT AND WAIT
  task automatic commit_and_wait();
    int commits_before;
    commit_request = 1'b1;
    commits_before = commits.size();
    while (commits.size() == commits_before) wait_cycles(1);
  endtask

  task automatic drain(input string phase);
    longint start;
    bit busy;
    traffic_on = 1'b0;
    start = cycle;
    do begin
      wait_cycles(1);
      busy = script.size() > 0 || in_flight > 0 || held_order.size() > 0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        busy |= port_script[port].size() > 0;
      end
      foreach (occupant[index]) begin
        if (occupant[index] >= 0 && !lines[occupant[index]].reported) begin
          busy = 1'b1;
        end
      end
      busy |= rcf_trk_shadow_locked || commit_flip_pending;
    end while (busy && cycle - start < 20000);
    check(!busy, $sformatf("%s: tracker did not drain", phase));
    check(redirects_seen.size() == 0, $sformatf("%s: redirects without a memory write", phase));
  endtask

  task automatic set_defaults();
    take_percent = 70;
    stash_percent = 70;
    slice_span = NUM_SLICES;
    id_span = 32;
    line_span = 64;
    partition_span = NUM_PARTITIONS;
    nack_percent = 3;
    ready_percent = 90;
    mem_ready_percent = 90;
    slice_latency_max = 24;
    mem_latency_min = 20;
    mem_latency_max = 60;
    error_percent = 5;
    commit_percent = 0;
    shrink_percent = 20;
    dual_percent = 0;
    mem_release_offset = -1;
  endtask

  function automatic script_t item(input int awid, input int line, input bit stash, input int slice,
                                   input int partition);
    return '{awid, LINE_ADDR_W'(line), stash, slice, partition, 1'b0, 0, 0};
  endfunction

  function automatic script_t port_item(input int port, input int awid, input int line,
                                        input bit stash, input int slice, input int partition);
    return '{awid, LINE_ADDR_W'(line), stash, slice, partition, 1'b0, 0, port};
  endfunction

  function automatic int serial_on_port(input int port, input int awid, input int line);
    for (int serial = lines.size() - 1; serial >= 0; serial--) begin
      if (lines[serial].port == port && lines[serial].awid == awid
          && lines[serial].line_addr == LINE_ADDR_W'(line)) begin
        return serial;
      end
    end
    return -1;
  endfunction

  function automatic int serial_of(input int awid, input int line);
    for (int serial = lines.size() - 1; serial >= 0; serial--) begin
      if (lines[serial].awid == awid && lines[serial].line_addr == LINE_ADDR_W'(line)) begin
        return serial;
      end
    end
    return -1;
  endfunction

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    passed = 0;
    failed = 0;
    c1_serial = -1;
    reuse_index = -1;
    mem_release_cycle = -1;
    traffic_on = 1'b0;
    foreach (occupant[index]) occupant[index] = -1;
    foreach (forced_ack_cycle[slice]) forced_ack_cycle[slice] = -1;
    foreach (nack_at_commit[slice]) nack_at_commit[slice] = -1;
    foreach (nack_due[slice]) nack_due[slice] = -1;
    set_defaults();
    ing_trk_take_valid_c0 = 1'b0;
    ing_trk_accept_valid = '0;
    pointer = 0;
    foreach (held_valid[port]) held_valid[port] = 1'b0;
    ing_trk_line_c1 = '0;
    cls_trk_decision_c5 = '0;
    rcf_trk_active_bank = 1'b0;
    rcf_trk_shadow_locked = 1'b0;
    rcf_trk_commit = 1'b0;
    rcf_trk_shrink = '0;
    sp_trk_ready = '0;
    mm_trk_ready = 1'b0;
    sp_trk_ack = '0;
    sp_trk_nack = '0;
    mm_trk_b_valid = 1'b0;
    mm_trk_b_index = '0;
    mm_trk_b_resp = RESP_OKAY;
    expect_stash = '0;
    expect_nack = '0;
    expect_mem_error = '0;
    frozen = '0;
    mem_frozen = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Random traffic over every slice
    traffic_on = 1'b1;
    wait_cycles(5000);
    drain("random");

    // Few IDs and lines, so chains cross channels and NACKs hit queued successors
    id_span = 4;
    line_span = 6;
    slice_span = 3;
    stash_percent = 60;
    nack_percent = 10;
    traffic_on = 1'b1;
    wait_cycles(5000);
    drain("chains");
    set_defaults();

    // Dense chains on two slices with many NACKs, so a parked successor
    // turns ready just as its predecessor goes back to parking
    id_span = 2;
    line_span = 3;
    slice_span = 2;
    stash_percent = 80;
    nack_percent = 30;
    slice_latency_max = 4;
    traffic_on = 1'b1;
    wait_cycles(5000);
    drain("dense-chains");
    set_defaults();

    // Commits with shrink and drain under chained traffic
    id_span = 8;
    line_span = 16;
    slice_span = 4;
    partition_span = 4;
    commit_percent = 15;
    shrink_percent = 40;
    nack_percent = 5;
    traffic_on = 1'b1;
    wait_cycles(8000);
    drain("commits");
    set_defaults();

    // Tracker full: nothing answers until every entry is in use
    frozen = '1;
    mem_frozen = 1'b1;
    take_percent = 100;
    traffic_on = 1'b1;
    wait_cycles(400);
    check(in_flight == NUM_ENTRIES && !trk_ing_free_valid, $sformatf(
          "full phase holds %0d lines", in_flight));
    if (in_flight == NUM_ENTRIES) cover_full++;
    traffic_on = 1'b0;
    frozen = '0;
    mem_frozen = 1'b0;
    drain("full");
    set_defaults();

    // NACK with the next write to the same line queued on the same slice:
    // A and B are outstanding on slice 0, C waits behind B, and A is NACKed.
    frozen[0] = 1'b1;
    script.push_back(item(1, 'h500, 1'b1, 0, 3));
    script.push_back(item(2, 'h501, 1'b1, 0, 3));
    wait_cycles(20);
    force_not_ready[0] = 1'b1;
    script.push_back(item(3, 'h501, 1'b1, 0, 3));
    wait_cycles(20);
    force_nack[0] = 1'b1;
    frozen[0] = 1'b0;
    force_not_ready[0] = 1'b0;
    drain("nack-queued");
    begin
      int line_b;
      int line_c;
      line_b = serial_of(2, 'h501);
      line_c = serial_of(3, 'h501);
      check(line_b >= 0 && lines[line_b].land_channel == MEM_CHANNEL && lines[line_b].nacked,
            "nack-queued: B was not NACKed to memory");
      check(line_c >= 0 && lines[line_b].land_cycle < lines[line_c].land_cycle,
            "nack-queued: C landed before B");
    end

    // Predecessor lands in the compare cycle and its index is reused at once
    frozen = '1;
    for (int fill = 0; fill < NUM_ENTRIES - 2; fill++) begin
      script.push_back(item(fill, 'h1000 + fill, 1'b1, 1 + fill % 4, 1));
    end
    script.push_back(item(200, 'h2000, 1'b1, 0, 2));
    wait_cycles(200);
    reuse_index = lines[serial_of(200, 'h2000)].index;
    begin
      script_t follower;
      follower = item(200, 'h2001, 1'b0, 0, 2);
      follower.ack_trigger = 1'b1;
      follower.ack_slice = 0;
      script.push_back(follower);
    end
    script.push_back(item(200, 'h2002, 1'b1, 0, 2));
    wait_cycles(40);
    check(lines[serial_of(200, 'h2002)].index == reuse_index,
          "compare-cycle: the landed predecessor's index was not reused");
    frozen = '0;
    drain("compare-cycle");

    // Drain redirect: B waits behind A on memory when the commit comes
    mem_frozen = 1'b1;
    script.push_back(item(9, 'h600, 1'b0, 0, 5));
    script.push_back(item(9, 'h601, 1'b1, 2, 5));
    wait_cycles(20);
    commit_shrink_request = '0;
    commit_request = 1'b1;
    wait_cycles(20);
    mem_frozen = 1'b0;
    drain("drain-redirect");
    begin
      int line_b;
      line_b = serial_of(9, 'h601);
      check(lines[line_b].redirected && lines[line_b].land_channel == MEM_CHANNEL,
            "drain-redirect: the parked stash was not redirected");
      if (lines[line_b].redirected) cover_drain_redirect++;
    end

    // Shrink redirect: A of the shrunk partition heads the list of slice 3,
    // C (same ID, another partition) waits behind it and B is unrelated. The
    // port is ready again just as A leaves, so C must park, not issue.
    nack_percent = 0;
    force_not_ready[3] = 1'b1;
    script.push_back(item(10, 'h700, 1'b1, 3, 6));
    script.push_back(item(10, 'h702, 1'b1, 3, 7));
    script.push_back(item(11, 'h701, 1'b1, 3, 7));
    wait_cycles(20);
    commit_shrink_request = '0;
    commit_shrink_request[6] = 1'b1;
    commit_and_wait();
    wait_cycles(1);
    force_not_ready[3] = 1'b0;
    ready_percent = 100;
    drain("shrink-redirect");
    begin
      int line_a;
      int line_b;
      int line_c;
      line_a = serial_of(10, 'h700);
      line_b = serial_of(11, 'h701);
      line_c = serial_of(10, 'h702);
      check(lines[line_a].redirected && lines[line_a].land_channel == MEM_CHANNEL,
            "shrink-redirect: the shrunk stash was not redirected");
      check(!lines[line_b].redirected && lines[line_b].land_channel == 3,
            "shrink-redirect: a stash of another partition was redirected");
      check(lines[line_c].land_cycle > lines[line_a].land_cycle,
            "shrink-redirect: the successor landed before the redirected stash");
      if (lines[line_a].redirected) cover_shrink_redirect++;
    end
    set_defaults();

    // Drain of a chain that waits only on its own slice: P0 waits for X on
    // memory and P1 to P5 (the ID of P0) wait behind it for slice 5. X lands
    // in the commit cycle, so P0 unparks and the rest must follow it to
    // slice 5 instead of going to memory.
    nack_percent = 0;
    mem_latency_max = mem_latency_min;
    mem_frozen = 1'b1;
    script.push_back(item(20, 'h800, 1'b0, 0, 8));
    for (int step = 0; step < 6; step++) begin
      script.push_back(item(21, 'h800 + step, 1'b1, 5, 8));
    end
    wait_cycles(mem_latency_min + 40);
    commit_shrink_request = '0;
    commit_request = 1'b1;
    mem_release_offset = 0;
    drain("drain-same-slice");
    mem_release_offset = -1;
    begin
      longint previous;
      previous = -1;
      for (int step = 0; step < 6; step++) begin
        int line_p;
        line_p = serial_of(21, 'h800 + step);
        check(
            line_p >= 0 && !lines[line_p].redirected && lines[line_p].land_channel == 5
                && lines[line_p].land_cycle > previous,
            $sformatf("drain-same-slice: P%0d did not land on slice 5 in order", step));
        if (line_p >= 0) previous = lines[line_p].land_cycle;
      end
    end
    set_defaults();

    // Parked re-check: P(j) waits on slice 6 for X(j) on memory, and memory
    // answers a few cycles after the commit, so some P(j) is chosen for the
    // drain redirect just as its X(j) lands.
    for (int offset = 0; offset < 4; offset++) begin
      nack_percent = 0;
      mem_latency_max = mem_latency_min;
      mem_frozen = 1'b1;
      for (int pair = 0; pair < 6; pair++) begin
        script.push_back(item(40 + pair, 'ha00 + 16 * offset + pair, 1'b0, 0, 9));
        script.push_back(item(40 + pair, 'hb00 + 16 * offset + pair, 1'b1, 6, 9));
      end
      wait_cycles(mem_latency_min + 40);
      commit_shrink_request = '0;
      commit_request = 1'b1;
      mem_release_offset = offset;
      drain("recheck-parked");
    end
    set_defaults();

    // Redirect rate: P(j) waits on slices 8 to 11 for X(j) on memory, and
    // memory holds every B until the drain redirects are done, so all 24 are
    // candidates at once. They must go one per cycle, with the first two
    // cycles of the choice pipeline as the only gap.
    nack_percent = 0;
    mem_frozen   = 1'b1;
    for (int pair = 0; pair < 24; pair++) begin
      script.push_back(item(120 + pair, 'hf00 + pair, 1'b0, 0, 14));
      script.push_back(item(120 + pair, 'hf80 + pair, 1'b1, 8 + pair % 4, 14));
    end
    wait_cycles(200);
    redirect_log.delete();
    commit_shrink_request = '0;
    commit_and_wait();
    wait_cycles(60);
    check(redirect_log.size() == 24 && redirect_log[$] - redirect_log[0] <= 25, $sformatf(
          "redirect rate: %0d redirects over %0d cycles",
          redirect_log.size(),
          redirect_log.size() > 0 ? redirect_log[$] - redirect_log[0] + 1 : 0
          ));
    mem_frozen = 1'b0;
    drain("redirect-rate");
    set_defaults();

    // Late view of a parked head: Q goes to memory and H, of the same ID, to
    // slice 2, so H joins held and goes back to parking at the head. N, of
    // the same ID, follows H by one to seven cycles and must land after it.
    nack_percent = 0;
    for (int gap = 0; gap < 7; gap++) begin
      int line_h;
      int line_n;
      mem_frozen = 1'b1;
      script.push_back(item(150 + gap, 'h1100 + 16 * gap, 1'b0, 0, 15));
      script.push_back(item(150 + gap, 'h1101 + 16 * gap, 1'b1, 2, 15));
      wait_cycles(gap);
      script.push_back(item(150 + gap, 'h1102 + 16 * gap, 1'b1, 2, 15));
      wait_cycles(40);
      mem_frozen = 1'b0;
      drain("parked-head");
      line_h = serial_of(150 + gap, 'h1101 + 16 * gap);
      line_n = serial_of(150 + gap, 'h1102 + 16 * gap);
      check(line_h >= 0 && line_n >= 0 && lines[line_h].land_cycle < lines[line_n].land_cycle,
            $sformatf("parked-head: N landed before H with a gap of %0d", gap + 1));
    end
    set_defaults();

    // Chain join rate: one ID alternates slices 12 and 13, and slice 12 holds
    // the first line, so the other 23 park behind it. The drain redirects
    // them all, and once the first line lands they must reach memory one a
    // cycle, not one every three.
    nack_percent = 0;
    mem_ready_percent = 100;
    mem_frozen = 1'b1;
    frozen[12] = 1'b1;
    for (int step = 0; step < 24; step++) begin
      script.push_back(item(170, 'h1300 + step, 1'b1, 12 + step % 2, 13));
    end
    wait_cycles(200);
    commit_shrink_request = '0;
    commit_request = 1'b1;
    wait_cycles(60);
    frozen[12] = 1'b0;
    wait_cycles(100);
    mem_frozen = 1'b0;
    drain("chain-rate");
    begin
      longint first_pick;
      longint last_pick;
      int chained;
      first_pick = -1;
      last_pick = -1;
      chained = 0;
      for (int step = 1; step < 24; step++) begin
        int line_p;
        line_p = serial_of(170, 'h1300 + step);
        if (line_p >= 0 && lines[line_p].redirected && lines[line_p].pick_channel == MEM_CHANNEL)
        begin
          chained++;
          if (first_pick < 0) first_pick = lines[line_p].pick_cycle;
          last_pick = lines[line_p].pick_cycle;
        end
      end
      check(chained == 23 && last_pick - first_pick <= 25, $sformatf(
            "chain-rate: %0d lines reached memory over %0d cycles",
            chained,
            last_pick - first_pick + 1
            ));
    end
    set_defaults();

    // Held and blocked head: H of a shrinking partition heads the slice 7
    // list behind P, which is outstanding there. P is NACKed in the cycle
    // after the commit, so H turns held just as it goes back to parking.
    nack_percent = 0;
    frozen[7] = 1'b1;
    script.push_back(item(50, 'hc00, 1'b1, 7, 11));
    wait_cycles(20);
    force_not_ready[7] = 1'b1;
    script.push_back(item(50, 'hc01, 1'b1, 7, 12));
    wait_cycles(20);
    commit_shrink_request = '0;
    commit_shrink_request[12] = 1'b1;
    nack_at_commit[7] = 1;
    commit_request = 1'b1;
    wait_cycles(20);
    frozen[7] = 1'b0;
    force_not_ready[7] = 1'b0;
    drain("held-blocked-head");
    begin
      int line_p;
      int line_h;
      line_p = serial_of(50, 'hc00);
      line_h = serial_of(50, 'hc01);
      check(
          lines[line_p].nacked && lines[line_h].redirected
              && lines[line_h].land_cycle > lines[line_p].land_cycle,
          "held-blocked-head: H did not follow its NACKed predecessor to memory");
    end
    set_defaults();

    // Release at the memory pick: 48 old-epoch memory writes wait for a ready
    // memory port when the commit comes. Memory then takes them all but holds
    // every B, and the old bank must be freed within four cycles of the last
    // pick without any B.
    nack_percent = 0;
    mem_ready_percent = 0;
    mem_frozen = 1'b1;
    for (int fill = 0; fill < 48; fill++) begin
      script.push_back(item(180 + fill % 8, 'h1400 + fill, 1'b0, 0, 16));
    end
    wait_cycles(120);
    commit_shrink_request = '0;
    commit_and_wait();
    wait_cycles(5);
    check(rcf_trk_shadow_locked && trk_rcf_inflight_count[!rcf_trk_active_bank] == 48, $sformatf(
          "memory-pick release: %0d old-epoch lines counted before the picks",
          trk_rcf_inflight_count[!rcf_trk_active_bank]
          ));
    mem_ready_percent = 100;
    wait_cycles(120);
    begin
      longint last_pick;
      int waiting;
      last_pick = -1;
      waiting   = 0;
      for (int fill = 0; fill < 48; fill++) begin
        int line_m;
        line_m = serial_of(180 + fill % 8, 'h1400 + fill);
        if (line_m >= 0 && lines[line_m].pick_cycle > last_pick)
          last_pick = lines[line_m].pick_cycle;
        if (line_m >= 0 && !lines[line_m].landed) waiting++;
      end
      check(waiting == 48 && commits[$].unlock >= 0 && commits[$].unlock <= last_pick + 4,
            $sformatf(
            "memory-pick release: first unlocked cycle %0d, last pick delivered in %0d, %0d B held",
            commits[$].unlock,
            last_pick,
            waiting
            ));
      if (commits[$].unlock >= 0) cover_pick_release++;
    end
    mem_frozen = 1'b0;
    drain("memory-pick-release");
    set_defaults();

    // NACK drain: old-epoch stashes for slice 4 fill the port and its list,
    // and more are still in classify when the slice NACKs in the second
    // cycle of the lock. Every old-epoch stash not yet sent, those decided
    // after the NACK included, must go to memory.
    nack_percent = 0;
    frozen[4] = 1'b1;
    for (int fill = 0; fill < 100; fill++) begin
      script.push_back(item(300 + fill, 'h1500 + fill, 1'b1, 4, 17));
    end
    wait_cycles(96);
    commit_shrink_request = '0;
    nack_at_commit[4] = 1;
    commit_and_wait();
    wait_cycles(3);
    frozen[4] = 1'b0;
    drain("nack-drain");
    begin
      longint nacked;
      longint last_old_take;
      int late_decided;
      int late_redirected;
      int old_on_slice;
      nacked = nack_log[4].size() > 0 ? nack_log[4][$] : -1;
      foreach (nack_log[4][k]) begin
        if (nack_log[4][k] > commits[$].at && nack_log[4][k] < nacked) nacked = nack_log[4][k];
      end
      last_old_take = -1;
      late_decided = 0;
      late_redirected = 0;
      old_on_slice = 0;
      for (int fill = 0; fill < 100; fill++) begin
        int line_d;
        line_d = serial_of(300 + fill, 'h1500 + fill);
        if (line_d >= 0 && lines[line_d].take_cycle <= commits[$].at) begin
          if (lines[line_d].take_cycle > last_old_take) last_old_take = lines[line_d].take_cycle;
          if (lines[line_d].decide_cycle > nacked) begin
            late_decided++;
            if (lines[line_d].redirected) late_redirected++;
          end
          if (lines[line_d].land_channel == 4 && lines[line_d].pick_cycle > nacked) old_on_slice++;
        end
      end
      check(
          nacked == commits[$].at + 2 && late_decided > 0 && late_redirected == late_decided
                && old_on_slice == 0 && commits[$].unlock >= 0
                && commits[$].unlock - last_old_take <= 256,
          $sformatf(
          "nack-drain: NACK %0d after the commit, %0d of %0d later decisions redirected, %0d old sent after it, freed in %0d cycles",
          nacked - commits[$].at,
          late_redirected,
          late_decided,
          old_on_slice,
          commits[$].unlock - last_old_take
          ));
      $display("nack-drain: old bank freed %0d cycles after the last old-epoch acceptance",
               commits[$].unlock - last_old_take);
      if (late_redirected > 0) cover_nack_drain++;
    end
    set_defaults();

    // Outstanding limits: slice 2 and memory hold their responses until more
    // requests wait than they may take, and the picks stop at the limit.
    nack_percent = 0;
    frozen[2] = 1'b1;
    mem_frozen = 1'b1;
    for (int fill = 0; fill < SLICE_OUTSTANDING + 8; fill++) begin
      script.push_back(item(60 + fill % 8, 'hd00 + fill, 1'b1, 2, 13));
    end
    for (int fill = 0; fill < MEM_OUTSTANDING + 8; fill++) begin
      script.push_back(item(80 + fill % 8, 'he00 + fill, 1'b0, 0, 13));
    end
    wait_cycles(400);
    check(slice_outstanding[2] == SLICE_OUTSTANDING && mem_outstanding == MEM_OUTSTANDING,
          $sformatf(
          "limits: %0d outstanding on slice 2 and %0d on memory",
          slice_outstanding[2],
          mem_outstanding
          ));
    frozen[2]  = 1'b0;
    mem_frozen = 1'b0;
    drain("limits");
    set_defaults();

    // Long unpark waits: P(j) waits on slice 15 for X(j) on slices
    // 0 to 14, and the slices hold every answer until all 64 pairs are in,
    // so 64 entries turn ready within a few cycles. Chains of 24 IDs that
    // alternate memory and slice 14 then keep more entries turning ready
    // while that backlog drains. Every ready entry must still be chosen
    // within the checker's bound of ENTRIES + 2 choices of other entries.
    nack_percent = 0;
    ready_percent = 100;
    mem_ready_percent = 100;
    slice_latency_max = 4;
    for (int slice = 0; slice < 15; slice++) frozen[slice] = 1'b1;
    for (int pair = 0; pair < NUM_ENTRIES / 2; pair++) begin
      script.push_back(item(pair, 'h4000 + 2 * pair, 1'b1, pair % 15, 16));
      script.push_back(item(pair, 'h4001 + 2 * pair, 1'b1, 15, 16));
    end
    wait_cycles(NUM_ENTRIES + 100);
    unpark_wait_peak = 0;
    for (int step = 0; step < 16; step++) begin
      for (int chain = 0; chain < 24; chain++) begin
        script.push_back(item(64 + chain, 'h5000 + 16 * chain + step, step % 2 == 1, 14, 16));
      end
    end
    for (int slice = 0; slice < 15; slice++) frozen[slice] = 1'b0;
    drain("unpark-wait");
    $display("unpark-wait: longest wait of a ready entry %0d choices", unpark_wait_peak);
    check(unpark_wait_peak >= 56 && unpark_wait_peak <= NUM_ENTRIES + 2, $sformatf(
          "unpark-wait: longest wait of a ready entry was %0d choices", unpark_wait_peak));
    set_defaults();

    // Redirect rate with one candidate per group: P(g) is the only entry of
    // group g that waits behind memory, so every group choice must move on
    // to the next group and the eight redirects go one per cycle.
    nack_percent = 0;
    mem_frozen = 1'b1;
    frozen[0] = 1'b1;
    for (int group = 0; group < 8; group++) begin
      for (int fill = 0; fill < 14; fill++) begin
        script.push_back(item(180 + group, 'h6000 + 16 * group + fill, 1'b1, 0, 17));
      end
      script.push_back(item(190 + group, 'h6800 + group, 1'b0, 0, 17));
      script.push_back(item(190 + group, 'h6900 + group, 1'b1, 8 + group, 17));
    end
    wait_cycles(NUM_ENTRIES + 100);
    for (int group = 0; group < 8; group++) begin
      int line_p;
      line_p = serial_of(190 + group, 'h6900 + group);
      check(line_p >= 0 && lines[line_p].index / 16 == group, $sformatf(
            "redirect-groups: P%0d was not given an entry of group %0d", group, group));
    end
    redirect_log.delete();
    commit_shrink_request = '0;
    commit_and_wait();
    wait_cycles(40);
    check(redirect_log.size() == 8 && redirect_log[$] - redirect_log[0] <= 8, $sformatf(
          "redirect rate per group: %0d redirects over %0d cycles",
          redirect_log.size(),
          redirect_log.size() > 0 ? redirect_log[$] - redirect_log[0] + 1 : 0
          ));
    $display("redirect-groups: %0d redirects over %0d cycles", redirect_log.size(),
             redirect_log.size() > 0 ? redirect_log[$] - redirect_log[0] + 1 : 0);
    mem_frozen = 1'b0;
    frozen[0]  = 1'b0;
    drain("redirect-groups");
    set_defaults();

    // Old epoch below the pointer: X is an old-epoch stash at the head of
    // slice 1 when the commit comes. Y (new epoch) waits at the head of
    // slice 5, and Z (new epoch) is picked on slice 3, which moves the round
    // robin past slice 3. Slices 1 and 5 then turn ready in the same cycle,
    // and X must be picked first because old-epoch heads go first while the
    // old bank is locked.
    nack_percent = 0;
    ready_percent = 100;
    force_not_ready[1] = 1'b1;
    force_not_ready[5] = 1'b1;
    script.push_back(item(210, 'h7000, 1'b1, 1, 18));
    wait_cycles(20);
    commit_shrink_request = '0;
    commit_and_wait();
    wait_cycles(3);
    script.push_back(item(211, 'h7001, 1'b1, 5, 18));
    script.push_back(item(212, 'h7002, 1'b1, 3, 18));
    wait_cycles(40);
    cover_old_below = 0;
    force_not_ready[1] = 1'b0;
    force_not_ready[5] = 1'b0;
    drain("old-below-pointer");
    begin
      int line_x;
      int line_y;
      int line_z;
      bit x_locked;
      line_x = serial_of(210, 'h7000);
      line_y = serial_of(211, 'h7001);
      line_z = serial_of(212, 'h7002);
      check(
          line_x >= 0 && line_y >= 0 && line_z >= 0 && lines[line_z].pick_channel == 3
              && lines[line_z].pick_cycle > commits[$].at
              && lines[line_z].pick_cycle < lines[line_x].pick_cycle,
          "old-below-pointer: Z was not picked on slice 3 between the commit and X");
      x_locked = line_x >= 0 && locked_in(commits.size() - 1, lines[line_x].pick_cycle);
      check(
          line_x >= 0 && line_y >= 0 && x_locked && lines[line_x].land_channel == 1
              && lines[line_y].land_channel == 5
              && lines[line_x].pick_cycle < lines[line_y].pick_cycle,
          $sformatf(
          "old-below-pointer: old-epoch X picked in cycle %0d, new-epoch Y in cycle %0d",
          line_x >= 0 ? lines[line_x].pick_cycle : -1,
          line_y >= 0 ? lines[line_y].pick_cycle : -1
          ));
      check(cover_old_below > 0,
            "old-below-pointer: no cycle had the old head below the pointer beside a new head");
    end
    set_defaults();

    // Two ports at random: few IDs and lines shared by both ports, with
    // commits, so lines wait in the holding registers across commits
    id_span = 6;
    line_span = 12;
    slice_span = 4;
    partition_span = 4;
    commit_percent = 10;
    dual_percent = 70;
    traffic_on = 1'b1;
    wait_cycles(6000);
    drain("two-port");
    set_defaults();

    // Same AWID on both ports: A (port 0) waits for memory and B (port 1,
    // same AWID, another line) is a stash, which must not wait for A
    nack_percent = 0;
    mem_frozen   = 1'b1;
    port_script[0].push_back(port_item(0, 30, 'h8000, 1'b0, 0, 19));
    wait_cycles(5);
    port_script[1].push_back(port_item(1, 30, 'h8001, 1'b1, 1, 19));
    wait_cycles(60);
    begin
      int line_a;
      int line_b;
      line_a = serial_on_port(0, 30, 'h8000);
      line_b = serial_on_port(1, 30, 'h8001);
      check(
          line_a >= 0 && line_b >= 0 && lines[line_b].id_pred < 0 && lines[line_b].landed
                && !lines[line_a].landed,
          "port-awid: a stash waited for a line of the same AWID on the other port");
    end
    mem_frozen = 1'b0;
    drain("port-awid");

    // Same AWID on one port: the same pair on port 1 is chained
    mem_frozen = 1'b1;
    port_script[1].push_back(port_item(1, 31, 'h8010, 1'b0, 0, 19));
    wait_cycles(5);
    port_script[1].push_back(port_item(1, 31, 'h8011, 1'b1, 1, 19));
    wait_cycles(60);
    begin
      int line_a;
      int line_b;
      line_a = serial_on_port(1, 31, 'h8010);
      line_b = serial_on_port(1, 31, 'h8011);
      check(line_a >= 0 && line_b >= 0 && lines[line_b].id_pred == line_a && !lines[line_b].landed,
            "same-port-awid: a stash did not wait for the older line of its port and AWID");
      mem_frozen = 1'b0;
      drain("same-port-awid");
      check(lines[line_a].land_cycle < lines[line_b].land_cycle,
            "same-port-awid: the later line landed first");
    end

    // One line address on both ports, with different AWIDs, one after the
    // other and then in one cycle: each pair lands in acceptance order
    mem_frozen = 1'b1;
    port_script[0].push_back(port_item(0, 32, 'h8100, 1'b0, 0, 19));
    wait_cycles(5);
    port_script[1].push_back(port_item(1, 33, 'h8100, 1'b1, 2, 19));
    wait_cycles(5);
    port_script[0].push_back(port_item(0, 34, 'h8101, 1'b1, 3, 19));
    port_script[1].push_back(port_item(1, 35, 'h8101, 1'b0, 0, 19));
    wait_cycles(60);
    begin
      int line_a;
      int line_b;
      int line_c;
      int line_d;
      int first;
      int second;
      line_a = serial_on_port(0, 32, 'h8100);
      line_b = serial_on_port(1, 33, 'h8100);
      line_c = serial_on_port(0, 34, 'h8101);
      line_d = serial_on_port(1, 35, 'h8101);
      check(
          line_a >= 0 && line_b >= 0 && lines[line_b].line_pred == line_a && !lines[line_b].landed,
          "port-line: a stash did not wait for the older line of its address on the other port");
      check(line_c >= 0 && line_d >= 0 && lines[line_c].accept_cycle == lines[line_d].accept_cycle,
            "port-line: the two ports did not accept in one cycle");
      first  = (line_c < line_d) ? line_c : line_d;
      second = (line_c < line_d) ? line_d : line_c;
      check(lines[second].line_pred == first && !lines[second].landed,
            "port-line: the second line of one cycle did not wait for the first");
      mem_frozen = 1'b0;
      drain("port-line");
      check(
          lines[line_a].land_cycle < lines[line_b].land_cycle
                && lines[first].land_cycle < lines[second].land_cycle,
          "port-line: lines of one address landed out of acceptance order");
    end
    set_defaults();

    // Retire events and memory errors name the port
    error_percent = 100;
    begin
      script_t first;
      script_t second;
      first  = port_item(0, 36, 'h8200, 1'b0, 0, 19);
      second = port_item(1, 36, 'h8201, 1'b0, 0, 19);
      port_script[0].push_back(first);
      port_script[1].push_back(second);
    end
    drain("port-errors");
    check(
        cover_port_mem_error[0] > 0 && cover_port_mem_error[1] > 0
              && cover_port_retire[0] > 0 && cover_port_retire[1] > 0,
        "port-errors: a port never saw its memory error or retire event");
    set_defaults();

    // Tracker full with a line held on each port: the count holds every
    // entry and both held lines. A commit then leaves the held lines in the
    // old bank, which stays locked until they are final. Every line is a
    // stash to one slice, so no path is final before the slice answers.
    frozen = '1;
    mem_frozen = 1'b1;
    stash_percent = 100;
    slice_span = 1;
    dual_percent = 100;
    traffic_on = 1'b1;
    wait_cycles(400);
    traffic_on = 1'b0;
    check(
        in_flight == NUM_ENTRIES && held_order.size() == NUM_PORTS
              && int'(trk_rcf_inflight_count[rcf_trk_active_bank]) == NUM_ENTRIES + NUM_PORTS,
        $sformatf(
        "full-held: %0d lines in the tracker, %0d held, count %0d",
        in_flight,
        held_order.size(),
        trk_rcf_inflight_count[rcf_trk_active_bank]
        ));
    commit_shrink_request = '0;
    commit_and_wait();
    wait_cycles(5);
    check(
        rcf_trk_shadow_locked
              && int'(trk_rcf_inflight_count[!rcf_trk_active_bank]) == NUM_ENTRIES + NUM_PORTS
              && trk_rcf_inflight_count[rcf_trk_active_bank] == 0,
        "full-held: the held lines did not stay in the old bank's count");
    frozen = '0;
    mem_frozen = 1'b0;
    drain("full-held");
    begin
      longint last_final;
      int old_lines;
      last_final = -1;
      old_lines  = 0;
      foreach (lines[serial]) begin
        if (lines[serial].accept_cycle <= commits[$].at && lines[serial].take_cycle > commits[$].at)
        begin
          longint final_cycle;
          old_lines++;
          final_cycle = (lines[serial].land_channel == MEM_CHANNEL) ? lines[serial].pick_cycle
              : lines[serial].land_cycle;
          if (final_cycle > last_final) last_final = final_cycle;
        end
      end
      check(old_lines == NUM_PORTS && commits[$].unlock > last_final, $sformatf(
            "full-held: %0d held old-epoch lines, last final in %0d, unlocked in %0d",
            old_lines,
            last_final,
            commits[$].unlock
            ));
    end
    set_defaults();

    // Every line landed and was reported exactly once
    foreach (lines[serial]) begin
      check(lines[serial].landed && lines[serial].reported, $sformatf(
            "line %0d never landed or was never reported", serial));
    end
    check(
        cover_cross_channel > 0 && cover_same_channel > 0 && cover_nack > 0
          && cover_redirect > 0 && cover_full > 0 && cover_reuse > 0 && cover_commit > 0
          && cover_recheck_parked > 0
          && cover_pick_release > 0 && cover_nack_drain > 0
          && cover_two_accepts > 0 && cover_held_entry > 0
          && slice_peak[2] == SLICE_OUTSTANDING && mem_peak == MEM_OUTSTANDING,
        "a planned case was never reached");
    $display("lines %0d, chains across channels %0d, on one channel %0d, NACKs %0d", lines.size(),
             cover_cross_channel, cover_same_channel, cover_nack);
    $display("redirects %0d (drain %0d, shrink %0d), commits %0d, full %0d, index reuse %0d",
             cover_redirect, cover_drain_redirect, cover_shrink_redirect, cover_commit, cover_full,
             cover_reuse);
    $display("redirect re-checks that dropped the choice: %0d", cover_recheck_parked);
    $display("peak outstanding: slice 2 %0d, memory %0d", slice_peak[2], mem_peak);
    $display("two accepts in one cycle %0d, held lines entered %0d", cover_two_accepts,
             cover_held_entry);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "%0d checks failed", failed);
    end
    $finish;
  end

endmodule
