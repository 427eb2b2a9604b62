// Channel issue lists and the one-per-cycle egress pick over their heads.
module bss_egress_sched
  import bss_pkg::*;
#(
    parameter int ENTRIES = NUM_ENTRIES,
    parameter int SLICES = NUM_SLICES,
    parameter int SLICE_LIMIT = SLICE_OUTSTANDING,  // picks outstanding per slice port
    parameter int MEM_LIMIT = MEM_OUTSTANDING,  // picks outstanding on memory
    localparam int IndexW = $clog2(ENTRIES),
    localparam int Channels = SLICES + 1,
    localparam int ChannelW = $clog2(Channels)
) (
    input logic clk,
    input logic rst_n,

    // ENTRY ATTRIBUTES
    input logic [ENTRIES-1:0] entry_hold,  // a predecessor left the channel
    input logic [ENTRIES-1:0] entry_hold_next,  // entry_hold of the next cycle, less the join
    input logic join_hold_next,  // the C5 decision is held from the next cycle
    input logic settle_hold_next,  // the entry decided in the last cycle is held from the next
    input logic [IndexW-1:0] settle_index,
    input logic [ENTRIES-1:0] entry_blocked_next,  // shrunk partition, no slice issue
    input logic [ENTRIES-1:0] entry_old_next,  // old epoch while the old bank is locked

    // JOINS
    input logic                unpark_valid,
    input logic                unpark_ready,    // unpark_valid before the stop check
    input logic [  IndexW-1:0] unpark_index,
    input logic [ChannelW-1:0] unpark_channel,
    input logic [Channels-1:0] unpark_lists,    // unpark_channel, one-hot
    input logic                join_valid,      // C5 decision that joins
    input logic [  IndexW-1:0] join_index,
    input logic [ChannelW-1:0] join_channel,

    // PORTS
    input logic [SLICES-1:0] sp_ready,
    input logic              mm_ready,
    input logic              slice_stop,  // no slice pick in this cycle
    input logic [SLICES-1:0] slice_done,  // ACK or NACK event
    input logic              mem_done,    // B event

    // PICK
    output logic                pick_valid,
    output logic [  IndexW-1:0] pick_index,
    output logic [Channels-1:0] pick_grant,

    // HEADS
    output logic [ ENTRIES-1:0] head_vector,
    output logic [ ENTRIES-1:0] park_vector,  // heads sent back to parking
    output logic [Channels-1:0] parked_lists  // head went back to parking in the last cycle
);

  localparam int SliceCountW = $clog2(SLICE_LIMIT + 1);
  localparam int MemCountW = $clog2(MEM_LIMIT + 1);
  localparam logic [ChannelW-1:0] MemChannel = ChannelW'(SLICES);
  localparam logic [SliceCountW-1:0] SliceLimit = SliceCountW'(SLICE_LIMIT);
  localparam logic [MemCountW-1:0] MemLimit = MemCountW'(MEM_LIMIT);
  localparam int PickLevels = $clog2(Channels);
  localparam int PickLeaves = 1 << PickLevels;
  localparam int Classes = 4;  // old after the pointer, old, after the pointer, all

  typedef struct packed {
    logic hold;
    logic blocked;
    logic old;
  } head_flags_t;

  logic [Channels-1:0] nonempty_q;
  logic [Channels-1:0][IndexW-1:0] head_q;
  logic [Channels-1:0][IndexW-1:0] tail_q;
  logic [Channels-1:0][IndexW-1:0] second_q;  // entry behind the head
  logic [ENTRIES-1:0][IndexW-1:0] next_q;
  logic [Channels-1:0] held_q;  // head is held and goes back to parking
  logic [Channels-1:0] parked_q;  // head went back to parking in the last cycle
  logic [Channels-1:0] pickable_q;  // head can go unless held or its port is not ready
  logic [Channels-1:0] pickable_old_q;  // the same, for an old-epoch head
  logic [SLICES-1:0][SliceCountW-1:0] slice_count_q;
  logic [MemCountW-1:0] mem_count_q;
  logic [Channels-1:0] pick_above_q;  // channels after the last grant

  logic [Channels-1:0] port_ready;
  logic [Channels-1:0] eligible;
  logic [Channels-1:0] eligible_old;
  logic [Channels-1:0] request;
  logic [Channels-1:0] arbiter_grant;
  logic arbiter_valid;
  logic [Channels-1:0] grant;
  // The grant index is read only by the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *) logic [ChannelW-1:0] grant_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Classes-1:0][Channels-1:0] class_request;
  logic [Classes-1:0] class_found;
  logic [Classes-1:0][IndexW-1:0] class_index;
  logic [Classes-1:0] class_slice;
  logic [IndexW-1:0] old_pick_index;
  logic [IndexW-1:0] any_pick_index;
  logic pick_slice;

  logic [Channels-1:0] pop;
  logic [Channels-1:0] limit_room_kept;  // under the limit if not granted
  logic [Channels-1:0] limit_room_picked;  // under the limit if granted
  logic [Channels-1:0] append_unpark;
  logic [Channels-1:0] append_join;
  logic [Channels-1:0] nonempty_d;
  logic [Channels-1:0][IndexW-1:0] head_d;
  logic [Channels-1:0][IndexW-1:0] tail_d;
  logic [Channels-1:0][IndexW-1:0] second_d;
  logic [Channels-1:0] held_d;
  logic [Channels-1:0] pickable_d;
  logic [Channels-1:0] pickable_old_d;
  logic [Channels-1:0][IndexW-1:0] third;
  head_flags_t [ENTRIES-1:0] entry_flags_next;
  head_flags_t unpark_flags_next;
  head_flags_t join_flags_next;
  head_flags_t join_hold_flags;
  head_flags_t settle_hold_flags;
  logic [ENTRIES-1:0][IndexW-1:0] next_unparked;  // next pointers if the unpark goes ahead
  logic [ENTRIES-1:0][IndexW-1:0] next_joined;  // next pointers without the unpark
  logic [ENTRIES-1:0][IndexW-1:0] next_d;
  logic [(1<<ChannelW)-1:0] nonempty_rows;
  logic [(1<<ChannelW)-1:0][IndexW-1:0] tail_rows;
  logic unpark_link_valid;
  logic [IndexW-1:0] unpark_link_entry;
  logic join_after_unpark;  // the decision joins the list that the parked entry joins
  logic join_tail_valid;
  logic [IndexW-1:0] join_tail_entry;

  // ELIGIBLE HEADS
  // Every bit that the pick reads is a flop, here or in the port, so a
  // decision that joins its list in C5 can be picked from C6 on. The hold bit
  // has a flop of its own, because it comes late through two entry lookups.
  assign port_ready = {mm_ready, sp_ready};
  assign eligible = pickable_q & ~held_q & port_ready;
  assign eligible_old = pickable_old_q & ~held_q & port_ready;

  // GRANT
  // Old-epoch heads go first while the old bank is locked. This grant drives
  // the list update, the counts and the port valids, and the pick index
  // below is found again beside it, so the grant's fanout stays off the data
  // buffer address. A slice grant in the commit pulse cycle is dropped after
  // the arbiter, which keeps the late pulse off the search and costs one pick
  // per commit. The round robin moves on even then, which keeps the pulse
  // off its enable.
  assign request = (|eligible_old) ? eligible_old : eligible;

  bss_rr_arbiter #(
      .NUM(Channels)
  ) u_channel_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (arbiter_valid),
      .grant      (arbiter_grant),
      .grant_valid(arbiter_valid),
      .grant_index(grant_index)
  );

  assign grant = arbiter_grant & ~(Channels'({SLICES{slice_stop}}));
  assign pick_grant = grant;

  // PICK INDEX
  // The arbiter's choice, made again as the lowest request of the first
  // class that has one. Each class runs a tree of muxes over the head
  // indexes, so the index is found without a one-hot grant. The pointer is
  // a copy of the arbiter's own, loaded from the same grant.
  always_comb begin
    class_request[0] = eligible_old & pick_above_q;
    class_request[1] = eligible_old;
    class_request[2] = eligible & pick_above_q;
    class_request[3] = eligible;
    for (int group = 0; group < Classes; group++) begin
      logic [PickLevels:0][PickLeaves-1:0] found;
      logic [PickLevels:0][PickLeaves-1:0][IndexW-1:0] index;
      found = '0;
      index = '0;
      for (int channel = 0; channel < Channels; channel++) begin
        found[0][channel] = class_request[group][channel];
        index[0][channel] = head_q[channel];
      end
      for (int level = 0; level < PickLevels; level++) begin
        for (int node = 0; node < (PickLeaves >> (level + 1)); node++) begin
          found[level+1][node] = found[level][2*node] || found[level][2*node+1];
          index[level+1][node] = found[level][2*node] ? index[level][2*node]
              : index[level][2*node+1];
        end
      end
      class_found[group] = found[PickLevels][0];
      class_index[group] = index[PickLevels][0];
      class_slice[group] = |class_request[group][SLICES-1:0];
    end
  end

  assign old_pick_index = class_found[0] ? class_index[0] : class_index[1];
  assign any_pick_index = class_found[2] ? class_index[2] : class_index[3];
  assign pick_index = class_found[1] ? old_pick_index : any_pick_index;
  assign pick_slice = class_found[1] ? (class_found[0] ? class_slice[0] : class_slice[1])
      : (class_found[2] ? class_slice[2] : class_slice[3]);
  assign pick_valid = class_found[3] && !(slice_stop && pick_slice);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_above_q <= '1;
    end else if (arbiter_valid) begin
      pick_above_q <= ~(arbiter_grant | (arbiter_grant - 1'b1));
    end
  end

  // HEADS
  // An entry heads at most one list, so the decoded heads are simply ORed.
  always_comb begin
    head_vector = '0;
    for (int channel = 0; channel < Channels; channel++) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        head_vector[entry] |= nonempty_q[channel] && (head_q[channel] == IndexW'(unsigned'(entry)));
      end
    end
  end

  assign park_vector  = head_vector & entry_hold;
  assign parked_lists = parked_q;

  // HEAD FLAGS
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      entry_flags_next[entry].hold = entry_hold_next[entry];
      entry_flags_next[entry].blocked = entry_blocked_next[entry];
      entry_flags_next[entry].old = entry_old_next[entry];
    end
    join_hold_flags = '{hold: join_hold_next, blocked: 1'b0, old: 1'b0};
    settle_hold_flags = '{hold: settle_hold_next, blocked: 1'b0, old: 1'b0};
    unpark_flags_next = entry_flags_next[unpark_index]
        | ((unpark_index == join_index) ? join_hold_flags : '0);
    join_flags_next = entry_flags_next[join_index] | join_hold_flags;
  end

  // OUTSTANDING LIMITS
  // Both outcomes of the grant are compared ahead of it.
  always_comb begin
    for (int slice = 0; slice < SLICES; slice++) begin
      logic [SliceCountW-1:0] left;
      left = slice_count_q[slice] - SliceCountW'(slice_done[slice]);
      limit_room_kept[slice] = left < SliceLimit;
      limit_room_picked[slice] = left < SliceLimit - 1'b1;
    end
    limit_room_kept[MemChannel]   = (mem_count_q - MemCountW'(mem_done)) < MemLimit;
    limit_room_picked[MemChannel] = (mem_count_q - MemCountW'(mem_done)) < MemLimit - 1'b1;
  end

  // LIST UPDATE
  // A list takes at most two appends per cycle, the parked entry first and
  // then the C5 decision, beside one pop of its head. Each list also keeps
  // the entry behind its head, so a pop needs no pointer lookup after the
  // grant, which only selects between the two outcomes. The unpark stop of
  // a list is its own parked bit, so the append is formed here from the
  // decoded channel and the valid before the stop.
  always_comb begin
    for (int channel = 0; channel < Channels; channel++) begin
      logic appended;
      logic single;
      logic double;
      logic [IndexW-1:0] first;
      logic [IndexW-1:0] last;
      logic [IndexW-1:0] kept_head;
      logic [IndexW-1:0] popped_head;
      logic [IndexW-1:0] kept_second;
      logic [IndexW-1:0] popped_second;
      head_flags_t first_flags;
      head_flags_t kept_flags;
      head_flags_t popped_flags;
      logic kept_nonempty;
      logic popped_nonempty;
      logic kept_open;  // nonempty and not blocked, if not popped
      logic popped_open;  // the same, if popped
      logic pop_other;
      logic pickable_kept;  // pickable in the next cycle if not granted now
      logic pickable_popped;  // pickable in the next cycle if granted now

      third[channel] = next_q[second_q[channel]];
      pop_other = nonempty_q[channel] && held_q[channel];
      pop[channel] = pop_other || (nonempty_q[channel] && grant[channel]);
      append_unpark[channel] = unpark_ready && unpark_lists[channel] && !parked_q[channel];
      append_join[channel] = join_valid && (join_channel == ChannelW'(unsigned'(channel)));
      appended = append_unpark[channel] || append_join[channel];

      first = append_unpark[channel] ? unpark_index : join_index;
      last = append_join[channel] ? join_index : unpark_index;
      single = head_q[channel] == tail_q[channel];
      double = second_q[channel] == tail_q[channel];
      kept_head = nonempty_q[channel] ? head_q[channel] : first;
      popped_head = single ? first : second_q[channel];
      kept_second = !nonempty_q[channel] ? last : (single ? first : second_q[channel]);
      popped_second = single ? last : (double ? first : third[channel]);

      head_d[channel] = pop[channel] ? popped_head : kept_head;
      second_d[channel] = pop[channel] ? popped_second : kept_second;
      tail_d[channel] = appended ? last : tail_q[channel];
      kept_nonempty = appended || nonempty_q[channel];
      popped_nonempty = appended || !single;
      nonempty_d[channel] = pop[channel] ? popped_nonempty : kept_nonempty;

      // The flags of both possible heads are looked up ahead of the pop, and
      // the pop only selects the registered bits. An entry settles the cycle
      // after it joined its list, so it is never the parked entry or the
      // decision that joins.
      first_flags = append_unpark[channel] ? unpark_flags_next : join_flags_next;
      kept_flags = nonempty_q[channel] ? (entry_flags_next[head_q[channel]]
          | ((head_q[channel] == join_index) ? join_hold_flags : '0)
          | ((head_q[channel] == settle_index) ? settle_hold_flags : '0)) : first_flags;
      popped_flags = single ? first_flags : (entry_flags_next[second_q[channel]]
          | ((second_q[channel] == join_index) ? join_hold_flags : '0)
          | ((second_q[channel] == settle_index) ? settle_hold_flags : '0));
      kept_open = kept_nonempty && !kept_flags.blocked;
      popped_open = popped_nonempty && !popped_flags.blocked;

      // A head that goes back to parking holds its list for one more cycle,
      // because the hold bits of the head behind it are a cycle late. The
      // grant comes last, so it only selects between finished values.
      held_d[channel] = pop[channel] ? (popped_nonempty && popped_flags.hold)
          : (kept_nonempty && kept_flags.hold);
      pickable_kept = (pop_other ? popped_open : kept_open) && !held_q[channel]
          && limit_room_kept[channel];
      pickable_popped = popped_open && limit_room_picked[channel];
      pickable_d[channel] = grant[channel] ? pickable_popped : pickable_kept;
      pickable_old_d[channel] = grant[channel] ? (pickable_popped && popped_flags.old)
          : (pickable_kept && (pop_other ? popped_flags.old : kept_flags.old));
    end
  end

  // CHANNEL ROWS
  // The channel index has rows past the memory channel. They read as an
  // empty list, so every index value has a defined row.
  always_comb begin
    nonempty_rows = '0;
    tail_rows = '0;
    nonempty_rows[Channels-1:0] = nonempty_q;
    tail_rows[Channels-1:0] = tail_q;
  end

  // NEXT POINTERS
  // At most two pointers are written per cycle: the old tail of the list
  // that the parked entry joins, and the predecessor of the C5 decision in
  // its list. The old tail is written even when the pop empties its list,
  // because the pointer of a tail is never read.
  // The unpark valid arrives late from the live check of the parked entry,
  // so every pointer's next value is formed both with and without the
  // unpark, and the valid only selects between the two. The hold is part of
  // each value rather than a flop enable, which keeps the valid on one mux.
  always_comb begin
    unpark_link_valid = nonempty_rows[unpark_channel];
    unpark_link_entry = tail_rows[unpark_channel];
    join_after_unpark = unpark_channel == join_channel;
    join_tail_valid   = join_valid && nonempty_rows[join_channel];
    join_tail_entry   = tail_rows[join_channel];
    for (int entry = 0; entry < ENTRIES; entry++) begin
      logic unpark_hit;
      logic join_tail_hit;
      logic join_hit;
      unpark_hit = unpark_link_valid && (unpark_link_entry == IndexW'(unsigned'(entry)));
      join_tail_hit = join_tail_valid && (join_tail_entry == IndexW'(unsigned'(entry)));
      join_hit = join_after_unpark ? (join_valid && (unpark_index == IndexW'(unsigned'(entry))))
          : join_tail_hit;
      next_unparked[entry] = join_hit ? join_index : (unpark_hit ? unpark_index : next_q[entry]);
      next_joined[entry] = join_tail_hit ? join_index : next_q[entry];
      next_d[entry] = unpark_valid ? next_unparked[entry] : next_joined[entry];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonempty_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      second_q <= '0;
      held_q <= '0;
      parked_q <= '0;
      pickable_q <= '0;
      pickable_old_q <= '0;
    end else begin
      nonempty_q <= nonempty_d;
      head_q <= head_d;
      tail_q <= tail_d;
      second_q <= second_d;
      held_q <= held_d;
      parked_q <= held_q;
      pickable_q <= pickable_d;
      pickable_old_q <= pickable_old_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_q <= '0;
    end else begin
      next_q <= next_d;
    end
  end

  // OUTSTANDING COUNTS
  // A slot is held from the pick to its response, a NACK included.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_count_q <= '0;
    end else begin
      for (int slice = 0; slice < SLICES; slice++) begin
        if (grant[slice] != slice_done[slice]) begin
          slice_count_q[slice] <= grant[slice] ? slice_count_q[slice] + 1'b1
              : slice_count_q[slice] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_count_q <= '0;
    end else if (grant[MemChannel] != mem_done) begin
      mem_count_q <= grant[MemChannel] ? mem_count_q + 1'b1 : mem_count_q - 1'b1;
    end
  end

endmodule
