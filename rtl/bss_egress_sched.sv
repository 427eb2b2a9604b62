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
    input logic [  IndexW-1:0] unpark_index,
    input logic [ChannelW-1:0] unpark_channel,
    input logic                join_valid,      // C5 decision that joins
    input logic [  IndexW-1:0] join_index,
    input logic [ChannelW-1:0] join_channel,

    // REDIRECT OF A BLOCKED HEAD
    input logic              redirect_valid,
    input logic [IndexW-1:0] redirect_index,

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
  head_flags_t [Channels-1:0] kept_flags_q;  // flags of the head if not popped
  head_flags_t [Channels-1:0] popped_flags_q;  // flags of the head after a pop
  logic [Channels-1:0] popped_q;
  logic [Channels-1:0] parked_q;  // head went back to parking in the last cycle
  head_flags_t [Channels-1:0] head_flags;  // flags of the entry at head_q
  logic [SLICES-1:0][SliceCountW-1:0] slice_count_q;
  logic [MemCountW-1:0] mem_count_q;

  logic [Channels-1:0] room;
  logic [Channels-1:0] head_hold;
  logic [Channels-1:0] candidate;
  logic [Channels-1:0] candidate_old;
  logic [Channels-1:0][IndexW-1:0] third;
  logic [Channels-1:0] eligible;
  logic [Channels-1:0] request;
  logic [Channels-1:0] arbiter_grant;
  logic arbiter_valid;
  logic grant_stopped;
  logic [Channels-1:0] grant;
  // The grant index is read only by the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  (* unused *) logic [ChannelW-1:0] grant_index;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [Channels-1:0] pop;
  logic [Channels-1:0] append_unpark;
  logic [Channels-1:0] append_join;
  logic [Channels-1:0] nonempty_d;
  logic [Channels-1:0][IndexW-1:0] head_d;
  logic [Channels-1:0][IndexW-1:0] tail_d;
  logic [Channels-1:0][IndexW-1:0] second_d;
  head_flags_t [ENTRIES-1:0] entry_flags_next;
  head_flags_t unpark_flags_next;
  head_flags_t join_flags_next;
  head_flags_t join_hold_flags;
  head_flags_t settle_hold_flags;
  head_flags_t [Channels-1:0] kept_flags_d;
  head_flags_t [Channels-1:0] popped_flags_d;
  logic [ENTRIES-1:0] next_write;
  logic [ENTRIES-1:0][IndexW-1:0] next_d;
  logic unpark_link_valid;
  logic [IndexW-1:0] unpark_link_entry;
  logic join_after_unpark;  // the decision joins the list that the parked entry joins
  logic join_tail_valid;
  logic [IndexW-1:0] join_tail_entry;

  // PORT ROOM
  always_comb begin
    for (int slice = 0; slice < SLICES; slice++) begin
      room[slice] = sp_ready[slice] && (slice_count_q[slice] < SliceLimit);
    end
    room[MemChannel] = mm_ready && (mem_count_q < MemLimit);
  end

  // CANDIDATES
  // Only list heads are offered and every bit read here is registered, so a
  // decision joins its list in C5 and can be picked from C6 on. The flags of
  // each head are kept per channel, which keeps the entry lookup through the
  // head index out of the pick cycle.
  // The hold bits see a parked head a cycle late, so the head after it may
  // still show no hold in the next cycle. That list is not picked then.
  always_comb begin
    for (int channel = 0; channel < Channels; channel++) begin
      head_flags[channel] = popped_q[channel] ? popped_flags_q[channel] : kept_flags_q[channel];
      head_hold[channel] = nonempty_q[channel] && head_flags[channel].hold;
      candidate[channel] = nonempty_q[channel] && !head_flags[channel].hold
          && !head_flags[channel].blocked && !parked_q[channel];
      candidate_old[channel] = head_flags[channel].old;
      third[channel] = next_q[second_q[channel]];
    end
  end

  // PICK
  // Old-epoch heads go first while the old bank is locked. A slice grant in
  // the commit pulse cycle is dropped after the arbiter, which keeps the late
  // pulse off the search and costs one pick per commit. The round robin moves
  // on even then, which keeps the pulse off its enable.
  assign eligible = candidate & room;
  assign request  = (|(eligible & candidate_old)) ? (eligible & candidate_old) : eligible;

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

  // The grant is one-hot, so the stop is applied bit by bit.
  assign grant_stopped = slice_stop && !arbiter_grant[MemChannel];
  assign grant = arbiter_grant & ~(Channels'({SLICES{slice_stop}}));
  assign pick_valid = arbiter_valid && !grant_stopped;
  assign pick_grant = grant;

  always_comb begin
    pick_index = '0;
    for (int channel = 0; channel < Channels; channel++) begin
      pick_index |= arbiter_grant[channel] ? head_q[channel] : '0;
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

  // LIST UPDATE
  // A list takes at most two appends per cycle, the parked entry first and
  // then the C5 decision, beside one pop of its head. Each list also keeps
  // the entry behind its head, so a pop needs no pointer lookup after the
  // grant, which only selects between the two outcomes.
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

      pop[channel] = nonempty_q[channel] && (grant[channel] || head_hold[channel]
          || (redirect_valid && (redirect_index == head_q[channel])));
      append_unpark[channel] = unpark_valid && (unpark_channel == ChannelW'(unsigned'(channel)));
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
      nonempty_d[channel] = appended || (nonempty_q[channel] && !(pop[channel] && single));

      // Both outcomes of the flags are registered and the pop selects between
      // them in the next cycle. Synthesis otherwise moves the late pop in
      // front of the entry lookup. An entry settles the cycle after it joined
      // its list, so it is never the parked entry or the decision that joins.
      first_flags = append_unpark[channel] ? unpark_flags_next : join_flags_next;
      kept_flags_d[channel] = nonempty_q[channel] ? (entry_flags_next[head_q[channel]]
          | ((head_q[channel] == join_index) ? join_hold_flags : '0)
          | ((head_q[channel] == settle_index) ? settle_hold_flags : '0)) : first_flags;
      popped_flags_d[channel] = single ? first_flags : (entry_flags_next[second_q[channel]]
          | ((second_q[channel] == join_index) ? join_hold_flags : '0)
          | ((second_q[channel] == settle_index) ? settle_hold_flags : '0));
    end
  end

  // NEXT POINTERS
  // At most two pointers are written per cycle: the old tail of the list
  // that the parked entry joins, and the predecessor of the C5 decision in
  // its list. The old tail is written even when the pop empties its list,
  // because the pointer of a tail is never read.
  // The decision follows either the parked entry or the old tail. Both
  // compares are made first and the unpark valid only selects between them,
  // because it arrives late from the live check of the parked entry.
  always_comb begin
    unpark_link_valid = unpark_valid && nonempty_q[unpark_channel];
    unpark_link_entry = tail_q[unpark_channel];
    join_after_unpark = unpark_valid && (unpark_channel == join_channel);
    join_tail_valid   = nonempty_q[join_channel];
    join_tail_entry   = tail_q[join_channel];
    for (int entry = 0; entry < ENTRIES; entry++) begin
      logic unpark_hit;
      logic join_hit;
      unpark_hit = unpark_link_valid && (unpark_link_entry == IndexW'(unsigned'(entry)));
      join_hit = join_valid && (join_after_unpark ? (unpark_index == IndexW'(unsigned'(entry)))
          : (join_tail_valid && (join_tail_entry == IndexW'(unsigned'(entry)))));
      next_write[entry] = unpark_hit || join_hit;
      next_d[entry] = join_hit ? join_index : unpark_index;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonempty_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      second_q <= '0;
      kept_flags_q <= '0;
      popped_flags_q <= '0;
      popped_q <= '0;
      parked_q <= '0;
    end else begin
      nonempty_q <= nonempty_d;
      head_q <= head_d;
      tail_q <= tail_d;
      second_q <= second_d;
      kept_flags_q <= kept_flags_d;
      popped_flags_q <= popped_flags_d;
      popped_q <= pop;
      parked_q <= head_hold;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_q <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (next_write[entry]) begin
          next_q[entry] <= next_d[entry];
        end
      end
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
