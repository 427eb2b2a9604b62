// Outstanding memory reads, kept in order per memory ID by a linked list of each ID.
module bss_read_table #(
    parameter int ENTRIES = 128,
    parameter int ID_W = 9,
    localparam int IndexW = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // ALLOCATE
    output logic              free_valid,  // an entry is free in this cycle, from flops
    output logic [IndexW-1:0] free_index,  // from flops
    output logic              free_next,   // an entry will be free in the next cycle
    input  logic              alloc_valid,
    input  logic [  ID_W-1:0] alloc_id,
    output logic              alloc_head,  // the new read is the oldest held of its ID

    // END OF THE OLDEST READ OF AN ID
    input  logic              end_valid,
    input  logic [  ID_W-1:0] end_id,
    output logic              ended_valid,
    output logic [IndexW-1:0] ended_index,
    output logic              ended_next_valid,  // a younger read of the ID stays held
    output logic [IndexW-1:0] ended_next_index   // and becomes the oldest
);

  logic [ENTRIES-1:0] valid_q;
  logic [ENTRIES-1:0] head_q;  // oldest held read of its ID, but for a pending promotion
  logic [ENTRIES-1:0] tail_q;  // youngest held read of its ID
  logic [ENTRIES-1:0][ID_W-1:0] id_q;
  logic [ENTRIES-1:0][IndexW-1:0] next_q;  // next younger read of the ID while not tail
  logic promote_valid_q;
  logic [IndexW-1:0] promote_index_q;

  // PENDING PROMOTION
  // The successor of an ended head becomes head one cycle late, which keeps
  // the next-pointer decode out of the cycle of the ID compare. Until then it
  // is merged in here, so an end in the next cycle still finds it.
  logic [ENTRIES-1:0] promote_one_hot;
  logic [ENTRIES-1:0] head;

  assign promote_one_hot = promote_valid_q ? (ENTRIES'(1) << promote_index_q) : '0;
  assign head = head_q | promote_one_hot;

  // ID COMPARES
  logic [ENTRIES-1:0] head_match;
  logic [ENTRIES-1:0] tail_match;
  logic [ENTRIES-1:0] alloc_one_hot;
  logic alloc_take;
  logic [IndexW-1:0] ended_next;
  logic ended_has_next;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_match
    assign head_match[e] = end_valid && valid_q[e] && head[e] && (id_q[e] == end_id);
    assign tail_match[e] = valid_q[e] && tail_q[e] && (id_q[e] == alloc_id);
  end

  assign alloc_take = alloc_valid && free_valid;
  assign alloc_one_hot = alloc_take ? (ENTRIES'(1) << free_index) : '0;

  // The new read is the head of its ID when no other read of the ID stays
  // held, which includes a tail that ends in this cycle.
  assign alloc_head = (tail_match & ~head_match) == '0;

  // ENDED ENTRY
  always_comb begin
    ended_index = '0;
    ended_next = '0;
    ended_has_next = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (head_match[e]) begin
        ended_index = ended_index | IndexW'(e);
        ended_next = ended_next | next_q[e];
        ended_has_next = ended_has_next | !tail_q[e];
      end
    end
  end

  assign ended_valid = head_match != '0;
  assign ended_next_valid = ended_has_next;
  assign ended_next_index = ended_next;

  // ENTRY FLAGS
  logic [ENTRIES-1:0] valid_next;
  logic [ENTRIES-1:0] head_next;
  logic [ENTRIES-1:0] tail_next;

  assign valid_next = (valid_q & ~head_match) | alloc_one_hot;
  assign head_next = (head & ~head_match) | (alloc_head ? alloc_one_hot : '0);
  assign tail_next = alloc_take ? ((tail_q & ~tail_match) | alloc_one_hot) : tail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      promote_valid_q <= 1'b0;
      promote_index_q <= '0;
    end else begin
      valid_q <= valid_next;
      head_q  <= head_next;
      tail_q  <= tail_next;
      promote_valid_q <= ended_has_next;
      promote_index_q <= ended_next;
    end
  end

  // ENTRY FIELDS
  for (genvar e = 0; e < ENTRIES; e++) begin : g_fields
    always_ff @(posedge clk) begin
      if (alloc_one_hot[e]) begin
        id_q[e] <= alloc_id;
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_take && tail_match[e]) begin
        next_q[e] <= free_index;
      end
    end
  end

  // FREE ENTRY
  // The index comes from the valid flops, and the room for the next cycle is
  // a plain reduction, so no priority encode follows the ID compare.
  /* verilator lint_off PINCONNECTEMPTY */
  bss_find_first #(
      .WIDTH(ENTRIES)
  ) u_free (
      .in_vector(~valid_q),
      .found    (free_valid),
      .index    (free_index),
      .one_hot  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign free_next = valid_next != '1;

endmodule
