// Formal harness for a small bss_write_tracker with free ingress, classify, commits and ports.
module bss_write_tracker_harness
  import bss_pkg::*;
#(
    parameter int ENTRIES = 8,
    parameter int SLICES = 2,
    parameter int SLICE_LIMIT = 4,
    parameter int MEM_LIMIT = 4,
    parameter bit PROGRESS = 1'b0,  // ready ports, bounded answers, no NACK and no commit
    parameter bit PROGRESS_EVENTS = 1'b0,  // with PROGRESS, NACKs and one commit are allowed
    parameter int RESPONSE_BOUND = 4,
    parameter int TAKE_CYCLES = 0,  // cycles after reset in which lines are accepted, 0 for no limit
    localparam int IndexW = $clog2(ENTRIES),
    localparam int ChannelW = $clog2(SLICES + 1)
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic      [NUM_PORTS-1:0]      accept_request,
    input logic                           line_port,
    input logic                           line_awid,
    input logic                           line_addr,
    input logic                           decision_stash,
    input logic      [  SLICE_W-1:0]      decision_slice,
    input logic                           decision_partition,
    input logic      [   SLICES-1:0]      sp_ready_request,
    input logic                           mm_ready_request,
    input logic      [     SLICES:0]      respond,
    input logic      [   SLICES-1:0]      nack_request,
    input axi_resp_e                      bresp,
    input logic                           commit_request,
    input logic      [NUM_BANKS-1:0][1:0] way_bits
);

  localparam int Channels = SLICES + 1;
  localparam int MemChannel = SLICES;
  localparam int CountW = $clog2(ENTRIES + 1);
  localparam int AgeW = $clog2(RESPONSE_BOUND + 2);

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

  // UNIT RESET
  // The neighbours modelled here leave reset on the same edge as the tracker,
  // a cycle after rst_n rises, so the harness runs on the tracker's reset and
  // accepts no line before it ends.
  logic rst_unit_n;

  assign rst_unit_n = u_dut.rst_unit_n;

  always_comb begin
    if (!rst_unit_n) begin
      assume (accept_request == '0);
    end
  end

  // PROGRESS ENVIRONMENT
  // Slices never NACK and no commit is requested, so nothing is redirected
  // or reissued.
  localparam int CycleW = $clog2(TAKE_CYCLES + 2);

  logic [CycleW-1:0] cycle_q;

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      cycle_q <= '0;
    end else if (int'(cycle_q) <= TAKE_CYCLES) begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  always_comb begin
    if (PROGRESS && !PROGRESS_EVENTS) begin
      assume (nack_request == '0);
      assume (!commit_request);
    end
    if (TAKE_CYCLES > 0 && int'(cycle_q) >= TAKE_CYCLES) begin
      assume (accept_request == '0);
    end
  end

  // TRACKER PINS
  logic take_valid_c0;
  logic [NUM_PORTS-1:0] accept_valid;
  line_t line_c1;
  logic free_valid;
  logic [IndexW-1:0] free_index;
  retire_event_t [1:0] retire;
  decision_t decision_c5;
  logic active_bank;
  logic shadow_locked;
  logic commit_pulse;
  logic [NUM_PARTITIONS-1:0] shrink;
  logic [NUM_BANKS-1:0][IndexW:0] inflight_count;
  logic [SLICES-1:0] sp_ready;
  logic mm_ready;
  logic [SLICES-1:0] sp_pick_valid_c7;
  logic mm_pick_valid_c7;
  pick_t pick_c7;
  index_event_t [SLICES-1:0] sp_ack;
  index_event_t [SLICES-1:0] sp_nack;
  logic mm_b_valid;
  logic [IndexW-1:0] mm_b_index;
  axi_resp_e mm_b_resp;

  // INGRESS
  // Each port accepts a line only while it holds none. Accepted lines wait
  // in acceptance order, each with the active bank of its acceptance cycle,
  // and the oldest enters C0 whenever an index is offered. The line shows up
  // in C1 with a free port, two AXI IDs and two line addresses, which the
  // tracker orders whatever port accepted the line.
  localparam int HeldW = $clog2(NUM_PORTS + 1);

  logic [HeldW-1:0] held_count_q;
  logic [NUM_PORTS-1:0] held_epoch_q;  // oldest first
  logic [HeldW-1:0] accept_count;
  logic [HeldW-1:0] waiting_count;
  logic [NUM_PORTS:0] waiting_epoch;
  logic take_epoch_c0;
  logic line_valid_q;
  logic [IndexW-1:0] line_index_q;
  logic line_epoch_q;

  always_comb begin
    accept_count = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      accept_valid[port] = accept_request[port] && (int'(held_count_q) + port < NUM_PORTS);
      accept_count += HeldW'(accept_valid[port]);
    end
    waiting_count = held_count_q + accept_count;
    waiting_epoch = '0;
    for (int slot = 0; slot <= NUM_PORTS; slot++) begin
      waiting_epoch[slot] = (slot < int'(held_count_q)) ? held_epoch_q[slot] : active_bank;
    end
  end

  assign take_valid_c0 = free_valid && waiting_count != '0;
  assign take_epoch_c0 = waiting_epoch[0];

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      held_count_q <= '0;
      held_epoch_q <= '0;
      line_valid_q <= 1'b0;
      line_index_q <= '0;
      line_epoch_q <= 1'b0;
    end else begin
      held_count_q <= waiting_count - HeldW'(take_valid_c0);
      held_epoch_q <= take_valid_c0 ? waiting_epoch[NUM_PORTS:1] : waiting_epoch[NUM_PORTS-1:0];
      line_valid_q <= take_valid_c0;
      line_index_q <= free_index;
      line_epoch_q <= take_epoch_c0;
    end
  end

  // A run with a limited number of lines takes each line in its acceptance
  // cycle, so the landing bound counts the same lines as with one port.
  always_comb begin
    assume (int'(held_count_q) <= NUM_PORTS);
    if (TAKE_CYCLES > 0) begin
      assume ($countones(accept_request) <= 1);
      assume (accept_request == '0 || (free_valid && held_count_q == '0));
    end
  end

  always_comb begin
    line_c1 = '0;
    line_c1.valid = line_valid_q;
    line_c1.index = INDEX_W'(line_index_q);
    line_c1.record = RECORD_W'(line_index_q);
    line_c1.epoch = line_epoch_q;
    line_c1.port = PORT_W'(line_port);
    line_c1.line_addr = LINE_ADDR_W'(line_addr);
    line_c1.awid = AXI_ID_W'(line_awid);
  end

  // CLASSIFY
  // Fixed latency, one decision per line four cycles after C1. The channel
  // and partition are free.
  logic [3:0] stage_valid_q;
  logic [3:0][IndexW-1:0] stage_index_q;
  logic [3:0] stage_epoch_q;

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      stage_valid_q <= '0;
      stage_index_q <= '0;
      stage_epoch_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[2:0], line_c1.valid};
      stage_index_q <= {stage_index_q[2:0], line_index_q};
      stage_epoch_q <= {stage_epoch_q[2:0], line_c1.epoch};
    end
  end

  always_comb begin
    decision_c5 = '0;
    decision_c5.valid = stage_valid_q[3];
    decision_c5.index = INDEX_W'(stage_index_q[3]);
    decision_c5.epoch = stage_epoch_q[3];
    decision_c5.stash = decision_stash;
    decision_c5.slice = decision_slice;
    decision_c5.partition = PARTITION_W'(decision_partition);
    if (decision_stash) begin
      assume (int'(decision_slice) < SLICES);
    end
  end

  // RECONFIGURATION
  // The real unit, with two partitions whose way masks differ between banks.
  bank_cfg_t [NUM_BANKS-1:0] bank_cfg;
  logic [NUM_BANKS-1:0][INDEX_W:0] reconfig_count;
  /* verilator lint_off UNUSEDSIGNAL */
  logic commit_done;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      reconfig_count[bank] = (INDEX_W + 1)'(inflight_count[bank]);
    end
    bank_cfg = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int partition = 0; partition < 2; partition++) begin
        bank_cfg[bank].partitions[partition].way_mask = WAY_W'(way_bits[bank][partition]);
      end
    end
  end

  bss_reconfig u_reconfig (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rgs_rcf_commit        (commit_request),
      .rgs_rcf_bank_cfg      (bank_cfg),
      .trk_rcf_inflight_count(reconfig_count),
      .cls_rcf_read_inflight ('0),
      .rcf_all_active_bank   (active_bank),
      .rcf_all_shadow_locked (shadow_locked),
      .rcf_trk_commit        (commit_pulse),
      .rcf_all_shrink        (shrink),
      .rcf_rgs_commit_done   (commit_done)
  );

  // PROGRESS WITH NACKS AND A COMMIT
  // Slices may NACK, and at most one commit is taken, with or without a shrink.
  // Later commit requests are assumed away to keep the landing bound short.
  if (PROGRESS_EVENTS) begin : g_progress_events
    logic committed_q;

    always_ff @(posedge clk or negedge rst_unit_n) begin
      if (!rst_unit_n) begin
        committed_q <= 1'b0;
      end else if (commit_pulse) begin
        committed_q <= 1'b1;
      end
    end

    always_comb begin
      if (committed_q) begin
        assume (!commit_request);
      end
    end
  end

  // PORTS
  // Each channel answers its delivered picks in order, from the cycle after
  // delivery. A slice that NACKs NACKs every later request until the first
  // request sent after its pause, as the go-back-N rule demands, and its
  // ready is low from the NACK event until it is empty and a cycle without
  // a NACK event has passed.
  logic [Channels-1:0][ENTRIES-1:0][IndexW-1:0] queue_q;
  logic [Channels-1:0][ENTRIES-1:0] restart_q;
  logic [Channels-1:0][ENTRIES-1:0][AgeW-1:0] age_q;
  logic [Channels-1:0][CountW-1:0] count_q;
  logic [SLICES-1:0] window_q;
  logic [SLICES-1:0] pause_q;
  logic [SLICES-1:0] restart_owed_q;
  logic [Channels-1:0] deliver;
  logic [Channels-1:0] answer;
  logic [SLICES-1:0] answer_nack;

  always_comb begin
    for (int channel = 0; channel < Channels; channel++) begin
      deliver[channel] = (channel == MemChannel) ? mm_pick_valid_c7 : sp_pick_valid_c7[channel];
      answer[channel]  = respond[channel] && count_q[channel] != '0;
      if (PROGRESS && count_q[channel] != '0 && int'(age_q[channel][0]) >= RESPONSE_BOUND) begin
        assume (respond[channel]);
      end
    end
    for (int slice = 0; slice < SLICES; slice++) begin
      answer_nack[slice] = answer[slice]
          && (nack_request[slice] || (window_q[slice] && !restart_q[slice][0]));
    end
  end

  logic [Channels-1:0][ENTRIES-1:0][IndexW-1:0] queue_d;
  logic [Channels-1:0][ENTRIES-1:0] restart_d;
  logic [Channels-1:0][ENTRIES-1:0][AgeW-1:0] age_d;
  logic [Channels-1:0][CountW-1:0] count_d;

  always_comb begin
    queue_d = queue_q;
    restart_d = restart_q;
    age_d = age_q;
    count_d = count_q;
    for (int channel = 0; channel < Channels; channel++) begin
      for (int slot = 0; slot < ENTRIES; slot++) begin
        if (int'(age_d[channel][slot]) <= RESPONSE_BOUND) begin
          age_d[channel][slot] = age_d[channel][slot] + 1'b1;
        end
      end
      if (answer[channel]) begin
        queue_d[channel] = queue_d[channel] >> IndexW;
        restart_d[channel] = restart_d[channel] >> 1;
        age_d[channel] = age_d[channel] >> AgeW;
        count_d[channel] = count_d[channel] - 1'b1;
      end
      if (deliver[channel] && int'(count_d[channel]) < ENTRIES) begin
        queue_d[channel][count_d[channel]] = pick_c7.tag[IndexW-1:0];
        restart_d[channel][count_d[channel]] = (channel != MemChannel)
            && restart_owed_q[channel % SLICES] && !pause_q[channel % SLICES];
        age_d[channel][count_d[channel]] = '0;
        count_d[channel] = count_d[channel] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      queue_q <= '0;
      restart_q <= '0;
      age_q <= '0;
      count_q <= '0;
      window_q <= '0;
      pause_q <= '0;
      restart_owed_q <= '0;
    end else begin
      queue_q <= queue_d;
      restart_q <= restart_d;
      age_q <= age_d;
      count_q <= count_d;
      for (int slice = 0; slice < SLICES; slice++) begin
        if (answer[slice]) begin
          window_q[slice] <= answer_nack[slice] || (window_q[slice] && !restart_q[slice][0]);
        end
        if (answer_nack[slice]) begin
          pause_q[slice] <= 1'b1;
        end else if (count_q[slice] == CountW'(answer[slice])) begin
          pause_q[slice] <= 1'b0;
        end
        if (answer_nack[slice] || (sp_pick_valid_c7[slice] && !pause_q[slice])) begin
          restart_owed_q[slice] <= answer_nack[slice];
        end
      end
    end
  end

  always_comb begin
    sp_ready = '0;
    sp_ack   = '0;
    sp_nack  = '0;
    for (int slice = 0; slice < SLICES; slice++) begin
      if (PROGRESS) begin
        sp_ready[slice] = !pause_q[slice] && !answer_nack[slice];
      end else begin
        sp_ready[slice] = sp_ready_request[slice] && !pause_q[slice] && !answer_nack[slice];
      end
      sp_ack[slice].valid  = answer[slice] && !answer_nack[slice];
      sp_ack[slice].index  = INDEX_W'(queue_q[slice][0]);
      sp_nack[slice].valid = answer_nack[slice];
      sp_nack[slice].index = INDEX_W'(queue_q[slice][0]);
    end
    mm_ready   = PROGRESS || mm_ready_request;
    mm_b_valid = answer[MemChannel];
    mm_b_index = queue_q[MemChannel][0];
    mm_b_resp  = bresp;
    assume (bresp != RESP_EXOKAY);
  end

  // Every cycle is then one that the landing bound counts, so the bound is
  // in plain cycles from the C1 line.
  if (PROGRESS) begin : g_progress_environment
    formal_progress_every_cycle :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_dut.u_bss_write_tracker_formal_checker.g_progress.willing);
  end

  // PORT MODEL INVARIANTS
  // The port queues hold exactly the issued entries of their channel, less
  // a NACKed entry whose event the tracker applies in this cycle.
  logic queues_wrong;

  always_comb begin
    queues_wrong = 1'b0;
    for (int channel = 0; channel < Channels; channel++) begin
      int issued;
      issued = 0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (u_dut.state_q[entry] == ENTRY_ISSUED && u_dut.channel_q[entry] == ChannelW'(channel)
            && !u_dut.nack_vector[entry]) begin
          issued++;
        end
      end
      queues_wrong |= int'(count_q[channel]) != issued;
      for (int slot = 0; slot < ENTRIES; slot++) begin
        if (slot < int'(count_q[channel])) begin
          queues_wrong |= u_dut.state_q[queue_q[channel][slot]] != ENTRY_ISSUED
              || u_dut.channel_q[queue_q[channel][slot]] != ChannelW'(channel);
          for (int later = slot + 1; later < ENTRIES; later++) begin
            if (later < int'(count_q[channel])) begin
              queues_wrong |= queue_q[channel][slot] == queue_q[channel][later];
            end
          end
        end
      end
    end
  end

  // The restart request is picked into an empty port, so it is always the
  // oldest entry of its queue.
  logic restart_wrong;

  always_comb begin
    restart_wrong = 1'b0;
    for (int slice = 0; slice < SLICES; slice++) begin
      for (int slot = 1; slot < ENTRIES; slot++) begin
        restart_wrong |= slot < int'(count_q[slice]) && restart_q[slice][slot];
      end
      restart_wrong |= restart_owed_q[slice] && !pause_q[slice] && count_q[slice] != '0;
      restart_wrong |= window_q[slice] && !pause_q[slice]
          && (count_q[slice] != '0 ? !restart_q[slice][0] : !restart_owed_q[slice]);
      restart_wrong |= pause_q[slice] && !restart_owed_q[slice];
    end
  end

  formal_port_queues :
  assert property (@(posedge clk) disable iff (!rst_n) !queues_wrong && !restart_wrong);

  // INDUCTION INVARIANTS
  // Relations between the tracker's own state, the checker's record and
  // the port model that hold in every reachable state. They are proved with
  // the properties and let induction close.
  localparam int LinkW = IndexW + 4;
  localparam int SliceCountW = $clog2(SLICE_LIMIT + 1);
  localparam int MemCountW = $clog2(MEM_LIMIT + 1);

  typedef struct packed {
    logic              valid;
    logic [IndexW-1:0] index;
    logic              on_channel;
    logic              on_memory;
    logic              same_slice;
  } link_t;

  link_t [ENTRIES-1:0][1:0] link;
  logic [1:0][ENTRIES-1:0][ENTRIES-1:0] pred_kind;
  logic [ENTRIES-1:0][ENTRIES-1:0] pred;
  logic [ENTRIES-1:0][ENTRIES-1:0] nearest;  // youngest older entry of each kind
  logic [ENTRIES-1:0] active;
  logic [ENTRIES-1:0] landed;
  logic [ENTRIES-1:0] epoch;
  logic [5:2] stage_valid;
  logic [5:2][IndexW-1:0] stage_index;
  logic [ENTRIES-1:0] delivering;
  logic [ChannelW-1:0] delivering_channel;
  logic links_wrong;
  logic order_wrong;
  logic ports_wrong;
  logic internals_wrong;

  assign link = u_dut.u_links.link_q;
  assign pred_kind = u_dut.u_bss_write_tracker_formal_checker.pred_kind_q;
  assign pred = u_dut.u_bss_write_tracker_formal_checker.pred_q;
  assign active = u_dut.u_bss_write_tracker_formal_checker.active_q;
  assign landed = u_dut.u_bss_write_tracker_formal_checker.landed_q;
  assign epoch = u_dut.u_bss_write_tracker_formal_checker.epoch_q;
  assign stage_valid = u_dut.u_bss_write_tracker_formal_checker.stage_valid_q;
  assign stage_index = u_dut.u_bss_write_tracker_formal_checker.stage_index_q;
  assign delivering = u_dut.u_bss_write_tracker_formal_checker.deliver_now;
  assign delivering_channel = u_dut.u_bss_write_tracker_formal_checker.pick_channel;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      for (int other = 0; other < ENTRIES; other++) begin
        nearest[entry][other] = 1'b0;
        for (int kind = 0; kind < 2; kind++) begin
          logic youngest;
          youngest = pred_kind[kind][entry][other];
          for (int third = 0; third < ENTRIES; third++) begin
            youngest &= !(pred_kind[kind][entry][third] && pred_kind[kind][third][other]);
          end
          nearest[entry][other] |= youngest;
        end
      end
    end
  end

  function automatic logic placed_on(input int entry, input logic [ChannelW-1:0] channel);
    return (u_dut.state_q[entry] == ENTRY_LISTED || u_dut.state_q[entry] == ENTRY_ISSUED)
        && u_dut.channel_q[entry] == channel;
  endfunction

  // Links name the youngest unlanded older entry of their kind, and their
  // placement flags are never set for a predecessor that is not placed.
  always_comb begin
    links_wrong = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      logic linked;
      linked = active[entry] && !landed[entry]
          && !(stage_valid[2] && stage_index[2] == IndexW'(entry))
          && !(line_c1.valid && line_c1.index[IndexW-1:0] == IndexW'(entry));
      for (int kind = 0; kind < 2; kind++) begin
        logic [ENTRIES-1:0] youngest;
        for (int other = 0; other < ENTRIES; other++) begin
          youngest[other] = pred_kind[kind][entry][other];
          for (int third = 0; third < ENTRIES; third++) begin
            youngest[other] &= !(pred_kind[kind][entry][third] && pred_kind[kind][third][other]);
          end
        end
        if (linked) begin
          links_wrong |= link[entry][kind].valid != (pred_kind[kind][entry] != '0);
          links_wrong |= link[entry][kind].valid && !youngest[link[entry][kind].index];
          if (u_dut.state_q[entry] == ENTRY_PARKED || u_dut.state_q[entry] == ENTRY_LISTED
              || u_dut.state_q[entry] == ENTRY_ISSUED) begin
            links_wrong |= link[entry][kind].valid && link[entry][kind].on_channel && !placed_on(
                link[entry][kind].index, u_dut.channel_q[entry]
            ) && !u_dut.park_q[link[entry][kind].index];
            links_wrong |= link[entry][kind].valid && link[entry][kind].on_memory && !placed_on(
                link[entry][kind].index, ChannelW'(MemChannel)
            ) && !u_dut.park_q[link[entry][kind].index];
            if (!(u_dut.u_links.settle_valid_q
                && u_dut.u_links.settle_index_q == IndexW'(entry))) begin
              links_wrong |= link[entry][kind].valid && link[entry][kind].same_slice
                  != (u_dut.channel_q[link[entry][kind].index] == u_dut.channel_q[entry]
                  && u_dut.channel_q[entry] != ChannelW'(MemChannel));
            end
          end
        end
        if (stage_valid[2] && stage_index[2] == IndexW'(entry)) begin
          for (int other = 0; other < ENTRIES; other++) begin
            links_wrong |= u_dut.u_hazard_cam.match_q[kind][other] && !landed[other]
                && !youngest[other];
            links_wrong |= youngest[other] && !u_dut.u_hazard_cam.match_q[kind][other];
          end
        end
      end
    end
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (active[entry] && !landed[entry]
          && !(line_c1.valid && line_c1.index[IndexW-1:0] == IndexW'(entry))) begin
        logic younger_id;
        logic younger_line;
        younger_id   = 1'b0;
        younger_line = 1'b0;
        for (int other = 0; other < ENTRIES; other++) begin
          younger_id |= pred_kind[0][other][entry];
          younger_line |= pred_kind[1][other][entry];
        end
        links_wrong |= u_dut.u_hazard_cam.id_tail_q[entry] == younger_id;
        links_wrong |= u_dut.u_hazard_cam.line_tail_q[entry] == younger_line;
        links_wrong |= u_dut.u_hazard_cam.port_q[entry]
            != u_dut.u_bss_write_tracker_formal_checker.port_q[entry];
        links_wrong |= u_dut.u_hazard_cam.awid_q[entry]
            != u_dut.u_bss_write_tracker_formal_checker.awid_q[entry];
        links_wrong |= u_dut.u_hazard_cam.line_addr_q[entry]
            != u_dut.u_bss_write_tracker_formal_checker.line_addr_q[entry];
      end
    end
  end

  formal_links_invariant :
  assert property (@(posedge clk) disable iff (!rst_n) !links_wrong);

  // A listed entry that is not held has its nearest predecessors ahead of it on
  // its own channel, and a port answers an entry only after them or
  // inside a go-back-N window.
  always_comb begin
    logic [ENTRIES-1:0][IndexW:0] position;
    order_wrong = 1'b0;
    position = '1;
    for (int channel = 0; channel < Channels; channel++) begin
      logic [IndexW-1:0] cursor;
      logic done;
      done   = !u_dut.u_egress_sched.nonempty_q[channel];
      cursor = u_dut.u_egress_sched.head_q[channel];
      for (int step = 0; step < ENTRIES; step++) begin
        if (!done) begin
          position[cursor] = (IndexW + 1)'(step);
          done = cursor == u_dut.u_egress_sched.tail_q[channel];
          cursor = u_dut.u_egress_sched.next_q[cursor];
        end
      end
    end
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (u_dut.state_q[entry] == ENTRY_LISTED && !delivering[entry]
          && !u_dut.hold_vector[entry]) begin
        for (int other = 0; other < ENTRIES; other++) begin
          // A head sent back to parking holds its successors from the
          // cycle after, and its list is not picked in between.
          if (nearest[entry][other] && !u_dut.park_q[other]) begin
            order_wrong |= !(u_dut.state_q[other] == ENTRY_ISSUED
                && u_dut.channel_q[other] == u_dut.channel_q[entry])
                && !(u_dut.state_q[other] == ENTRY_LISTED && !delivering[other]
                && u_dut.channel_q[other] == u_dut.channel_q[entry]
                && position[other] < position[entry])
                && !(delivering[other] && delivering_channel == u_dut.channel_q[entry]);
          end
        end
      end
    end
    for (int channel = 0; channel < Channels; channel++) begin
      logic doomed;
      doomed = channel != MemChannel && window_q[channel%SLICES];
      for (int slot = 0; slot < ENTRIES; slot++) begin
        if (slot < int'(count_q[channel])) begin
          doomed &= !restart_q[channel][slot];
          for (int other = 0; other < ENTRIES; other++) begin
            if (nearest[queue_q[channel][slot]][other]) begin
              logic ahead;
              ahead = 1'b0;
              for (int earlier = 0; earlier < slot; earlier++) begin
                ahead |= queue_q[channel][earlier] == IndexW'(other);
              end
              order_wrong |= !ahead && !doomed;
            end
          end
        end
      end
    end
  end

  formal_order_invariant :
  assert property (@(posedge clk) disable iff (!rst_n) !order_wrong);

  // Outstanding counts follow the ports.
  always_comb begin
    ports_wrong = 1'b0;
    for (int slice = 0; slice < SLICES; slice++) begin
      ports_wrong |= u_dut.u_egress_sched.slice_count_q[slice]
          != SliceCountW'(count_q[slice] + CountW'(sp_pick_valid_c7[slice]));
      ports_wrong |= int'(count_q[slice]) + int'(sp_pick_valid_c7[slice]) > SLICE_LIMIT;
    end
    ports_wrong |= u_dut.u_egress_sched.mem_count_q
        != MemCountW'(count_q[MemChannel] + CountW'(mm_pick_valid_c7));
    ports_wrong |= int'(count_q[MemChannel]) + int'(mm_pick_valid_c7) > MEM_LIMIT;
  end

  formal_ports_invariant :
  assert property (@(posedge clk) disable iff (!rst_n) !ports_wrong);

  // Free index, reservation, decision pipeline, pick pointers and head bits.
  logic [(1<<ChannelW)-1:0] drained_channel;
  logic [ENTRIES-1:0] blocked_last_q;

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      blocked_last_q <= '0;
    end else begin
      blocked_last_q <= u_dut.blocked_q;
    end
  end

  assign drained_channel =
      (1 << ChannelW)'(u_dut.u_bss_write_tracker_formal_checker.drained_seen_q);

  always_comb begin
    internals_wrong = 1'b0;
    internals_wrong |= u_dut.u_retire.free_onehot_q != (free_valid ? ENTRIES'(1) << free_index : '0);
    internals_wrong |= u_dut.u_retire.reserved_q
        != (line_c1.valid ? ENTRIES'(1) << line_c1.index[IndexW-1:0] : '0);
    internals_wrong |= free_valid && line_c1.valid && free_index == line_c1.index[IndexW-1:0];
    internals_wrong |= stage_valid_q != stage_valid;
    internals_wrong |= stage_index_q != stage_index;
    for (int stage = 0; stage < 4; stage++) begin
      internals_wrong |= stage_valid_q[stage]
          && stage_epoch_q[stage] != epoch[stage_index_q[stage]];
    end
    internals_wrong |= u_dut.u_hazard_cam.link_index_q != stage_index[2];
    internals_wrong |= u_dut.index_c3_q != stage_index[3];
    internals_wrong |= u_dut.index_c4_q != stage_index[4];
    internals_wrong |= u_dut.decision_index_q != stage_index[5];
    internals_wrong |= stage_valid[5] && u_dut.decision_onehot_q != ENTRIES'(1) << stage_index[5];
    internals_wrong |= commit_pulse
        != (shadow_locked && !u_dut.u_bss_write_tracker_formal_checker.locked_q);
    internals_wrong |= u_dut.drained_q != u_dut.u_bss_write_tracker_formal_checker.drained_q;
    internals_wrong |= u_dut.blocked_seen_q != blocked_last_q;
    internals_wrong |= mm_pick_valid_c7 && u_dut.mem_pick_epoch_q != epoch[pick_c7.tag[IndexW-1:0]];
    internals_wrong |= u_dut.final_count_q
        != u_dut.u_bss_write_tracker_formal_checker.final_count_q;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      logic [IndexW:0] waiting;
      waiting = (IndexW + 1)'(line_c1.valid && line_c1.epoch == bank[0]);
      for (int slot = 0; slot < NUM_PORTS; slot++) begin
        waiting += (IndexW + 1)'(slot < int'(held_count_q) && held_epoch_q[slot] == bank[0]);
      end
      internals_wrong |= u_dut.u_bss_write_tracker_formal_checker.waiting_q[bank] != waiting;
    end
    for (int entry = 0; entry < ENTRIES; entry++) begin
      logic old;
      internals_wrong |= active[entry] && u_dut.info_q[entry].epoch != epoch[entry];
      internals_wrong |= active[entry]
          && u_dut.u_retire.port_q[entry] != u_dut.u_bss_write_tracker_formal_checker.port_q[entry];
      old = u_dut.u_bss_write_tracker_formal_checker.locked_q
          && epoch[entry] != u_dut.u_bss_write_tracker_formal_checker.active_bank_q;
      if (u_dut.u_bss_write_tracker_formal_checker.decided_q[entry] && !landed[entry]) begin
        internals_wrong |= u_dut.old_q[entry] != old;
        internals_wrong |= u_dut.blocked_q[entry] != (old
            && u_dut.channel_q[entry] != ChannelW'(MemChannel)
            && (u_dut.u_bss_write_tracker_formal_checker.shrink_q[u_dut.info_q[entry].partition]
            || drained_channel[u_dut.channel_q[entry]]));
      end
    end
    internals_wrong |= u_dut.u_egress_sched.pick_above_q
        != u_dut.u_egress_sched.u_channel_arbiter.above_winner_q;
    for (int channel = 0; channel < Channels; channel++) begin
      logic [IndexW-1:0] head;
      logic nonempty;
      logic under_limit;
      logic pickable;
      head = u_dut.u_egress_sched.head_q[channel];
      nonempty = u_dut.u_egress_sched.nonempty_q[channel];
      if (channel == MemChannel) begin
        under_limit = int'(u_dut.u_egress_sched.mem_count_q) < MEM_LIMIT;
      end else begin
        under_limit = int'(u_dut.u_egress_sched.slice_count_q[channel%SLICES]) < SLICE_LIMIT;
      end
      pickable = nonempty && !u_dut.blocked_q[head] && !u_dut.u_egress_sched.parked_q[channel]
          && under_limit;
      internals_wrong |= u_dut.u_egress_sched.held_q[channel]
          != (nonempty && (u_dut.hold_vector[head] || u_dut.blocked_seen_q[head]));
      internals_wrong |= u_dut.u_egress_sched.pickable_q[channel] != pickable;
      internals_wrong |= u_dut.u_egress_sched.pickable_old_q[channel]
          != (pickable && u_dut.old_q[head]);
      internals_wrong |= nonempty && head != u_dut.u_egress_sched.tail_q[channel]
          && u_dut.u_egress_sched.second_q[channel] != u_dut.u_egress_sched.next_q[head];
    end
  end

  formal_internals_invariant :
  assert property (@(posedge clk) disable iff (!rst_n) !internals_wrong);

  // PICK PAYLOAD
  // The decision RAM holds the partition of every decided entry, and a pick
  // delivers the partition of its own entry. The partition is the upper
  // field of the RAM row, above the way mask.
  logic payload_wrong;

  always_comb begin
    payload_wrong = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (u_dut.u_bss_write_tracker_formal_checker.decided_q[entry]) begin
        payload_wrong |= u_dut.u_decision_payload.g_flops.memory_q[entry][WAY_W+:PARTITION_W]
            != u_dut.info_q[entry].partition;
      end
    end
    payload_wrong |= (|sp_pick_valid_c7 || mm_pick_valid_c7)
        && pick_c7.partition != u_dut.info_q[pick_c7.tag[IndexW-1:0]].partition;
  end

  formal_payload_invariant :
  assert property (@(posedge clk) disable iff (!rst_n) !payload_wrong);

  // REACHED SCENARIOS
  // Covered in their own task, to show that the proof reaches NACK reissue,
  // redirects and the restart request.
  logic [ENTRIES-1:0] nacked_seen_q;
  logic [ENTRIES-1:0] redirected_seen_q;
  logic [IndexW-1:0] pick_tag;
  logic restart_acked;

  assign pick_tag = pick_c7.tag[IndexW-1:0];

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      nacked_seen_q <= '0;
      redirected_seen_q <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (line_c1.valid && line_c1.index[IndexW-1:0] == IndexW'(entry)) begin
          nacked_seen_q[entry] <= 1'b0;
          redirected_seen_q[entry] <= 1'b0;
        end else begin
          for (int slice = 0; slice < SLICES; slice++) begin
            if (answer_nack[slice] && queue_q[slice][0] == IndexW'(entry)) begin
              nacked_seen_q[entry] <= 1'b1;
            end
          end
          if (u_dut.redirect_vector[entry]) begin
            redirected_seen_q[entry] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    restart_acked = 1'b0;
    for (int slice = 0; slice < SLICES; slice++) begin
      restart_acked |= answer[slice] && !answer_nack[slice] && restart_q[slice][0];
    end
  end

  formal_cover_nack_reissued :
  cover property (@(posedge clk) disable iff (!rst_unit_n)
      mm_pick_valid_c7 && nacked_seen_q[pick_tag] && (nearest[pick_tag] & nacked_seen_q) != '0);

  formal_cover_redirect_reissued :
  cover property (@(posedge clk) disable iff (!rst_unit_n)
      mm_pick_valid_c7 && redirected_seen_q[pick_tag]);

  formal_cover_restart_acked :
  cover property (@(posedge clk) disable iff (!rst_unit_n) restart_acked);

  formal_cover_full :
  cover property (@(posedge clk) disable iff (!rst_unit_n) !free_valid && &active);

  formal_cover_two_accepts :
  cover property (@(posedge clk) disable iff (!rst_unit_n) &accept_valid);

  formal_cover_held_old_epoch :
  cover property (@(posedge clk) disable iff (!rst_unit_n)
      take_valid_c0 && held_count_q != '0 && held_epoch_q[0] != active_bank);

  // DESIGN
  /* verilator lint_off PINCONNECTEMPTY */
  bss_write_tracker #(
      .ENTRIES    (ENTRIES),
      .SLICES     (SLICES),
      .SLICE_LIMIT(SLICE_LIMIT),
      .MEM_LIMIT  (MEM_LIMIT)
  ) u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ing_trk_take_valid_c0    (take_valid_c0),
      .ing_trk_accept_valid     (accept_valid),
      .ing_trk_line_c1          (line_c1),
      .trk_ing_free_valid       (free_valid),
      .trk_ing_free_index       (free_index),
      .trk_ing_retire           (retire),
      .cls_trk_decision_c5      (decision_c5),
      .rcf_trk_active_bank      (active_bank),
      .rcf_trk_shadow_locked    (shadow_locked),
      .rcf_trk_commit           (commit_pulse),
      .rcf_trk_shrink           (shrink),
      .trk_rcf_inflight_count   (inflight_count),
      .sp_trk_ready             (sp_ready),
      .mm_trk_ready             (mm_ready),
      .trk_dbuf_read_valid_c6   (),
      .trk_dbuf_read_index_c6   (),
      .trk_sp_pick_valid_c7     (sp_pick_valid_c7),
      .trk_mm_pick_valid_c7     (mm_pick_valid_c7),
      .trk_all_pick_c7          (pick_c7),
      .sp_trk_ack               (sp_ack),
      .sp_trk_nack              (sp_nack),
      .mm_trk_b_valid           (mm_b_valid),
      .mm_trk_b_index           (mm_b_index),
      .mm_trk_b_resp            (mm_b_resp),
      .trk_cls_nack_credit      (),
      .trk_cls_redirect_credit  (),
      .trk_rgs_stash            (),
      .trk_rgs_nack_fallback    (),
      .trk_rgs_redirect_fallback(),
      .trk_evt_mem              (),
      .trk_rgt_pending          (),
      .trk_rgt_retire           (),
      .trk_rgt_line_addr        ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
