// Ownership, order and progress of bss_write_tracker against its pins, proved formally.
module bss_write_tracker_formal_checker
  import bss_pkg::*;
#(
    parameter int ENTRIES = NUM_ENTRIES,
    parameter int SLICES = NUM_SLICES,
    parameter int RESPONSE_BOUND = 0,  // 0 leaves the landing bound unchecked
    parameter int LAND_BOUND = 255,
    parameter int REPORT_BOUND = ENTRIES + 2,
    parameter bit DEEP_CHECKS = 1'b0,  // order record lemmas, for the proof
    localparam int IndexW = $clog2(ENTRIES),
    localparam int ChannelW = $clog2(SLICES + 1)
) (
    input logic clk,
    input logic rst_n,

    // INGRESS
    input logic          [NUM_PORTS-1:0] accept_valid,
    input logic                          free_valid,
    input logic          [   IndexW-1:0] free_index,
    // Only the fields that identify a line and its order are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input line_t                         line_c1,
    /* verilator lint_on UNUSEDSIGNAL */
    input retire_event_t [          1:0] retire,

    // CLASSIFY AND RECONFIGURATION
    /* verilator lint_off UNUSEDSIGNAL */
    input decision_t                                decision_c5,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                     active_bank,
    input logic                                     shadow_locked,
    input logic      [NUM_PARTITIONS-1:0]           shrink,
    input logic      [     NUM_BANKS-1:0][IndexW:0] inflight_count,

    // EGRESS
    input logic         [SLICES-1:0] sp_ready,
    input logic                      mm_ready,
    input logic         [SLICES-1:0] sp_pick_valid_c7,
    input logic                      mm_pick_valid_c7,
    /* verilator lint_off UNUSEDSIGNAL */
    input pick_t                     pick_c7,
    /* verilator lint_on UNUSEDSIGNAL */
    input index_event_t [SLICES-1:0] sp_ack,
    input index_event_t [SLICES-1:0] sp_nack,
    input logic                      mm_b_valid,
    input logic         [IndexW-1:0] mm_b_index,

    // ENTRY STATE AND LISTS
    input entry_state_e [ENTRIES-1:0]               state,
    input logic         [ENTRIES-1:0][ChannelW-1:0] channel,
    input logic         [ENTRIES-1:0]               report,
    input logic         [ENTRIES-1:0]               redirect,
    input logic         [   SLICES:0]               list_nonempty,
    input logic         [   SLICES:0][  IndexW-1:0] list_head,
    input logic         [   SLICES:0][  IndexW-1:0] list_tail,
    input logic         [ENTRIES-1:0][  IndexW-1:0] entry_next
);

  localparam int Channels = SLICES + 1;
  localparam logic [ChannelW-1:0] MemChannel = ChannelW'(SLICES);
  localparam int AgeW = $clog2(LAND_BOUND + 2);
  localparam int ReportAgeW = $clog2(REPORT_BOUND + 2);
  localparam int ResponseAgeW = $clog2(RESPONSE_BOUND + 2);

  // PIN EVENTS
  logic delivered;
  logic [ChannelW-1:0] pick_channel;
  logic [ENTRIES-1:0] alloc_now;
  logic [ENTRIES-1:0] decide_now;
  logic [ENTRIES-1:0] deliver_now;
  logic [ENTRIES-1:0] land_now;
  logic [ENTRIES-1:0] nack_now;
  logic [ENTRIES-1:0] final_now;  // ACK event, or delivery to memory
  logic [ENTRIES-1:0][ChannelW-1:0] land_channel;

  always_comb begin
    delivered = |sp_pick_valid_c7 || mm_pick_valid_c7;
    pick_channel = MemChannel;
    for (int slice = 0; slice < SLICES; slice++) begin
      if (sp_pick_valid_c7[slice]) begin
        pick_channel = ChannelW'(slice);
      end
    end

    alloc_now = '0;
    decide_now = '0;
    deliver_now = '0;
    land_now = '0;
    nack_now = '0;
    final_now = '0;
    land_channel = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      alloc_now[entry]   = line_c1.valid && line_c1.index[IndexW-1:0] == IndexW'(entry);
      decide_now[entry]  = decision_c5.valid && decision_c5.index[IndexW-1:0] == IndexW'(entry);
      deliver_now[entry] = delivered && pick_c7.tag == INDEX_W'(entry);
      if (mm_b_valid && mm_b_index == IndexW'(entry)) begin
        land_now[entry] = 1'b1;
        land_channel[entry] = MemChannel;
      end
      for (int slice = 0; slice < SLICES; slice++) begin
        if (sp_ack[slice].valid && sp_ack[slice].index[IndexW-1:0] == IndexW'(entry)) begin
          land_now[entry] = 1'b1;
          final_now[entry] = 1'b1;
          land_channel[entry] = ChannelW'(slice);
        end
        if (sp_nack[slice].valid && sp_nack[slice].index[IndexW-1:0] == IndexW'(entry)) begin
          nack_now[entry] = 1'b1;
        end
      end
      final_now[entry] |= deliver_now[entry] && pick_channel == MemChannel;
    end
  end

  // SHADOW ENTRIES
  // Kept from the pins, except that the checker takes the retire report and
  // the redirect of each entry from the tracker, because neither names an
  // entry at the pins.
  logic [ENTRIES-1:0] active_q;  // from the C1 line to the retire report
  logic [ENTRIES-1:0] decided_q;
  logic [ENTRIES-1:0] landed_q;
  logic [ENTRIES-1:0] outstanding_q;  // delivered and not yet answered
  logic [ENTRIES-1:0] nacked_q;  // NACK event in the last cycle
  logic [ENTRIES-1:0] moved_q;  // NACKed or redirected to memory
  logic [ENTRIES-1:0] epoch_q;
  logic [ENTRIES-1:0][ChannelW-1:0] decided_channel_q;
  logic [ENTRIES-1:0][ChannelW-1:0] outstanding_channel_q;
  logic [ENTRIES-1:0][PORT_W-1:0] port_q;
  logic [ENTRIES-1:0][AXI_ID_W-1:0] awid_q;
  logic [ENTRIES-1:0][LINE_ADDR_W-1:0] line_addr_q;
  logic [1:0][ENTRIES-1:0][ENTRIES-1:0] pred_kind_q;  // older unlanded, 0 by ID, 1 by line
  logic [ENTRIES-1:0][ENTRIES-1:0] pred_q;
  logic [1:0][ENTRIES-1:0] ordered_new;
  logic [NUM_BANKS-1:0][IndexW:0] inflight_q;
  logic [NUM_BANKS-1:0][IndexW:0] final_count_q;  // paths made final in the last cycle
  logic [NUM_BANKS-1:0][IndexW:0] waiting_q;  // accepted lines not yet in C1

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      ordered_new[0][entry] = active_q[entry] && !landed_q[entry] && !land_now[entry]
          && port_q[entry] == line_c1.port && awid_q[entry] == line_c1.awid;
      ordered_new[1][entry] = active_q[entry] && !landed_q[entry] && !land_now[entry]
          && line_addr_q[entry] == line_c1.line_addr;
      pred_q[entry] = pred_kind_q[0][entry] | pred_kind_q[1][entry];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
      decided_q <= '0;
      landed_q <= '0;
      outstanding_q <= '0;
      nacked_q <= '0;
      moved_q <= '0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        pred_kind_q[0][entry] <= '0;
        pred_kind_q[1][entry] <= '0;
      end
    end else begin
      nacked_q <= nack_now;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        for (int other = 0; other < ENTRIES; other++) begin
          if (land_now[other]) begin
            pred_kind_q[0][entry][other] <= 1'b0;
            pred_kind_q[1][entry][other] <= 1'b0;
          end
        end
        if (alloc_now[entry]) begin
          active_q[entry] <= 1'b1;
          decided_q[entry] <= 1'b0;
          landed_q[entry] <= 1'b0;
          outstanding_q[entry] <= 1'b0;
          moved_q[entry] <= 1'b0;
          pred_kind_q[0][entry] <= ordered_new[0];
          pred_kind_q[1][entry] <= ordered_new[1];
        end else begin
          if (report[entry]) begin
            active_q[entry]  <= 1'b0;
            decided_q[entry] <= 1'b0;
            landed_q[entry]  <= 1'b0;
            moved_q[entry]   <= 1'b0;
          end
          if (decide_now[entry] && !report[entry]) begin
            decided_q[entry] <= 1'b1;
          end
          if (land_now[entry] && !report[entry]) begin
            landed_q[entry] <= 1'b1;
          end
          if (deliver_now[entry]) begin
            outstanding_q[entry] <= 1'b1;
          end else if (land_now[entry] || nack_now[entry]) begin
            outstanding_q[entry] <= 1'b0;
          end
          if ((nack_now[entry] || redirect[entry]) && !report[entry]) begin
            moved_q[entry] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (alloc_now[entry]) begin
        epoch_q[entry] <= line_c1.epoch;
        port_q[entry] <= line_c1.port;
        awid_q[entry] <= line_c1.awid;
        line_addr_q[entry] <= line_c1.line_addr;
      end
      if (decide_now[entry]) begin
        decided_channel_q[entry] <= decision_c5.stash ? ChannelW'(decision_c5.slice) : MemChannel;
      end
      if (deliver_now[entry]) begin
        outstanding_channel_q[entry] <= pick_channel;
      end
    end
  end

  // CLASSIFY LATENCY
  // Every C1 line gets its decision exactly four cycles later.
  logic [5:2] stage_valid_q;
  logic [5:2][IndexW-1:0] stage_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
      stage_index_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[4:2], line_c1.valid};
      stage_index_q <= {stage_index_q[4:2], line_c1.index[IndexW-1:0]};
    end
  end

  formal_decision_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      decision_c5.valid == stage_valid_q[5]
      && (!decision_c5.valid || decision_c5.index[IndexW-1:0] == stage_index_q[5]))
  else $error("decision for entry %0d out of its fixed latency", decision_c5.index);

  // SHADOW CONSISTENCY
  // These hold the induction of the properties below.
  logic classify_wrong;
  logic shadow_wrong;
  logic inflight_wrong;

  always_comb begin
    classify_wrong = 1'b0;
    for (int stage = 2; stage <= 5; stage++) begin
      if (stage_valid_q[stage]) begin
        classify_wrong |= !active_q[stage_index_q[stage]] || decided_q[stage_index_q[stage]];
        for (int later = stage + 1; later <= 5; later++) begin
          classify_wrong |= stage_valid_q[later] && stage_index_q[later] == stage_index_q[stage];
        end
      end
    end
    for (int entry = 0; entry < ENTRIES; entry++) begin
      classify_wrong |= active_q[entry] && !decided_q[entry]
          && !(|(stage_valid_q & {stage_index_q[5] == IndexW'(entry),
          stage_index_q[4] == IndexW'(entry), stage_index_q[3] == IndexW'(entry),
          stage_index_q[2] == IndexW'(entry)}));
      classify_wrong |= active_q[entry] && line_c1.valid
          && line_c1.index[IndexW-1:0] == IndexW'(entry);
    end
  end

  always_comb begin
    shadow_wrong = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (!active_q[entry]) begin
        shadow_wrong |= decided_q[entry] || landed_q[entry] || outstanding_q[entry]
            || nacked_q[entry] || pred_q[entry] != '0;
      end
      if (!decided_q[entry]) begin
        shadow_wrong |= landed_q[entry] || moved_q[entry];
      end
      if (landed_q[entry] || !decided_q[entry]) begin
        shadow_wrong |= outstanding_q[entry] || nacked_q[entry];
      end
      shadow_wrong |= outstanding_q[entry] && nacked_q[entry];
      shadow_wrong |= decided_q[entry] && decided_channel_q[entry] > MemChannel;
      shadow_wrong |= outstanding_q[entry] && outstanding_channel_q[entry] > MemChannel;
      shadow_wrong |= nacked_q[entry] && !moved_q[entry];
      shadow_wrong |= outstanding_q[entry] && outstanding_channel_q[entry] != MemChannel
          && (moved_q[entry] || outstanding_channel_q[entry] != decided_channel_q[entry]);
      shadow_wrong |= pred_q[entry][entry];
    end
  end

  always_comb begin
    inflight_wrong = 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      logic [IndexW:0] count;
      count = waiting_q[bank] + final_count_q[bank];
      for (int entry = 0; entry < ENTRIES; entry++) begin
        count += (IndexW + 1)'(active_q[entry] && !landed_q[entry] && epoch_q[entry] == bank[0]
            && !(outstanding_q[entry] && outstanding_channel_q[entry] == MemChannel));
      end
      inflight_wrong |= inflight_q[bank] != count;
    end
  end

  formal_classify_pending :
  assert property (@(posedge clk) disable iff (!rst_n) !classify_wrong)
  else $error("an allocated entry is not waiting for exactly one decision");

  formal_shadow_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) !shadow_wrong)
  else $error("the checker's own record of the entries is inconsistent");

  formal_inflight_lines :
  assert property (@(posedge clk) disable iff (!rst_n) !inflight_wrong)
  else
    $error(
        "lines in flight %0d, %0d differ from the entries not yet final",
        inflight_q[0],
        inflight_q[1]
    );

  // The acceptance order of unlanded entries costs a cube of the entry count
  // per cycle, so simulation leaves it to the proof.
  if (DEEP_CHECKS) begin : g_order_record
    logic order_record_wrong;

    always_comb begin
      order_record_wrong = 1'b0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        for (int other = 0; other < ENTRIES; other++) begin
          if (pred_q[entry][other]) begin
            order_record_wrong |= !active_q[other] || landed_q[other] || pred_q[other][entry];
          end
          if (other != entry && active_q[entry] && active_q[other] && !landed_q[entry]
              && !landed_q[other]) begin
            order_record_wrong |= (port_q[entry] == port_q[other] && awid_q[entry] == awid_q[other])
                != (pred_kind_q[0][entry][other] || pred_kind_q[0][other][entry]);
            order_record_wrong |= (line_addr_q[entry] == line_addr_q[other])
                != (pred_kind_q[1][entry][other] || pred_kind_q[1][other][entry]);
            for (int third = 0; third < ENTRIES; third++) begin
              for (int kind = 0; kind < 2; kind++) begin
                order_record_wrong |= pred_kind_q[kind][entry][other]
                    && pred_kind_q[kind][other][third] && !pred_kind_q[kind][entry][third];
              end
            end
          end
        end
      end
    end

    formal_order_record :
    assert property (@(posedge clk) disable iff (!rst_n) !order_record_wrong)
    else $error("the checker's acceptance order of unlanded entries is inconsistent");
  end

  // NOTHING LOST OR DUPLICATED
  logic pick_unready;
  logic pick_wrong_channel;
  logic land_wrong;
  logic report_early;
  logic alloc_busy;

  always_comb begin
    pick_unready = delivered && deliver_now == '0;
    pick_wrong_channel = 1'b0;
    land_wrong = 1'b0;
    report_early = 1'b0;
    alloc_busy = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (deliver_now[entry]) begin
        pick_unready |= !active_q[entry] || !decided_q[entry] || landed_q[entry]
            || outstanding_q[entry] || nacked_q[entry];
        pick_wrong_channel |= (pick_channel == MemChannel)
            ? !(moved_q[entry] || decided_channel_q[entry] == MemChannel)
            : (moved_q[entry] || decided_channel_q[entry] != pick_channel);
      end
      if (land_now[entry] || nack_now[entry]) begin
        land_wrong |= !active_q[entry] || landed_q[entry] || !outstanding_q[entry]
            || (land_now[entry] && outstanding_channel_q[entry] != land_channel[entry]);
      end
      if (report[entry]) begin
        report_early |= !active_q[entry] || !landed_q[entry];
      end
      if (alloc_now[entry]) begin
        alloc_busy |= active_q[entry];
      end
    end
  end

  formal_one_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      ({sp_pick_valid_c7, mm_pick_valid_c7} & ({sp_pick_valid_c7, mm_pick_valid_c7} - 1'b1)) == '0)
  else $error("more than one pick in a cycle");

  formal_pick_once :
  assert property (@(posedge clk) disable iff (!rst_n) !pick_unready)
  else $error("entry %0d picked while undecided, outstanding or landed", pick_c7.tag);

  formal_pick_channel :
  assert property (@(posedge clk) disable iff (!rst_n) !pick_wrong_channel)
  else $error("entry %0d picked for channel %0d", pick_c7.tag, pick_channel);

  formal_land_once :
  assert property (@(posedge clk) disable iff (!rst_n) !land_wrong)
  else $error("response for an entry that is not outstanding on that channel");

  formal_report_once :
  assert property (@(posedge clk) disable iff (!rst_n) !report_early)
  else $error("retire report for an entry that has not landed, or a second one");

  formal_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc_busy)
  else $error("line allocated into busy entry %0d", line_c1.index);

  formal_free_index_free :
  assert property (@(posedge clk) disable iff (!rst_n) !free_valid || !active_q[free_index])
  else $error("free index %0d names a busy entry", free_index);

  // RETIRE REPORT AT THE PINS
  logic [1:0] reported_q;
  logic [ENTRIES-1:0] report_rest;

  always_comb begin
    report_rest = report & (report - 1'b1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reported_q <= '0;
    end else begin
      reported_q <= {report_rest != '0, report != '0};
    end
  end

  formal_report_at_pins :
  assert property (@(posedge clk) disable iff (!rst_n)
      (report_rest & (report_rest - 1'b1)) == '0
      && retire[0].valid == reported_q[0] && retire[1].valid == reported_q[1])
  else $error("retire events do not match the entries reported");

  // Each retire event goes to the port of a reported entry, in either order.
  logic [NUM_PORTS-1:0][1:0] reported_ports_d;
  logic [NUM_PORTS-1:0][1:0] reported_ports_q;
  logic [NUM_PORTS-1:0][1:0] retire_ports;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      reported_ports_d[port] = '0;
      retire_ports[port] = '0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        reported_ports_d[port] += 2'(report[entry] && port_q[entry] == PORT_W'(port));
      end
      for (int slot = 0; slot < 2; slot++) begin
        retire_ports[port] += 2'(retire[slot].valid && retire[slot].port == PORT_W'(port));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reported_ports_q <= '0;
    end else begin
      reported_ports_q <= reported_ports_d;
    end
  end

  formal_retire_port :
  assert property (@(posedge clk) disable iff (!rst_n) retire_ports == reported_ports_q)
  else
    $error("retire events name ports %p, the reported entries %p", retire_ports, reported_ports_q);

  // ORDER
  // A pick finds every unlanded older entry of its ID or line already sent
  // on its own channel, and a landing finds none unlanded.
  logic pick_out_of_order;
  logic land_out_of_order;

  always_comb begin
    pick_out_of_order = 1'b0;
    land_out_of_order = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      for (int other = 0; other < ENTRIES; other++) begin
        if (deliver_now[entry] && pred_q[entry][other]
            && !(outstanding_q[other] && outstanding_channel_q[other] == pick_channel)) begin
          pick_out_of_order = 1'b1;
        end
        if (land_now[entry] && pred_q[entry][other]) begin
          land_out_of_order = 1'b1;
        end
      end
    end
  end

  formal_pick_order :
  assert property (@(posedge clk) disable iff (!rst_n) !pick_out_of_order)
  else $error("entry %0d picked ahead of an older entry of its ID or line", pick_c7.tag);

  formal_land_order :
  assert property (@(posedge clk) disable iff (!rst_n) !land_out_of_order)
  else $error("entry landed ahead of an older entry of its ID or line");

  // SHRUNK PARTITIONS
  // From the cycle after the commit pulse, no old-epoch stash of a shrunk
  // partition reaches a slice port while the old bank is locked.
  logic locked_q;
  logic active_bank_q;
  logic [NUM_PARTITIONS-1:0] shrink_q;
  logic shrunk_stash;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q <= 1'b0;
      active_bank_q <= 1'b0;
      shrink_q <= '0;
    end else begin
      locked_q <= shadow_locked;
      active_bank_q <= active_bank;
      shrink_q <= shrink;
    end
  end

  assign shrunk_stash = delivered && pick_channel != MemChannel && locked_q
      && epoch_q[pick_c7.tag[IndexW-1:0]] != active_bank_q && shrink_q[pick_c7.partition];

  formal_no_shrunk_stash :
  assert property (@(posedge clk) disable iff (!rst_n) !shrunk_stash)
  else $error("old-epoch stash %0d of a shrunk partition sent to a slice", pick_c7.tag);

  // DRAINED PORTS
  // While the old bank is locked, a NACK event on a port stops every
  // old-epoch stash bound for it. The head flags see the drain two cycles
  // after the event, and the port is paused until then.
  logic [SLICES-1:0] drained_q;
  logic [SLICES-1:0] drained_seen_q;  // drained in the last cycle, which was locked
  logic [SLICES-1:0] drained_seen_delayed_q;
  logic drained_stash;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained_q <= '0;
      drained_seen_q <= '0;
      drained_seen_delayed_q <= '0;
    end else begin
      for (int slice = 0; slice < SLICES; slice++) begin
        drained_q[slice] <= shadow_locked
            && (drained_q[slice] || (sp_nack[slice].valid && locked_q));
      end
      drained_seen_q <= shadow_locked ? drained_q : '0;
      drained_seen_delayed_q <= drained_seen_q;
    end
  end

  always_comb begin
    drained_stash = 1'b0;
    for (int slice = 0; slice < SLICES; slice++) begin
      drained_stash |= sp_pick_valid_c7[slice] && drained_seen_delayed_q[slice] && locked_q
          && epoch_q[pick_c7.tag[IndexW-1:0]] != active_bank_q;
    end
  end

  formal_no_drained_stash :
  assert property (@(posedge clk) disable iff (!rst_n) !drained_stash)
  else $error("old-epoch stash %0d sent to a slice after its port drained", pick_c7.tag);

  // IN-FLIGHT COUNT
  // Lines count from the W handshake until the path is final, in the bank
  // active at the handshake, which is the epoch of the line. A final path
  // leaves the count a cycle after its event. Lines accepted and not yet in
  // C1 are counted apart until their C1 line names the entry and epoch.
  logic [NUM_BANKS-1:0][IndexW:0] final_count_d;
  logic [NUM_BANKS-1:0][IndexW:0] accept_count;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      accept_count[bank] = '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        accept_count[bank] += (IndexW + 1)'(accept_valid[port] && active_bank == bank[0]);
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      final_count_d[bank] = '0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        final_count_d[bank] += (IndexW + 1)'(final_now[entry] && epoch_q[entry] == bank[0]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_count_q <= '0;
      inflight_q <= '0;
      waiting_q <= '0;
    end else begin
      final_count_q <= final_count_d;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        inflight_q[bank] <= inflight_q[bank] - final_count_q[bank] + accept_count[bank];
        waiting_q[bank] <= waiting_q[bank] + accept_count[bank]
            - (IndexW + 1)'(line_c1.valid && line_c1.epoch == bank[0]);
      end
    end
  end

  formal_inflight_exact :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_count == inflight_q)
  else
    $error(
        "in-flight counts %0d, %0d differ from the lines in flight %0d, %0d",
        inflight_count[0],
        inflight_count[1],
        inflight_q[0],
        inflight_q[1]
    );

  // ENTRY STATE
  logic state_wrong;

  always_comb begin
    state_wrong = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      logic [ChannelW-1:0] bound;
      bound = moved_q[entry] ? MemChannel : decided_channel_q[entry];
      if (!active_q[entry]) begin
        state_wrong |= state[entry] != ENTRY_FREE;
      end else if (!decided_q[entry]) begin
        state_wrong |= state[entry] != ENTRY_CLASSIFY;
      end else if (landed_q[entry]) begin
        state_wrong |= state[entry] != ENTRY_RETIRED;
      end else if (outstanding_q[entry] || nacked_q[entry]) begin
        state_wrong |= state[entry] != ENTRY_ISSUED;
        state_wrong |= outstanding_q[entry] && channel[entry] != outstanding_channel_q[entry];
      end else begin
        state_wrong |= state[entry] != ENTRY_PARKED && state[entry] != ENTRY_LISTED;
        state_wrong |= channel[entry] != bound;
      end
    end
  end

  formal_state_matches :
  assert property (@(posedge clk) disable iff (!rst_n) !state_wrong)
  else $error("an entry state disagrees with the events seen at the pins");

  // CHANNEL LISTS
  // Every list, walked from its head, is one chain that ends at its tail and
  // holds exactly the listed entries of its channel. The entry delivered in
  // this cycle is still listed but has left its list.
  logic lists_wrong;

  always_comb begin
    lists_wrong = 1'b0;
    for (int list = 0; list < Channels; list++) begin
      logic [ENTRIES-1:0] members;
      logic [ENTRIES-1:0] walked;
      logic [IndexW-1:0] cursor;
      logic done;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        members[entry] = state[entry] == ENTRY_LISTED && channel[entry] == ChannelW'(list)
            && !deliver_now[entry];
      end
      walked = '0;
      done   = !list_nonempty[list];
      cursor = list_head[list];
      for (int step = 0; step < ENTRIES; step++) begin
        if (!done) begin
          if (walked[cursor]) begin
            lists_wrong = 1'b1;
            done = 1'b1;
          end else begin
            walked[cursor] = 1'b1;
            if (cursor == list_tail[list]) begin
              done = 1'b1;
            end else begin
              cursor = entry_next[cursor];
            end
          end
        end
      end
      lists_wrong |= !done || walked != members;
    end
  end

  formal_lists_are_chains :
  assert property (@(posedge clk) disable iff (!rst_n) !lists_wrong)
  else $error("a channel list is not one chain of the listed entries of its channel");

  // RETIRE REPORT BOUND
  logic [ENTRIES-1:0][ReportAgeW-1:0] report_age_q;
  logic report_late;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_age_q <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (!active_q[entry] || !landed_q[entry] || report[entry]) begin
          report_age_q[entry] <= '0;
        end else if (int'(report_age_q[entry]) <= REPORT_BOUND) begin
          report_age_q[entry] <= report_age_q[entry] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    report_late = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      report_late |= int'(report_age_q[entry]) > REPORT_BOUND;
    end
  end

  formal_report_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !report_late)
  else $error("a landed entry waited more than %0d cycles for its retire report", REPORT_BOUND);

  // LANDING BOUND
  // An entry lands within LAND_BOUND cycles of its C1 line, counting only
  // cycles in which every port is ready or in a NACK pause and no answer is
  // older than RESPONSE_BOUND cycles.
  if (RESPONSE_BOUND > 0) begin : g_progress
    logic [SLICES-1:0] pause_q;
    logic [ENTRIES-1:0][ResponseAgeW-1:0] response_age_q;
    logic [ENTRIES-1:0][AgeW-1:0] age_q;
    logic willing;
    logic land_late;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pause_q <= '0;
        response_age_q <= '0;
      end else begin
        for (int slice = 0; slice < SLICES; slice++) begin
          logic busy;
          busy = 1'b0;
          for (int entry = 0; entry < ENTRIES; entry++) begin
            busy |= outstanding_q[entry] && outstanding_channel_q[entry] == ChannelW'(slice)
                && !land_now[entry] && !nack_now[entry];
          end
          if (sp_nack[slice].valid) begin
            pause_q[slice] <= 1'b1;
          end else if (!busy) begin
            pause_q[slice] <= 1'b0;
          end
        end
        for (int entry = 0; entry < ENTRIES; entry++) begin
          if (!outstanding_q[entry] || land_now[entry] || nack_now[entry]) begin
            response_age_q[entry] <= '0;
          end else if (int'(response_age_q[entry]) <= RESPONSE_BOUND) begin
            response_age_q[entry] <= response_age_q[entry] + 1'b1;
          end
        end
      end
    end

    always_comb begin
      willing = mm_ready;
      for (int slice = 0; slice < SLICES; slice++) begin
        willing &= sp_ready[slice] || pause_q[slice] || sp_nack[slice].valid;
      end
      for (int entry = 0; entry < ENTRIES; entry++) begin
        willing &= int'(response_age_q[entry]) <= RESPONSE_BOUND;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        age_q <= '0;
      end else begin
        for (int entry = 0; entry < ENTRIES; entry++) begin
          if (alloc_now[entry] || !active_q[entry] || landed_q[entry] || land_now[entry]) begin
            age_q[entry] <= '0;
          end else if (willing && int'(age_q[entry]) <= LAND_BOUND) begin
            age_q[entry] <= age_q[entry] + 1'b1;
          end
        end
      end
    end

    always_comb begin
      land_late = 1'b0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        land_late |= int'(age_q[entry]) > LAND_BOUND;
      end
    end

    formal_land_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n) !land_late)
    else $error("an entry has not landed within %0d willing cycles", LAND_BOUND);
  end

endmodule
