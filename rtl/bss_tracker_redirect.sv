// Choice of the parked entry to unpark and the stash to redirect, a cycle ahead.
module bss_tracker_redirect
  import bss_pkg::*;
#(
    parameter  int ENTRIES  = NUM_ENTRIES,
    parameter  int SLICES   = NUM_SLICES,
    localparam int IndexW   = $clog2(ENTRIES),
    localparam int ChannelW = $clog2(SLICES + 1)
) (
    input logic clk,
    input logic rst_n,

    // ENTRY STATE
    input logic [ENTRIES-1:0] parked_vector,
    input logic [ENTRIES-1:0] stash_vector,
    input logic [ENTRIES-1:0][ChannelW-1:0] channel_d,  // channel of the next cycle
    input logic [ENTRIES-1:0] ready_vector,
    input logic [ENTRIES-1:0] follow_vector,  // parked ID successor of the unpark choice
    input logic [ENTRIES-1:0] elsewhere_vector,
    input logic [ENTRIES-1:0] old_vector,  // old epoch while locked
    input logic [ENTRIES-1:0] blocked_vector,  // old stash of a shrunk partition or drained port
    input logic [SLICES:0] parked_lists,  // head went back to parking in the last cycle

    // UNPARK
    output logic                unpark_valid,
    output logic [  IndexW-1:0] unpark_index,
    output logic [ChannelW-1:0] unpark_channel,
    output logic [ ENTRIES-1:0] unpark_vector,
    output logic                unpark_ready,    // unpark_valid before the stop check
    output logic [    SLICES:0] unpark_lists,    // channel of the choice, one-hot

    // REDIRECT
    output logic               redirect_valid,
    output logic [ IndexW-1:0] redirect_index,
    output logic [ENTRIES-1:0] redirect_vector
);

  localparam int GroupSize = (ENTRIES >= 32) ? 16 : ENTRIES / 2;
  localparam int Groups = ENTRIES / GroupSize;
  localparam int GroupW = $clog2(Groups);
  localparam int LocalW = $clog2(GroupSize);

  // UNPARK SEARCH
  logic [ENTRIES-1:0] unpark_candidates;
  logic [ENTRIES-1:0] unpark_open;  // candidates less the entry unparked now
  logic [ENTRIES-1:0] unpark_search_q;  // candidates of the last cycle, less its choices
  logic [Groups-1:0] group_open;
  logic [Groups-1:0] group_q;  // group searched in this cycle, one-hot
  logic [GroupW-1:0] group_index_q;
  logic [Groups-1:0] group_mask_q;  // groups after the last chosen group
  logic [Groups-1:0] group_above;
  logic group_above_found;
  logic group_found;
  logic [GroupW-1:0] group_above_index;
  logic [GroupW-1:0] group_any_index;
  logic [Groups-1:0] group_above_onehot;
  logic [Groups-1:0] group_any_onehot;
  logic [Groups-1:0] group_after_above;
  logic [Groups-1:0] group_after_any;
  logic [Groups-1:0][GroupSize-1:0] local_mask_q;  // per group, entries after its last winner
  logic [GroupSize-1:0] local_search;
  logic [GroupSize-1:0] local_mask;
  logic [GroupSize-1:0] local_above;
  logic local_above_found;
  logic [LocalW-1:0] local_above_index;
  logic [LocalW-1:0] local_any_index;
  logic [GroupSize-1:0] local_above_onehot;
  logic [GroupSize-1:0] local_any_onehot;
  logic [GroupSize-1:0] local_onehot;
  logic [GroupSize-1:0] local_after_above;
  logic [GroupSize-1:0] local_after_any;
  logic unpark_found;
  logic [ENTRIES-1:0] unpark_found_onehot;
  logic [IndexW-1:0] unpark_found_index;
  logic unpark_chosen_q;
  logic [IndexW-1:0] unpark_index_q;
  logic [ENTRIES-1:0] unpark_onehot;  // decoded from the registered index
  logic [ChannelW-1:0] unpark_channel_q;
  logic [ChannelW-1:0] unpark_channel_d;
  logic [GroupSize-1:0][ChannelW-1:0] group_channels;  // channel_d of the searched group
  logic [GroupSize-1:0][SLICES:0] group_lists;  // the same, decoded
  logic [ChannelW-1:0] found_channel;
  logic [SLICES:0] found_lists;
  logic [ChannelW-1:0] other_channel;  // of a kept choice or the follower
  logic [SLICES:0] other_lists;
  logic [SLICES:0] unpark_lists_q;  // unpark_channel_q decoded
  logic [SLICES:0] unpark_lists_d;
  logic [ENTRIES-1:0] follow_open;
  logic follow_found;
  logic [IndexW-1:0] follow_index;
  logic unpark_stop;
  logic unpark_hold;  // the stopped choice is kept and tried again

  // REDIRECT SEARCH
  logic [ENTRIES-1:0] redirect_candidates;
  logic [ENTRIES-1:0] redirect_search;
  logic [Groups-1:0] redirect_group_q;  // group searched in this cycle, one-hot
  logic [GroupW-1:0] redirect_group_index;  // index of redirect_group_q
  logic [Groups-1:0] redirect_group_open;
  logic [Groups-1:0] redirect_group_onehot;
  logic [GroupSize-1:0] redirect_local_search;
  logic [LocalW-1:0] redirect_local_index;
  logic [GroupSize-1:0] redirect_local_onehot;
  logic redirect_found;
  logic [IndexW-1:0] redirect_found_index;
  logic [ENTRIES-1:0] redirect_found_onehot;
  logic redirect_chosen_q;
  logic [IndexW-1:0] redirect_index_q;
  logic [ENTRIES-1:0] redirect_onehot_q;

  // UNPARK
  // Blocked stashes stay parked until they are redirected.
  assign unpark_candidates = ready_vector & ~blocked_vector;
  assign unpark_open = unpark_candidates & ~unpark_vector;

  // The round robin runs in two levels, over groups of 16 entries and inside
  // the chosen group, and the group is chosen a cycle ahead. The search inside
  // the group reads a registered copy of the candidates, so the entry state
  // reaches only the group choice, and a parked entry is chosen a cycle after
  // it turns ready. The entry chosen in this cycle, or the stopped choice
  // that is kept, is left out of the copy, because the copy still shows it
  // parked.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unpark_search_q <= '0;
    end else begin
      unpark_search_q <= unpark_open & ~(unpark_hold ? unpark_onehot : unpark_found_onehot);
    end
  end

  // GROUP CHOICE
  // A group whose last candidate is chosen in this cycle can still be taken
  // for the next, which then finds nothing, but only when no other group has
  // a candidate.
  always_comb begin
    for (int group = 0; group < Groups; group++) begin
      group_open[group] = |unpark_open[group*GroupSize+:GroupSize];
    end
  end

  assign group_above = group_open & group_mask_q;

  bss_find_first #(
      .WIDTH(Groups)
  ) u_group_above (
      .in_vector(group_above),
      .found    (group_above_found),
      .index    (group_above_index),
      .one_hot  (group_above_onehot)
  );

  bss_find_first #(
      .WIDTH(Groups)
  ) u_group_any (
      .in_vector(group_open),
      .found    (group_found),
      .index    (group_any_index),
      .one_hot  (group_any_onehot)
  );

  // The next mask is the prefix OR of the searched vector itself, built
  // beside the search rather than after it. The same holds inside the group.
  always_comb begin
    group_after_above = group_above << 1;
    group_after_any   = group_open << 1;
    for (int step = 0; step < GroupW; step++) begin
      group_after_above |= group_after_above << (1 << step);
      group_after_any |= group_after_any << (1 << step);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_q <= '0;
      group_index_q <= '0;
      group_mask_q <= '1;
    end else if (!unpark_hold) begin
      group_q <= group_above_found ? group_above_onehot : group_any_onehot;
      group_index_q <= group_above_found ? group_above_index : group_any_index;
      if (group_found) begin
        group_mask_q <= group_above_found ? group_after_above : group_after_any;
      end
    end
  end

  // SEARCH INSIDE THE GROUP
  always_comb begin
    local_search = '0;
    local_mask   = '0;
    for (int group = 0; group < Groups; group++) begin
      if (group_q[group]) begin
        local_search |= unpark_search_q[group*GroupSize+:GroupSize];
        local_mask |= local_mask_q[group];
      end
    end
  end

  assign local_above = local_search & local_mask;

  bss_find_first #(
      .WIDTH(GroupSize)
  ) u_local_above (
      .in_vector(local_above),
      .found    (local_above_found),
      .index    (local_above_index),
      .one_hot  (local_above_onehot)
  );

  bss_find_first #(
      .WIDTH(GroupSize)
  ) u_local_any (
      .in_vector(local_search),
      .found    (unpark_found),
      .index    (local_any_index),
      .one_hot  (local_any_onehot)
  );

  assign local_onehot = local_above_found ? local_above_onehot : local_any_onehot;

  always_comb begin
    local_after_above = local_above << 1;
    local_after_any   = local_search << 1;
    for (int step = 0; step < LocalW; step++) begin
      local_after_above |= local_after_above << (1 << step);
      local_after_any |= local_after_any << (1 << step);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_mask_q <= '1;
    end else begin
      for (int group = 0; group < Groups; group++) begin
        if (group_q[group] && unpark_found && !unpark_hold) begin
          local_mask_q[group] <= local_above_found ? local_after_above : local_after_any;
        end
      end
    end
  end

  always_comb begin
    for (int group = 0; group < Groups; group++) begin
      unpark_found_onehot[group*GroupSize+:GroupSize] = group_q[group] ? local_onehot : '0;
    end
  end

  assign unpark_found_index = {
    group_index_q, local_above_found ? local_above_index : local_any_index
  };

  // FOLLOWER
  // When the search finds nothing, the ID successor of the entry that joins
  // now is chosen instead, so a chain of parked entries joins one a cycle
  // rather than one every three. It never takes a turn from a search
  // candidate, and it is not ready yet, so the search copy never holds it.
  assign follow_open = follow_vector & ~blocked_vector & {ENTRIES{unpark_chosen_q}};
  assign follow_found = |follow_open;

  always_comb begin
    follow_index = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      follow_index |= follow_open[entry] ? IndexW'(entry) : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unpark_chosen_q <= 1'b0;
      unpark_index_q  <= '0;
    end else if (!unpark_hold) begin
      unpark_chosen_q <= unpark_found || follow_found;
      unpark_index_q  <= unpark_found ? unpark_found_index : follow_index;
    end
  end

  // CHOICE CHANNEL
  // The channel is loaded in every cycle, for a kept choice as well. A
  // decoded copy goes to the stop check and the list update, because the
  // binary register fans out to every link and a decode behind it put the
  // stop on the longest path to the held bits. The channels of the searched
  // group are taken through the registered group index and decoded ahead of
  // the search, so the search result only selects between finished values.
  always_comb begin
    for (int member = 0; member < GroupSize; member++) begin
      group_channels[member] = channel_d[{group_index_q, LocalW'(member)}];
    end

    found_channel = '0;
    found_lists   = '0;
    for (int member = 0; member < GroupSize; member++) begin
      for (int channel = 0; channel <= SLICES; channel++) begin
        group_lists[member][channel] = group_channels[member] == ChannelW'(channel);
      end
      if (local_onehot[member]) begin
        found_channel |= group_channels[member];
        found_lists |= group_lists[member];
      end
    end

    other_channel = unpark_hold ? channel_d[unpark_index_q] : channel_d[follow_index];
    for (int channel = 0; channel <= SLICES; channel++) begin
      other_lists[channel] = other_channel == ChannelW'(channel);
    end

    unpark_channel_d = (unpark_found && !unpark_hold) ? found_channel : other_channel;
    unpark_lists_d   = (unpark_found && !unpark_hold) ? found_lists : other_lists;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unpark_channel_q <= '0;
      unpark_lists_q   <= '0;
    end else begin
      unpark_channel_q <= unpark_channel_d;
      unpark_lists_q   <= unpark_lists_d;
    end
  end

  // The choice is kept as an index only and decoded here, so a kept choice
  // always names exactly one entry.
  always_comb begin
    unpark_onehot = '0;
    unpark_onehot[unpark_index_q] = 1'b1;
  end

  // Checked bit by bit under the one-hot choice, as the redirect below. The
  // links see a parked head a cycle late, so its successors still look ready
  // in the next cycle, and no parked entry joins that list then. A choice
  // stopped so is kept and tried again, and the search of that cycle is
  // dropped with both pointers kept, so a stop never costs an entry its turn.
  assign unpark_channel = unpark_channel_q;
  assign unpark_lists = unpark_lists_q;
  assign unpark_stop = |(parked_lists & unpark_lists_q);
  assign unpark_hold = unpark_chosen_q && unpark_stop;

  // The stop is applied after the candidate check, so it meets the valid in
  // one gate rather than through the 128-entry vector. The scheduler takes
  // the valid before the stop and applies the stop of each list itself.
  assign unpark_ready = unpark_chosen_q && |(unpark_onehot & unpark_candidates);
  assign unpark_valid = unpark_ready && !unpark_stop;
  assign unpark_vector = unpark_onehot & unpark_candidates
      & {ENTRIES{unpark_chosen_q && !unpark_stop}};
  assign unpark_index = unpark_index_q;

  // REDIRECT
  // While the old bank is locked, a parked old-epoch stash that waits for a
  // predecessor bound for another channel, or is blocked by a shrink or a
  // drain, goes to memory. A blocked stash that is listed goes back to
  // parking at its list head first, as a held head does, so a long list
  // drains at one entry a cycle. A parked stash whose predecessors are all
  // bound for its own slice is left to unpark, even while one of them is
  // still parked.
  assign redirect_candidates = parked_vector & stash_vector & old_vector
      & (elsewhere_vector | blocked_vector);
  assign redirect_search = redirect_candidates & ~(redirect_onehot_q &{ENTRIES{redirect_chosen_q}});

  // The lowest candidate is found in two levels, as for the unpark, with the
  // group chosen a cycle ahead. The search inside the group reads the live
  // candidates, so a choice is still applied in the cycle after it is made.
  always_comb begin
    redirect_local_search = '0;
    for (int group = 0; group < Groups; group++) begin
      if (redirect_group_q[group]) begin
        redirect_local_search |= redirect_search[group*GroupSize+:GroupSize];
      end
    end
  end

  bss_find_first #(
      .WIDTH(GroupSize)
  ) u_redirect_local (
      .in_vector(redirect_local_search),
      .found    (redirect_found),
      .index    (redirect_local_index),
      .one_hot  (redirect_local_onehot)
  );

  always_comb begin
    for (int group = 0; group < Groups; group++) begin
      redirect_found_onehot[group*GroupSize+:GroupSize] =
          redirect_group_q[group] ? redirect_local_onehot : '0;
    end
  end

  // The group index is encoded after its register, off the group choice.
  always_comb begin
    redirect_group_index = '0;
    for (int group = 0; group < Groups; group++) begin
      redirect_group_index |= redirect_group_q[group] ? GroupW'(group) : '0;
    end
  end

  assign redirect_found_index = {redirect_group_index, redirect_local_index};

  // The entry chosen now is left out of the next group choice, so a group is
  // not searched again after its last candidate was taken. The group being
  // searched stays open only with two candidates or more, which is the same
  // and keeps the search itself off the group choice.
  always_comb begin
    for (int group = 0; group < Groups; group++) begin
      logic [GroupSize-1:0] members;
      logic seen;
      logic twice;
      members = redirect_search[group*GroupSize+:GroupSize];
      seen = 1'b0;
      twice = 1'b0;
      for (int member = 0; member < GroupSize; member++) begin
        twice |= seen && members[member];
        seen |= members[member];
      end
      redirect_group_open[group] = redirect_group_q[group] ? twice : seen;
    end
  end

  // The lowest open group, as a one-hot vector
  always_comb begin
    logic [Groups-1:0] below;
    below = redirect_group_open << 1;
    for (int step = 0; step < GroupW; step++) begin
      below |= below << (1 << step);
    end
    redirect_group_onehot = redirect_group_open & ~below;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      redirect_group_q <= '0;
    end else begin
      redirect_group_q <= redirect_group_onehot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      redirect_chosen_q <= 1'b0;
      redirect_index_q  <= '0;
      redirect_onehot_q <= '0;
    end else begin
      redirect_chosen_q <= redirect_found;
      redirect_index_q  <= redirect_found_index;
      redirect_onehot_q <= redirect_found_onehot;
    end
  end

  // The chosen entry keeps its state, channel and flags until it is applied,
  // because no other search can take it. Only its wait can change, and it
  // ends only when the predecessor lands, so only that is read again. The
  // check is made bit by bit under the one-hot choice rather than through
  // the index, because the redirect feeds the hold bits of the next cycle.
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      redirect_vector[entry] = redirect_chosen_q && redirect_onehot_q[entry]
          && (blocked_vector[entry] || elsewhere_vector[entry]);
    end
  end

  assign redirect_valid = |redirect_vector;
  assign redirect_index = redirect_index_q;

endmodule
