// Outstanding memory reads, kept in order per memory ID by a linked list of each ID.
module bss_read_table #(
    parameter int ENTRIES = 128,
    parameter int ID_W = 9,
    parameter int SOURCES = 1,
    localparam int IndexW = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // ALLOCATE
    output logic                         free_valid,    // an entry is free now, from flops
    output logic [ IndexW-1:0]           free_index,    // from flops
    output logic                         free_next,     // an entry will be free in the next cycle
    input  logic                         alloc_valid,
    input  logic [SOURCES-1:0]           alloc_source,  // one-hot, source of the offered read
    input  logic [SOURCES-1:0][ID_W-1:0] alloc_ids,     // next read ID of every source
    output logic                         alloc_head,    // the new read is the oldest held of its ID
    output logic                         new_head,      // alloc_head of the last cycle's taken read

    // END OF THE OLDEST READ OF AN ID
    input  logic              end_valid,
    input  logic [  ID_W-1:0] end_id,
    output logic              ended_valid,
    output logic [IndexW-1:0] ended_index,
    output logic              ended_next_valid,  // a younger read of the ID stays held
    output logic [IndexW-1:0] ended_next_index   // and becomes the oldest
);

  logic [ENTRIES-1:0] valid_q;
  logic [ENTRIES-1:0] head_q;  // oldest of its ID, but for a pending promotion or new head
  logic [ENTRIES-1:0] tail_q;  // youngest held read of its ID
  logic [ENTRIES-1:0][ID_W-1:0] id_q;
  logic [ENTRIES-1:0][IndexW-1:0] next_q;  // next younger read of the ID while not tail
  logic promote_valid_q;
  logic [IndexW-1:0] promote_index_q;
  logic taken_q;  // a read was taken in the previous cycle
  logic [IndexW-1:0] taken_index_q;
  logic [ENTRIES-1:0] link_q;  // the tail matched in the previous cycle
  logic [ENTRIES-1:0][IndexW-1:0] next_link;
  logic [ENTRIES-1:0] free_one_hot;

  // PENDING PROMOTION AND NEW HEAD
  // The successor of an ended head becomes head one cycle late, which keeps
  // the next-pointer decode out of the cycle of the ID compare. Until then it
  // is merged in here, so an end in the next cycle still finds it. A new read
  // that is head of its ID is merged in the same way.
  logic [ENTRIES-1:0] promote_one_hot;
  logic [ENTRIES-1:0] new_head_one_hot;
  logic [ENTRIES-1:0] head;

  assign promote_one_hot = promote_valid_q ? (ENTRIES'(1) << promote_index_q) : '0;
  assign new_head_one_hot = new_head ? (ENTRIES'(1) << taken_index_q) : '0;
  assign head = head_q | promote_one_hot | new_head_one_hot;

  // ID COMPARES
  // The tails are compared with every source's ID and the offered source is
  // picked after the compare, which keeps the source select off the late IDs
  // and halves their load.
  logic [ID_W-1:0] alloc_id;
  logic [ENTRIES-1:0] head_match;
  logic [ENTRIES-1:0][SOURCES-1:0] source_match;
  logic [ENTRIES-1:0] tail_match;
  logic [ENTRIES-1:0] alloc_one_hot;
  logic alloc_take;
  logic [IndexW-1:0] ended_next;
  logic ended_has_next;

  always_comb begin
    alloc_id = '0;
    for (int source = 0; source < SOURCES; source++) begin
      if (alloc_source[source]) begin
        alloc_id = alloc_id | alloc_ids[source];
      end
    end
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : g_match
    assign head_match[e] = end_valid && valid_q[e] && head[e] && (id_q[e] == end_id);
    for (genvar source = 0; source < SOURCES; source++) begin : g_source
      assign source_match[e][source] = alloc_source[source] && (id_q[e] == alloc_ids[source]);
    end
    assign tail_match[e] = valid_q[e] && tail_q[e] && (source_match[e] != '0);
  end

  assign alloc_take = alloc_valid && free_valid;
  assign alloc_one_hot = alloc_take ? free_one_hot : '0;

  // NEW HEAD
  // The new read is the head of its ID when no other read of the ID stays
  // held, which includes a tail that ends in this cycle. The tail compare
  // follows the late ID, so it is reduced in groups of 16 that are
  // registered, and the flag is formed from them in the next cycle.
  localparam int GroupSize = (ENTRIES < 16) ? ENTRIES : 16;
  localparam int Groups = ENTRIES / GroupSize;

  if (ENTRIES % GroupSize != 0) begin : g_group_check
    $error("bss_read_table needs ENTRIES below 16 or a multiple of 16");
  end

  logic [ENTRIES-1:0] tail_stays;
  logic [Groups-1:0] group_stays_q;

  assign tail_stays = tail_match & ~head_match;
  assign alloc_head = tail_stays == '0;
  assign new_head = taken_q && (group_stays_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_stays_q <= '0;
    end else begin
      for (int group = 0; group < Groups; group++) begin
        group_stays_q[group] <= tail_stays[group*GroupSize+:GroupSize] != '0;
      end
    end
  end

  // ENDED ENTRY
  // A taken read is linked behind its ID's old tail a cycle late, from
  // flops, and until then the link is read in place of the next pointer.
  // A matched tail behind which no read was taken stays the tail, and the
  // next pointer of a tail is never used, so taken_q is not needed here.
  for (genvar e = 0; e < ENTRIES; e++) begin : g_next_link
    assign next_link[e] = link_q[e] ? taken_index_q : next_q[e];
  end

  always_comb begin
    ended_index = '0;
    ended_next = '0;
    ended_has_next = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (head_match[e]) begin
        ended_index = ended_index | IndexW'(e);
        ended_next = ended_next | next_link[e];
        ended_has_next = ended_has_next | !tail_q[e];
      end
    end
  end

  assign ended_valid = head_match != '0;
  assign ended_next_valid = ended_has_next;
  assign ended_next_index = ended_next;

  // ENTRY FLAGS
  // The first free entry is made a tail in every cycle, taken or not. The
  // tail flag and ID of a free entry are never read, so only the valid flags
  // and the old tail's clear wait for alloc_valid.
  logic [ENTRIES-1:0] valid_next;
  logic [ENTRIES-1:0] head_next;
  logic [ENTRIES-1:0] tail_next;

  assign valid_next = (valid_q & ~head_match) | alloc_one_hot;
  assign head_next = head & ~head_match;
  assign tail_next = (tail_q & ~(alloc_take ? tail_match : '0)) | free_one_hot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      promote_valid_q <= 1'b0;
      promote_index_q <= '0;
      taken_q <= 1'b0;
      taken_index_q <= '0;
      link_q <= '0;
    end else begin
      valid_q <= valid_next;
      head_q  <= head_next;
      tail_q  <= tail_next;
      promote_valid_q <= ended_has_next;
      promote_index_q <= ended_next;
      taken_q <= alloc_take;
      taken_index_q <= free_index;
      link_q <= tail_match;
    end
  end

  // ENTRY FIELDS
  for (genvar e = 0; e < ENTRIES; e++) begin : g_fields
    always_ff @(posedge clk) begin
      if (free_one_hot[e]) begin
        id_q[e] <= alloc_id;
      end
    end

    always_ff @(posedge clk) begin
      if (link_q[e]) begin
        next_q[e] <= taken_index_q;
      end
    end
  end

  // FREE ENTRY
  // The index comes from the valid flops. An entry is free in the next cycle
  // when a read ends, when a second entry is free, or when the first free
  // entry is not taken, so alloc_valid meets only the last gate. The free
  // entries are counted up to two by a pair tree, apart from the find-first
  // prefix, which synthesis built as a chain.
  localparam int Leaves = 1 << IndexW;

  logic [IndexW:0][Leaves-1:0] level_free;
  logic [IndexW:0][Leaves-1:0] level_twice;
  logic second_free;

  /* verilator lint_off PINCONNECTEMPTY */
  bss_find_first #(
      .WIDTH(ENTRIES)
  ) u_free (
      .in_vector(~valid_q),
      .found    (),
      .index    (free_index),
      .one_hot  (free_one_hot)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    level_free[0] = '0;
    level_free[0][ENTRIES-1:0] = ~valid_q;
  end

  assign level_twice[0] = '0;

  for (genvar level = 0; level < IndexW; level++) begin : g_free_count
    localparam int Pairs = Leaves >> (level + 1);

    for (genvar pair = 0; pair < Leaves; pair++) begin : g_pair
      if (pair < Pairs) begin : g_used
        assign level_free[level+1][pair] = level_free[level][2*pair] || level_free[level][2*pair+1];
        assign level_twice[level+1][pair] = level_twice[level][2*pair]
            || level_twice[level][2*pair+1]
            || (level_free[level][2*pair] && level_free[level][2*pair+1]);
      end else begin : g_unused
        assign level_free[level+1][pair] = 1'b0;
        assign level_twice[level+1][pair] = 1'b0;
      end
    end
  end

  assign free_valid = level_free[IndexW][0];
  assign second_free = level_twice[IndexW][0];
  assign free_next = ended_valid || second_free || (free_valid && !alloc_valid);

endmodule
