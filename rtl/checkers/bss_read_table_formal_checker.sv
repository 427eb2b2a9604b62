// Order per ID of bss_read_table against an age matrix, for simulation and the proof.
module bss_read_table_formal_checker #(
    parameter int ENTRIES = 128,
    parameter int ID_W = 9,
    parameter bit ASSUME_ENDS = 1'b0,  // the proof assumes last beats only for held IDs
    localparam int IndexW = $clog2(ENTRIES)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              free_valid,
    input logic [IndexW-1:0] free_index,
    input logic              free_next,
    input logic              alloc_valid,
    input logic [  ID_W-1:0] alloc_id,
    input logic              alloc_head,
    input logic              new_head,
    input logic              end_valid,
    input logic [  ID_W-1:0] end_id,
    input logic              ended_valid,
    input logic [IndexW-1:0] ended_index,
    input logic              ended_next_valid,
    input logic [IndexW-1:0] ended_next_index
);

  // SHADOW
  // older_q[i][j] is set when held read i was taken before held read j.
  logic [ENTRIES-1:0] held_q;
  logic [ENTRIES-1:0][ID_W-1:0] held_id_q;
  logic [ENTRIES-1:0][ENTRIES-1:0] older_q;
  logic alloc_take;
  logic [ENTRIES-1:0] id_held;
  logic end_has_read;
  logic ended_is_oldest;
  logic next_expected;
  logic next_is_oldest;
  logic alloc_id_stays;
  logic [ENTRIES-1:0] held_next;
  logic taken_head_q;

  assign alloc_take = alloc_valid && free_valid;

  always_comb begin
    end_has_read = 1'b0;
    ended_is_oldest = held_q[ended_index] && held_id_q[ended_index] == end_id;
    for (int e = 0; e < ENTRIES; e++) begin
      id_held[e] = held_q[e] && held_id_q[e] == end_id;
      end_has_read = end_has_read || id_held[e];
      if (id_held[e] && older_q[e][ended_index]) begin
        ended_is_oldest = 1'b0;
      end
    end
  end

  // SUCCESSOR AND NEW HEAD
  always_comb begin
    next_expected = 1'b0;
    next_is_oldest = held_q[ended_next_index] && held_id_q[ended_next_index] == end_id
        && ended_next_index != ended_index;
    alloc_id_stays = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (id_held[e] && IndexW'(e) != ended_index) begin
        next_expected = 1'b1;
        if (older_q[e][ended_next_index]) begin
          next_is_oldest = 1'b0;
        end
      end
      if (held_q[e] && held_id_q[e] == alloc_id && !(ended_valid && IndexW'(e) == ended_index)) begin
        alloc_id_stays = 1'b1;
      end
    end
  end

  always_comb begin
    held_next = held_q;
    if (ended_valid) begin
      held_next[ended_index] = 1'b0;
    end
    if (alloc_take) begin
      held_next[free_index] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_head_q <= 1'b0;
    end else begin
      taken_head_q <= alloc_take && !alloc_id_stays;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      for (int e = 0; e < ENTRIES; e++) begin
        older_q[e] <= '0;
      end
    end else begin
      held_q <= held_next;
      if (alloc_take) begin
        for (int e = 0; e < ENTRIES; e++) begin
          older_q[e][free_index] <= held_q[e] && !(ended_valid && IndexW'(e) == ended_index);
          older_q[free_index][e] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_take) begin
      held_id_q[free_index] <= alloc_id;
    end
  end

  // LAST BEATS OF HELD IDS
  if (ASSUME_ENDS) begin : g_assume_ends
    formal_end_of_held_id :
    assume property (@(posedge clk) disable iff (!rst_n) !end_valid || end_has_read);
  end else begin : g_assert_ends
    formal_end_of_held_id :
    assert property (@(posedge clk) disable iff (!rst_n) !end_valid || end_has_read)
    else $error("last R beat of ID %h with no read of that ID outstanding", end_id);
  end

  // ORDER PER ID
  formal_every_end_found :
  assert property (@(posedge clk) disable iff (!rst_n) ended_valid == (end_valid && end_has_read))
  else $error("last beat of ID %h found %0d held reads", end_id, ended_valid);

  formal_ended_is_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) !ended_valid || ended_is_oldest)
  else $error("entry %0d ended for ID %h is not the oldest held read of the ID", ended_index, end_id);

  formal_successor_found :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ended_valid || ended_next_valid == next_expected)
  else $error("successor flag %0d for the end of ID %h", ended_next_valid, end_id);

  formal_successor_is_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ended_valid && ended_next_valid) || next_is_oldest)
  else $error("entry %0d named after the end of ID %h is not its next oldest", ended_next_index, end_id);

  formal_alloc_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      !alloc_take || alloc_head == !alloc_id_stays)
  else $error("new read of ID %h made head %0d against the held reads", alloc_id, alloc_head);

  formal_new_head :
  assert property (@(posedge clk) disable iff (!rst_n) new_head == taken_head_q)
  else $error("head flag %0d of the previous cycle's read differs from its held reads", new_head);

  // NOTHING DUPLICATED OR OVER THE SIZE
  formal_free_entry_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) !free_valid || !held_q[free_index])
  else $error("free entry %0d is held", free_index);

  formal_free_while_room :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid == (held_q != '1))
  else $error("free flag %0d with %0d entries held", free_valid, $countones(held_q));

  formal_free_next_is_room :
  assert property (@(posedge clk) disable iff (!rst_n) free_next == (held_next != '1))
  else $error("next free flag %0d disagrees with the held entries", free_next);

endmodule
