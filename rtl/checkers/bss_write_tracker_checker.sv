// Ordering, pick and list assertions for bss_write_tracker.
module bss_write_tracker_checker
  import bss_pkg::*;
#(
    parameter int ENTRIES = NUM_ENTRIES,
    parameter int SLICES = NUM_SLICES,
    parameter int SLICE_LIMIT = SLICE_OUTSTANDING,
    parameter int MEM_LIMIT = MEM_OUTSTANDING,
    localparam int IndexW = $clog2(ENTRIES),
    localparam int Channels = SLICES + 1,
    localparam int ChannelW = $clog2(Channels),
    localparam int LinkW = IndexW + 4  // valid, index, on_channel, on_memory, same_slice
) (
    input logic clk,
    input logic rst_n,

    // PORTS
    input logic                                   ing_trk_take_valid_c0,
    input logic                                   line_valid_c1,
    input logic         [   IndexW-1:0]           line_index_c1,
    input logic                                   trk_ing_free_valid,
    input logic         [   IndexW-1:0]           trk_ing_free_index,
    input logic                                   decision_valid_c5,
    input logic         [   IndexW-1:0]           decision_index_c5,
    input logic         [   IndexW-1:0]           expected_index_c5,
    input logic         [   SLICES-1:0]           sp_trk_ready,
    input logic                                   mm_trk_ready,
    input logic         [   SLICES-1:0]           trk_sp_pick_valid_c7,
    input logic                                   trk_mm_pick_valid_c7,
    input logic         [   IndexW-1:0]           pick_tag_c7,
    input index_event_t [   SLICES-1:0]           sp_trk_ack,
    input index_event_t [   SLICES-1:0]           sp_trk_nack,
    input logic                                   mm_trk_b_valid,
    input logic         [   IndexW-1:0]           mm_trk_b_index,
    input logic                                   mem_pick_epoch,
    input logic                                   mem_pick_expected,
    input logic         [NUM_BANKS-1:0][IndexW:0] inflight_count,

    // ENTRY STATE
    input entry_state_e [        ENTRIES-1:0]               state_q,
    input logic         [        ENTRIES-1:0][ChannelW-1:0] channel_q,
    input logic         [ENTRIES*2*LinkW-1:0]               link_bits,
    input logic         [        ENTRIES-1:0]               hold_vector,
    input logic         [        ENTRIES-1:0]               blocked_vector,
    input logic         [        ENTRIES-1:0]               blocked_seen_vector,
    input logic         [        ENTRIES-1:0]               old_vector,

    // PICK
    input logic                pick_valid,
    input logic [  IndexW-1:0] pick_index,
    input logic [ChannelW-1:0] pick_channel,
    input logic                commit_pulse,
    input logic                settle_valid,
    input logic [ ENTRIES-1:0] settle_onehot,
    input logic                redirect_chosen,
    input logic [  IndexW-1:0] redirect_index,
    input logic                redirect_valid,
    input logic [ ENTRIES-1:0] redirect_applied,
    input logic [ ENTRIES-1:0] redirect_candidates,
    input logic                unpark_valid,
    input logic [  IndexW-1:0] unpark_index,
    input logic [ ENTRIES-1:0] unpark_applied,
    input logic [ ENTRIES-1:0] unpark_candidates,
    input logic                unpark_resolved,      // last choice applied or dropped
    input logic [         1:0] settle_on_channel,

    // LISTS
    input logic [Channels-1:0]             list_nonempty,
    input logic [Channels-1:0][IndexW-1:0] list_head,
    input logic [Channels-1:0][IndexW-1:0] list_tail,
    input logic [Channels-1:0][IndexW-1:0] list_second,
    input logic [Channels-1:0]             list_held,
    input logic [Channels-1:0]             list_parked,
    input logic [Channels-1:0]             list_pickable,
    input logic [Channels-1:0]             list_pickable_old,
    input logic [Channels-1:0]             pick_grant,
    input logic [ ENTRIES-1:0][IndexW-1:0] entry_next
);

  localparam logic [ChannelW-1:0] MemChannel = ChannelW'(SLICES);

  // The round robin passes every other entry at most once before it reaches
  // a waiting candidate. The bound counts choices that are applied or
  // dropped, because a stopped choice is kept for as long as its list parks
  // heads, which has no bound in cycles.
  localparam int UnparkWait = ENTRIES + 2;

  logic armed_q;
  logic take_q;
  logic [IndexW-1:0] take_index_q;
  logic [SLICES-1:0] sp_ready_q;
  logic mm_ready_q;
  logic [SLICES-1:0][7:0] slice_outstanding_q;
  logic [7:0] mem_outstanding_q;
  logic [ENTRIES-1:0] landed_q;
  longint unsigned sequence_q[ENTRIES];
  longint unsigned alloc_count_q;

  typedef logic [ENTRIES-1:0][1:0][LinkW-1:0] link_array_t;

  link_array_t link_q;
  logic [ENTRIES-1:0] land_now;
  logic [ENTRIES-1:0] ack_wrong;
  logic [ENTRIES-1:0] nack_wrong;
  logic b_wrong;
  logic link_wrong;
  logic lists_wrong;
  logic head_bits_wrong;
  logic delivered;
  logic pick_pred_away;
  logic twice_landed;
  logic redirect_unneeded;
  logic unpark_early;
  logic [ENTRIES-1:0][15:0] unpark_wait_q;
  logic unpark_starved;
  logic freed_unlanded;

  assign link_q = link_array_t'(link_bits);

  // PREVIOUS CYCLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      take_q <= 1'b0;
      take_index_q <= '0;
      sp_ready_q <= '0;
      mm_ready_q <= 1'b0;
    end else begin
      armed_q <= 1'b1;
      take_q <= ing_trk_take_valid_c0;
      take_index_q <= trk_ing_free_index;
      sp_ready_q <= sp_trk_ready;
      mm_ready_q <= mm_trk_ready;
    end
  end

  // ONE PICK, TO A READY PORT
  pick_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {trk_sp_pick_valid_c7, trk_mm_pick_valid_c7}
  ))
  else $error("more than one pick in a cycle");

  pick_slice_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q |-> (trk_sp_pick_valid_c7 & ~sp_ready_q) == '0)
  else
    $error(
        "pick to a slice port that was not ready: %b ready %b", trk_sp_pick_valid_c7, sp_ready_q
    );

  pick_mem_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q && trk_mm_pick_valid_c7 |-> mm_ready_q)
  else $error("pick to the memory port that was not ready");

  // The picked entry is off its list in the delivery cycle and turns ISSUED
  // at its end.
  pick_tag_delivered :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|trk_sp_pick_valid_c7 || trk_mm_pick_valid_c7)
      |-> state_q[pick_tag_c7] == ENTRY_LISTED
      && (!list_nonempty[channel_q[pick_tag_c7]] || list_head[channel_q[pick_tag_c7]] != pick_tag_c7))
  else $error("picked entry %0d is not leaving its list", pick_tag_c7);

  pick_tag_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|trk_sp_pick_valid_c7 || trk_mm_pick_valid_c7) |=> state_q[$past(
      pick_tag_c7
  )] == ENTRY_ISSUED)
  else $error("picked entry %0d did not turn issued", $past(pick_tag_c7));

  pick_not_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid && (pick_channel != MemChannel) |-> !blocked_vector[pick_index] && !commit_pulse)
  else $error("entry %0d picked for a slice while blocked by a shrink or a drain", pick_index);

  // A redirect chosen a cycle ahead applies exactly when its entry is still a
  // candidate.
  redirect_still_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
      redirect_valid == (redirect_chosen && redirect_candidates[redirect_index]))
  else $error("redirect of entry %0d disagrees with its candidate bit", redirect_index);

  // UNPARK
  // The predecessors are read from the entry states, not from the link flags
  // that the tracker keeps, so a late flag update is caught here.
  always_comb begin
    unpark_early = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      logic waiting;
      waiting = state_q[entry] != ENTRY_PARKED || blocked_vector[entry];
      for (int kind = 0; kind < 2; kind++) begin
        logic [IndexW-1:0] pred;
        logic placed;
        pred = link_q[entry][kind][LinkW-2:3];
        placed = (state_q[pred] == ENTRY_LISTED || state_q[pred] == ENTRY_ISSUED)
            && channel_q[pred] == channel_q[entry];
        waiting |= link_q[entry][kind][LinkW-1] && !placed;
      end
      unpark_early |= unpark_applied[entry] && waiting;
    end
  end

  unpark_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      unpark_applied
  ) && unpark_valid == (|unpark_applied) && (!unpark_valid || unpark_applied[unpark_index]))
  else $error("unpark of entry %0d does not match the applied vector", unpark_index);

  unpark_preds_placed :
  assert property (@(posedge clk) disable iff (!rst_n) !unpark_early)
  else $error("entry unparked while a predecessor is off its channel or it is blocked");

  // Bounded wait of an entry that stays ready, in choices of other entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unpark_wait_q <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (!unpark_candidates[entry] || unpark_applied[entry]) begin
          unpark_wait_q[entry] <= '0;
        end else if (unpark_resolved && unpark_wait_q[entry] != '1) begin
          unpark_wait_q[entry] <= unpark_wait_q[entry] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    unpark_starved = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      unpark_starved |= unpark_wait_q[entry] > 16'(UnparkWait);
    end
  end

  unpark_bounded_wait :
  assert property (@(posedge clk) disable iff (!rst_n) !unpark_starved)
  else $error("a ready entry saw more than %0d other unpark choices", UnparkWait);

  // A parked stash outside a shrunk partition is redirected only while a
  // predecessor sits on, or is bound for, another channel.
  always_comb begin
    redirect_unneeded = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      logic away;
      away = 1'b0;
      for (int kind = 0; kind < 2; kind++) begin
        logic [IndexW-1:0] pred;
        pred = link_q[entry][kind][LinkW-2:3];
        away |= link_q[entry][kind][LinkW-1] && channel_q[pred] != channel_q[entry];
      end
      redirect_unneeded |= redirect_applied[entry] && state_q[entry] == ENTRY_PARKED
          && !blocked_vector[entry] && !away;
    end
  end

  redirect_waits_elsewhere :
  assert property (@(posedge clk) disable iff (!rst_n) !redirect_unneeded)
  else $error("parked stash redirected with every predecessor bound for its own slice");

  // The epoch registered from the memory list head is the epoch of the entry
  // delivered to memory.
  mem_pick_epoch_delivered :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_mm_pick_valid_c7 |-> mem_pick_epoch == mem_pick_expected)
  else $error("memory pick of entry %0d carries the wrong epoch", pick_tag_c7);

  // IN-FLIGHT RANGE
  // A counted line holds an entry or waits in its port's holding register,
  // so both banks together never count more than that.
  logic [IndexW+1:0] inflight_total;

  always_comb begin
    inflight_total = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      inflight_total += (IndexW + 2)'(inflight_count[bank]);
    end
  end

  inflight_within_entries :
  assert property (@(posedge clk) disable iff (!rst_n) int'(inflight_total) <= ENTRIES + NUM_PORTS)
  else $error("%0d lines counted in flight, more than the entries and held lines", inflight_total);

  // OUTSTANDING LIMITS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_outstanding_q <= '0;
      mem_outstanding_q   <= '0;
    end else begin
      for (int slice = 0; slice < SLICES; slice++) begin
        slice_outstanding_q[slice] <= slice_outstanding_q[slice]
            + 8'(trk_sp_pick_valid_c7[slice])
            - 8'(sp_trk_ack[slice].valid || sp_trk_nack[slice].valid);
      end
      mem_outstanding_q <= mem_outstanding_q + 8'(trk_mm_pick_valid_c7) - 8'(mm_trk_b_valid);
    end
  end

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    slice_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        slice_outstanding_q[slice] <= 8'(unsigned'(SLICE_LIMIT)))
    else $error("slice %0d has %0d outstanding", slice, slice_outstanding_q[slice]);

    slice_response_expected :
    assert property (@(posedge clk) disable iff (!rst_n)
        sp_trk_ack[slice].valid || sp_trk_nack[slice].valid
        |-> slice_outstanding_q[slice] != '0)
    else $error("slice %0d answered with nothing outstanding", slice);

    slice_one_response :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(sp_trk_ack[slice].valid && sp_trk_nack[slice].valid))
    else $error("slice %0d sent ACK and NACK together", slice);
  end

  mem_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_outstanding_q <= 8'(unsigned'(MEM_LIMIT)))
  else $error("memory has %0d outstanding", mem_outstanding_q);

  // FREE INDEX AND ALLOCATION
  free_index_changes :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_trk_take_valid_c0 |=> !trk_ing_free_valid || trk_ing_free_index != take_index_q)
  else $error("free index %0d shown again after it was taken", take_index_q);

  free_index_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_ing_free_valid |-> state_q[trk_ing_free_index] == ENTRY_FREE)
  else $error("free index %0d names a busy entry", trk_ing_free_index);

  take_needs_free :
  assert property (@(posedge clk) disable iff (!rst_n) ing_trk_take_valid_c0 |-> trk_ing_free_valid)
  else $error("ingress took an index while none was free");

  line_follows_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q |-> line_valid_c1 == take_q
      && (!take_q || line_index_c1 == take_index_q))
  else $error("C1 line does not match the index taken in C0");

  decision_for_classify :
  assert property (@(posedge clk) disable iff (!rst_n)
      decision_valid_c5 |-> state_q[decision_index_c5] == ENTRY_CLASSIFY)
  else $error("decision for entry %0d that is not waiting for one", decision_index_c5);

  // The tracker takes the decision's entry from its own copy of the C1 index.
  decision_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      decision_valid_c5 |-> decision_index_c5 == expected_index_c5)
  else
    $error("decision for entry %0d where entry %0d was due", decision_index_c5, expected_index_c5);

  // RESPONSES NAME ISSUED ENTRIES
  always_comb begin
    ack_wrong  = '0;
    nack_wrong = '0;
    land_now   = '0;
    for (int slice = 0; slice < SLICES; slice++) begin
      logic [IndexW-1:0] acked;
      logic [IndexW-1:0] nacked;
      acked  = sp_trk_ack[slice].index[IndexW-1:0];
      nacked = sp_trk_nack[slice].index[IndexW-1:0];
      if (sp_trk_ack[slice].valid) begin
        land_now[acked] = 1'b1;
        ack_wrong[acked] = state_q[acked] != ENTRY_ISSUED
            || channel_q[acked] != ChannelW'(unsigned'(slice));
      end
      if (sp_trk_nack[slice].valid) begin
        nack_wrong[nacked] = state_q[nacked] != ENTRY_ISSUED
            || channel_q[nacked] != ChannelW'(unsigned'(slice));
      end
    end
    if (mm_trk_b_valid) begin
      land_now[mm_trk_b_index] = 1'b1;
    end
    b_wrong = mm_trk_b_valid
        && (state_q[mm_trk_b_index] != ENTRY_ISSUED || channel_q[mm_trk_b_index] != MemChannel);
  end

  responses_issued :
  assert property (@(posedge clk) disable iff (!rst_n) ack_wrong == '0 && nack_wrong == '0)
  else $error("slice response for an entry not issued on that slice");

  b_issued :
  assert property (@(posedge clk) disable iff (!rst_n) !b_wrong)
  else $error("memory B for entry %0d not issued on memory", mm_trk_b_index);

  // EXACTLY ONE LANDING PER ALLOCATION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landed_q <= '0;
      alloc_count_q <= 0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (line_valid_c1 && line_index_c1 == IndexW'(unsigned'(entry))) begin
          landed_q[entry]   <= 1'b0;
          sequence_q[entry] <= alloc_count_q;
        end else if (land_now[entry]) begin
          landed_q[entry] <= 1'b1;
        end
      end
      if (line_valid_c1) begin
        alloc_count_q <= alloc_count_q + 1;
      end
    end
  end

  always_comb begin
    twice_landed   = |(land_now & landed_q);
    freed_unlanded = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      freed_unlanded |= state_q[entry] == ENTRY_RETIRED && !landed_q[entry];
    end
  end

  land_once :
  assert property (@(posedge clk) disable iff (!rst_n) !twice_landed)
  else $error("an entry landed twice");

  retired_landed :
  assert property (@(posedge clk) disable iff (!rst_n) !freed_unlanded)
  else $error("an entry retired without landing");

  // RETIRE REPORT WAIT
  // The specification gives no bound on how long a landed entry waits for its
  // report. The reference model takes an entry as free 56 cycles after its
  // line lands, so every run checks that the report comes inside that. The
  // unit testbench, which lands many lines at once, has reached 40 cycles.
  localparam int RetireWaitLimit = 48;
  localparam int RetireWaitW = $clog2(RetireWaitLimit + 2);
  localparam logic [RetireWaitW-1:0] RetireWaitMax = RetireWaitW'(RetireWaitLimit);

  logic [ENTRIES-1:0][RetireWaitW-1:0] retired_cycles_q;
  logic retire_wait_long;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retired_cycles_q <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (state_q[entry] != ENTRY_RETIRED) begin
          retired_cycles_q[entry] <= '0;
        end else if (retired_cycles_q[entry] <= RetireWaitMax) begin
          retired_cycles_q[entry] <= retired_cycles_q[entry] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    retire_wait_long = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      retire_wait_long |= retired_cycles_q[entry] > RetireWaitMax;
    end
  end

  retire_report_wait :
  assert property (@(posedge clk) disable iff (!rst_n) !retire_wait_long)
  else $error("a landed entry waited more than %0d cycles for its retire report", RetireWaitLimit);

  alloc_from_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_valid_c1 |-> state_q[line_index_c1] == ENTRY_FREE)
  else $error("line allocated into busy entry %0d", line_index_c1);

  // LINKS
  // A valid link names an older entry that has not landed.
  always_comb begin
    link_wrong = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      for (int kind = 0; kind < 2; kind++) begin
        logic [IndexW-1:0] pred;
        pred = link_q[entry][kind][LinkW-2:3];
        if (state_q[entry] != ENTRY_FREE && state_q[entry] != ENTRY_RETIRED
            && link_q[entry][kind][LinkW-1]) begin
          if (state_q[pred] == ENTRY_FREE || state_q[pred] == ENTRY_RETIRED
              || sequence_q[pred] >= sequence_q[entry]) begin
            link_wrong = 1'b1;
          end
        end
      end
    end
  end

  link_older_unlanded :
  assert property (@(posedge clk) disable iff (!rst_n) !link_wrong)
  else $error("an entry is linked to a free, landed or younger entry");

  // A pick finds every unlanded predecessor on its own channel.
  always_comb begin
    pick_pred_away = 1'b0;
    for (int kind = 0; kind < 2; kind++) begin
      if (pick_valid && link_q[pick_index][kind][LinkW-1] && !link_q[pick_index][kind][2]
          && !(settle_valid && settle_onehot[pick_index] && settle_on_channel[kind])) begin
        pick_pred_away = 1'b1;
      end
    end
  end

  pick_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> !hold_vector[pick_index])
  else $error("entry %0d picked after a predecessor left its channel", pick_index);

  pick_preds_placed :
  assert property (@(posedge clk) disable iff (!rst_n) !pick_pred_away)
  else $error("entry %0d picked while a predecessor is off its channel", pick_index);

  // LIST POINTERS
  // Every list, walked from its head, holds exactly the listed entries of its
  // channel and ends at its tail, and the entry kept behind the head is the
  // head's next. The entry delivered in this cycle is still listed but has
  // left its list.
  assign delivered = |trk_sp_pick_valid_c7 || trk_mm_pick_valid_c7;

  always_comb begin
    lists_wrong = 1'b0;
    for (int channel = 0; channel < Channels; channel++) begin
      int members;
      int walked;
      logic [IndexW-1:0] cursor;
      logic done;
      members = 0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (state_q[entry] == ENTRY_LISTED && channel_q[entry] == ChannelW'(unsigned'(channel))
            && !(delivered && pick_tag_c7 == IndexW'(unsigned'(entry)))) begin
          members++;
        end
      end
      if (list_nonempty[channel] && list_head[channel] != list_tail[channel]
          && list_second[channel] != entry_next[list_head[channel]]) begin
        lists_wrong = 1'b1;
      end
      walked = 0;
      done   = !list_nonempty[channel];
      cursor = list_head[channel];
      for (int step = 0; step < ENTRIES; step++) begin
        if (!done) begin
          walked++;
          if (state_q[cursor] != ENTRY_LISTED
              || channel_q[cursor] != ChannelW'(unsigned'(channel))) begin
            lists_wrong = 1'b1;
          end
          if (cursor == list_tail[channel]) begin
            done = 1'b1;
          end else begin
            cursor = entry_next[cursor];
          end
        end
      end
      if (!done || walked != members) begin
        lists_wrong = 1'b1;
      end
    end
  end

  lists_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) !lists_wrong)
  else $error("channel lists and listed entries disagree");

  // HEAD BITS
  // The pick reads only registered bits of each list head, which must match
  // the head entry, the parking of the last cycle and the outstanding count.
  always_comb begin
    head_bits_wrong = 1'b0;
    for (int channel = 0; channel < Channels; channel++) begin
      logic [IndexW-1:0] head;
      logic under_limit;
      logic pickable;
      head = list_head[channel];
      if (channel == int'(MemChannel)) begin
        under_limit = int'(mem_outstanding_q) + int'(trk_mm_pick_valid_c7) < MEM_LIMIT;
      end else begin
        under_limit = int'(slice_outstanding_q[channel]) + int'(trk_sp_pick_valid_c7[channel])
            < SLICE_LIMIT;
      end
      pickable = list_nonempty[channel] && !blocked_vector[head] && !list_parked[channel]
          && under_limit;
      head_bits_wrong |= list_held[channel] != (list_nonempty[channel]
          && (hold_vector[head] || blocked_seen_vector[head]));
      head_bits_wrong |= list_pickable[channel] != pickable;
      head_bits_wrong |= list_pickable_old[channel] != (pickable && old_vector[head]);
    end
  end

  head_bits_match :
  assert property (@(posedge clk) disable iff (!rst_n) !head_bits_wrong)
  else $error("registered head bits differ from the head entries and counts");

  // The pick index is found apart from the arbiter's grant, and both must
  // name the same head.
  pick_matches_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid == (pick_grant != '0)
      && (!pick_valid || (list_nonempty[pick_channel] && pick_index == list_head[pick_channel])))
  else $error("pick of entry %0d differs from the grant of channel %0d", pick_index, pick_channel);

endmodule
