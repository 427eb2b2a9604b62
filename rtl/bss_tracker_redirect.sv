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
    input logic [ENTRIES-1:0] listed_vector,
    input logic [ENTRIES-1:0] stash_vector,
    input logic [ENTRIES-1:0] head_vector,
    input logic [ENTRIES-1:0][ChannelW-1:0] channel_q,
    input logic [ENTRIES-1:0] ready_vector,
    input logic [ENTRIES-1:0] elsewhere_vector,
    input logic [ENTRIES-1:0] hold_vector,
    input logic [ENTRIES-1:0] old_vector,  // old epoch while locked
    input logic [ENTRIES-1:0] blocked_vector,  // old stash of a shrunk partition
    input logic unpark_stop,  // links may still show a parked head as placed

    // UNPARK
    output logic                unpark_valid,
    output logic [  IndexW-1:0] unpark_index,
    output logic [ChannelW-1:0] unpark_channel,
    output logic [ ENTRIES-1:0] unpark_vector,

    // REDIRECT
    output logic               redirect_valid,
    output logic [ IndexW-1:0] redirect_index,
    output logic [ENTRIES-1:0] redirect_vector
);

  logic [ENTRIES-1:0] unpark_candidates;
  logic [ENTRIES-1:0] unpark_search_q;  // candidates of the last cycle, less its choices
  logic [ENTRIES-1:0] unpark_mask_q;  // entries after the last winner
  logic [ENTRIES-1:0] unpark_above;
  logic [ENTRIES-1:0] unpark_above_onehot;
  logic [ENTRIES-1:0] unpark_any_onehot;
  logic [ENTRIES-1:0] unpark_after_above;  // entries after the first of unpark_above
  logic [ENTRIES-1:0] unpark_after_any;
  logic unpark_above_found;
  logic unpark_found;
  logic [IndexW-1:0] unpark_above_index;
  logic [IndexW-1:0] unpark_any_index;
  logic [ENTRIES-1:0] unpark_found_onehot;
  logic [IndexW-1:0] unpark_found_index;
  logic unpark_chosen_q;
  logic [IndexW-1:0] unpark_index_q;
  logic [ENTRIES-1:0] unpark_onehot_q;

  logic [ENTRIES-1:0] redirect_candidates;
  logic [ENTRIES-1:0] redirect_search;
  logic redirect_found;
  logic [IndexW-1:0] redirect_found_index;
  logic [ENTRIES-1:0] redirect_found_onehot;
  logic redirect_chosen_q;
  logic [IndexW-1:0] redirect_index_q;
  logic [ENTRIES-1:0] redirect_onehot_q;

  // UNPARK
  // Blocked stashes stay parked until they are redirected.
  assign unpark_candidates = ready_vector & ~blocked_vector;

  // The round robin searches a registered copy of the candidates, which
  // keeps the entry state out of the search, so a parked entry is chosen a
  // cycle after it turns ready. The entries unparked and chosen in this cycle
  // are left out of the copy, because the copy still shows them parked.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unpark_search_q <= '0;
    end else begin
      unpark_search_q <= unpark_candidates & ~unpark_vector & ~unpark_found_onehot;
    end
  end

  // Round robin over 128 entries from two searches, so no carry chain runs
  // across the vector.
  assign unpark_above = unpark_search_q & unpark_mask_q;

  bss_find_first #(
      .WIDTH(ENTRIES)
  ) u_unpark_above (
      .in_vector(unpark_above),
      .found    (unpark_above_found),
      .index    (unpark_above_index),
      .one_hot  (unpark_above_onehot)
  );

  bss_find_first #(
      .WIDTH(ENTRIES)
  ) u_unpark_any (
      .in_vector(unpark_search_q),
      .found    (unpark_found),
      .index    (unpark_any_index),
      .one_hot  (unpark_any_onehot)
  );

  assign unpark_found_onehot = unpark_above_found ? unpark_above_onehot : unpark_any_onehot;
  assign unpark_found_index  = unpark_above_found ? unpark_above_index : unpark_any_index;

  // The next mask is the prefix OR of the searched vector itself, built
  // beside the search rather than after it.
  always_comb begin
    unpark_after_above = unpark_above << 1;
    unpark_after_any   = unpark_search_q << 1;
    for (int step = 0; step < IndexW; step++) begin
      unpark_after_above |= unpark_after_above << (1 << step);
      unpark_after_any |= unpark_after_any << (1 << step);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unpark_mask_q <= '1;
    end else if (unpark_found) begin
      unpark_mask_q <= unpark_above_found ? unpark_after_above : unpark_after_any;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unpark_chosen_q <= 1'b0;
      unpark_index_q  <= '0;
      unpark_onehot_q <= '0;
    end else begin
      unpark_chosen_q <= unpark_found;
      unpark_index_q  <= unpark_found_index;
      unpark_onehot_q <= unpark_found_onehot;
    end
  end

  // Checked bit by bit under the one-hot choice, as the redirect below
  assign unpark_vector = unpark_onehot_q & unpark_candidates
      & {ENTRIES{unpark_chosen_q && !unpark_stop}};
  assign unpark_valid = |unpark_vector;
  assign unpark_index = unpark_index_q;
  assign unpark_channel = channel_q[unpark_index_q];

  // REDIRECT
  // While the old bank is locked, an old-epoch stash that waits for a
  // predecessor bound for another channel, or belongs to a shrunk partition,
  // goes to memory. Listed ones are taken at their list head, one per cycle.
  // A parked stash whose predecessors are all bound for its own slice is left
  // to unpark, even while one of them is still parked.
  assign redirect_candidates = (parked_vector & stash_vector & old_vector
      & (elsewhere_vector | blocked_vector))
      | (head_vector & listed_vector & blocked_vector & ~hold_vector);
  assign redirect_search = redirect_candidates & ~(redirect_onehot_q &{ENTRIES{redirect_chosen_q}});

  bss_find_first #(
      .WIDTH(ENTRIES)
  ) u_redirect_select (
      .in_vector(redirect_search),
      .found    (redirect_found),
      .index    (redirect_found_index),
      .one_hot  (redirect_found_onehot)
  );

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
  // because no other search can take it. Only its hold bit, or its wait when
  // parked, can change, so only that is read again. A parked wait ends only
  // when the predecessor lands.
  // The check is made bit by bit under the one-hot choice rather than through
  // the index, because the redirect feeds the hold bits of the next cycle.
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      redirect_vector[entry] = redirect_chosen_q && redirect_onehot_q[entry]
          && (listed_vector[entry] ? !hold_vector[entry]
          : (blocked_vector[entry] || elsewhere_vector[entry]));
    end
  end

  assign redirect_valid = |redirect_vector;
  assign redirect_index = redirect_index_q;

endmodule
