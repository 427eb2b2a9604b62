// Predecessor links and wait state of every tracker entry.
module bss_tracker_links
  import bss_pkg::*;
#(
    parameter  int ENTRIES  = NUM_ENTRIES,
    parameter  int SLICES   = NUM_SLICES,
    localparam int IndexW   = $clog2(ENTRIES),
    localparam int ChannelW = $clog2(SLICES + 1)
) (
    input logic clk,
    input logic rst_n,

    // LINK FROM THE CAM
    input logic                          link_valid_c2,
    input logic [IndexW-1:0]             link_index_c2,
    input logic [       1:0]             link_pred_valid_c2,
    input logic [       1:0][IndexW-1:0] link_pred_index_c2,
    input logic [       1:0]             link_pred_mem_c2,

    // DECISION
    input logic                decision_valid,
    input logic [ChannelW-1:0] decision_channel,
    input logic [  IndexW-1:0] decision_index,
    input logic [ ENTRIES-1:0] decision_onehot,
    input logic [  IndexW-1:0] index_c4,

    // ENTRY STATE
    input logic [ENTRIES-1:0]               parked_vector,
    input logic [ENTRIES-1:0]               listed_vector,
    input logic [ENTRIES-1:0]               placed_vector,  // listed or issued
    input logic [ENTRIES-1:0][ChannelW-1:0] channel_q,
    input logic [ENTRIES-1:0][ChannelW-1:0] channel_d,

    // EVENTS
    input logic [ ENTRIES-1:0] land_vector,
    input logic [ ENTRIES-1:0] leave_vector,   // left the list or port it was on
    input logic [ ENTRIES-1:0] memory_vector,  // NACKed or redirected to memory
    input logic                unpark_valid,
    input logic [  IndexW-1:0] unpark_index,
    input logic [ChannelW-1:0] unpark_channel,

    // WAIT STATE
    output logic [ENTRIES-1:0] ready_vector,  // parked, every predecessor placed here
    output logic [ENTRIES-1:0] follow_vector,  // parked ID successor of the unpark choice
    output logic [ENTRIES-1:0] elsewhere_vector,  // a predecessor bound for another channel
    output logic [ENTRIES-1:0] hold_vector,  // listed behind a predecessor that left
    output logic [ENTRIES-1:0] pred_left_next,  // hold_vector of the next cycle, less two scalars
    output logic decision_hold,  // the decision is held from the next cycle
    output logic settle_hold,  // the settling entry is held from the next cycle
    output logic [IndexW-1:0] settle_index
);

  localparam logic [ChannelW-1:0] MemChannel = ChannelW'(SLICES);

  // Link to one predecessor, 0 by AXI ID and 1 by line address. The flags
  // are kept by events only, so an index is never read after it was freed.
  typedef struct packed {
    logic              valid;       // predecessor not yet landed
    logic [IndexW-1:0] index;
    logic              on_channel;  // predecessor listed or issued on our channel
    logic              on_memory;   // predecessor listed or issued on memory
    logic              same_slice;  // predecessor decided for our slice and still bound for it
  } pred_link_t;

  pred_link_t [ENTRIES-1:0][1:0] link_q;
  pred_link_t [ENTRIES-1:0][1:0] link_d;
  logic [ENTRIES-1:0] pred_left_q;
  logic [ENTRIES-1:0] pred_left_d;
  logic [ENTRIES-1:0] left_seen_d;  // pred_left_d less the settling entry

  logic [1:0][IndexW-1:0] decision_pred_q;
  logic [1:0] decision_on_channel;
  logic [1:0] decision_pred_ok;
  logic [1:0] decision_settled;
  logic [1:0] decision_same_slice;

  // DECISION SETTLE
  // The predecessor check of a C5 decision is written into its entry in C6,
  // and holds the entry from being picked in that cycle.
  logic settle_valid_q;
  logic [IndexW-1:0] settle_index_q;
  logic [ENTRIES-1:0] settle_onehot_q;
  logic settle_memory_q;
  logic settle_hold_q;
  logic [1:0] settle_on_channel_q;
  logic [1:0] settle_same_slice_q;

  // WAIT VECTORS
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      ready_vector[entry] = parked_vector[entry]
          && (!link_q[entry][0].valid || link_q[entry][0].on_channel)
          && (!link_q[entry][1].valid || link_q[entry][1].on_channel);
      elsewhere_vector[entry] = (link_q[entry][0].valid && !link_q[entry][0].same_slice)
          || (link_q[entry][1].valid && !link_q[entry][1].same_slice);
    end
  end

  // UNPARK FOLLOWER
  // A parked entry whose last unplaced predecessor by AXI ID is the unpark
  // choice of this cycle, on its own channel, can be chosen now to join right
  // behind it. Only the ID successor qualifies, which keeps the vector one-hot.
  // The choice is checked again when it is applied, as every unpark is.
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      logic id_follows;
      logic line_ok;
      id_follows = link_q[entry][0].valid && !link_q[entry][0].on_channel
          && (link_q[entry][0].index == unpark_index);
      line_ok = !link_q[entry][1].valid || link_q[entry][1].on_channel
          || (link_q[entry][1].index == unpark_index);
      follow_vector[entry] = parked_vector[entry] && id_follows && line_ok
          && (channel_q[entry] == unpark_channel);
    end
  end

  // Heads that leave in this cycle have no listed successor at a head, and
  // the port of a NACKed request is still paused, so the head check needs no
  // forwarding.
  assign hold_vector = pred_left_q | (settle_onehot_q & {ENTRIES{settle_valid_q && settle_hold_q}});

  // The egress scheduler keeps the hold bit of every list head in its own
  // register, so it is given the value that hold_vector takes next. The
  // parts of the decision and of the settling entry are scalars and are
  // matched by index there, which keeps them off the entry lookup.
  assign pred_left_next = left_seen_d;
  assign decision_hold = decision_valid && !(&decision_pred_ok);
  assign settle_hold = settle_valid_q && settle_hold_q;
  assign settle_index = settle_index_q;

  // DECISION PREDECESSORS
  // The links of an entry are set in C2 and keep their index, so the
  // predecessors of the C5 line are read from the entry in C4.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_pred_q <= '0;
    end else begin
      for (int kind = 0; kind < 2; kind++) begin
        decision_pred_q[kind] <= link_q[index_c4][kind].index;
      end
    end
  end

  // C5 DECISION
  // The predecessor's placement is read through the link only while the link
  // is valid, and a parked entry that joins in this cycle counts as placed
  // because it is appended ahead of the decision. That entry is matched by
  // index, so the late unpark valid comes last.
  always_comb begin
    for (int kind = 0; kind < 2; kind++) begin
      logic [IndexW-1:0] pred;
      logic same_channel;
      pred = decision_pred_q[kind];
      same_channel = channel_q[pred] == decision_channel;
      decision_on_channel[kind] = (placed_vector[pred] || (unpark_valid && (unpark_index == pred)))
          && same_channel;
      decision_pred_ok[kind] = !link_q[decision_index][kind].valid || decision_on_channel[kind];
      decision_settled[kind] = decision_on_channel[kind] && !leave_vector[pred];
      decision_same_slice[kind] = same_channel && (decision_channel != MemChannel)
          && !memory_vector[pred];
    end
  end

  // Every decision joins its list at once to keep the predecessor lookup off
  // the list update. One that should have parked is held, and it goes back to
  // parking when it reaches the head.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_valid_q <= 1'b0;
      settle_index_q <= '0;
      settle_onehot_q <= '0;
      settle_memory_q <= 1'b0;
      settle_hold_q <= 1'b0;
      settle_on_channel_q <= '0;
      settle_same_slice_q <= '0;
    end else begin
      settle_valid_q <= decision_valid;
      if (decision_valid) begin
        settle_index_q <= decision_index;
        settle_onehot_q <= decision_onehot;
        settle_memory_q <= decision_channel == MemChannel;
        settle_hold_q <= !(&decision_pred_ok);
        settle_on_channel_q <= decision_settled;
        settle_same_slice_q <= decision_same_slice;
      end
    end
  end

  // LINK UPDATE
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      logic is_decision;
      logic is_settle;
      logic to_memory;
      logic leave_seen;

      is_decision = decision_valid && decision_onehot[entry];
      is_settle   = settle_valid_q && settle_onehot_q[entry];
      to_memory   = memory_vector[entry];

      leave_seen  = 1'b0;
      for (int kind = 0; kind < 2; kind++) begin
        pred_link_t link;
        logic pred_leaves;
        logic pred_to_memory;
        logic joins_unpark;
        logic joins_settle;

        link = link_q[entry][kind];
        pred_leaves = link.valid && leave_vector[link.index];
        pred_to_memory = link.valid && memory_vector[link.index];
        joins_unpark = link.valid && unpark_valid && (unpark_index == link.index);
        joins_settle = link.valid && settle_valid_q && (settle_index_q == link.index);
        leave_seen |= pred_leaves;

        if (is_decision) begin
          link.on_channel = 1'b0;
          link.same_slice = 1'b0;
        end else if (is_settle) begin
          link.on_channel = settle_on_channel_q[kind];
          link.same_slice = settle_same_slice_q[kind];
        end else if (to_memory) begin
          link.on_channel = link.on_memory;
          link.same_slice = 1'b0;
        end
        link.on_channel &= !pred_leaves;
        link.on_memory &= !pred_leaves;
        link.same_slice &= !pred_to_memory;
        if (joins_unpark) begin
          link.on_channel |= unpark_channel == channel_d[entry];
          link.on_memory |= unpark_channel == MemChannel;
        end
        // A predecessor decided in the last cycle is recorded now, because
        // the decision's channel arrives too late to fan out to every link.
        // Its successors are still waiting for their own decisions, which set
        // on_channel, so only on_memory needs it.
        if (joins_settle && !pred_leaves) begin
          link.on_memory |= settle_memory_q;
        end
        link.valid &= !land_vector[link.index];

        if (link_valid_c2 && (link_index_c2 == IndexW'(unsigned'(entry)))) begin
          link.valid = link_pred_valid_c2[kind];
          link.index = link_pred_index_c2[kind];
          link.on_channel = 1'b0;
          link.on_memory = link_pred_mem_c2[kind] && !leave_vector[link_pred_index_c2[kind]];
          link.same_slice = 1'b0;
        end
        link_d[entry][kind] = link;
      end

      // A listed entry remembers that a predecessor left, even one that
      // came back to the same channel later and so sits behind it now. The
      // bit is read only at list heads, so it is cleared a cycle after the
      // entry leaves its list, which keeps the pick off this path.
      left_seen_d[entry] = (pred_left_q[entry] && listed_vector[entry]) || leave_seen;
      pred_left_d[entry] = left_seen_d[entry] || (is_settle && settle_hold_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_q <= '0;
      pred_left_q <= '0;
    end else begin
      link_q <= link_d;
      pred_left_q <= pred_left_d;
    end
  end

endmodule
