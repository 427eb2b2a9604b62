// Outstanding memory reads, kept in order per memory ID by a linked list of each ID.
module bss_read_table #(
    parameter int ENTRIES = 128,
    parameter int ID_W = 9,
    parameter int DATA_W = 6,
    localparam int IndexW = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // ALLOCATE
    output logic              free_valid,  // registered, an entry is free in this cycle
    output logic [IndexW-1:0] free_index,  // registered
    output logic              free_next,   // an entry will be free in the next cycle
    input  logic              alloc_valid,
    input  logic [  ID_W-1:0] alloc_id,
    input  logic [DATA_W-1:0] alloc_data,

    // END BY THE LAST BEAT
    input  logic              end_valid,
    input  logic [  ID_W-1:0] end_id,
    output logic              ended_valid,
    output logic [IndexW-1:0] ended_index,
    output logic [DATA_W-1:0] ended_data
);

  logic [ENTRIES-1:0] valid_q;
  logic [ENTRIES-1:0] head_q;  // oldest outstanding read of its ID
  logic [ENTRIES-1:0] tail_q;  // youngest outstanding read of its ID
  logic [ENTRIES-1:0][ID_W-1:0] id_q;
  logic [ENTRIES-1:0][IndexW-1:0] next_q;  // next younger read of the ID while not tail
  logic [ENTRIES-1:0][DATA_W-1:0] data_q;

  // ID COMPARES
  logic [ENTRIES-1:0] head_match;
  logic [ENTRIES-1:0] tail_match;
  logic [ENTRIES-1:0] alloc_one_hot;
  logic alloc_take;
  logic alloc_is_head;
  logic [IndexW-1:0] ended_next;
  logic ended_has_next;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_match
    assign head_match[e] = end_valid && valid_q[e] && head_q[e] && (id_q[e] == end_id);
    assign tail_match[e] = valid_q[e] && tail_q[e] && (id_q[e] == alloc_id);
  end

  assign alloc_take = alloc_valid && free_valid;
  assign alloc_one_hot = alloc_take ? (ENTRIES'(1) << free_index) : '0;

  // The new read is the head of its ID when no other read of the ID stays
  // held, which includes a tail that its last beat ends in this cycle.
  assign alloc_is_head = (tail_match & ~head_match) == '0;

  // ENDED ENTRY
  always_comb begin
    ended_index = '0;
    ended_data = '0;
    ended_next = '0;
    ended_has_next = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (head_match[e]) begin
        ended_index = ended_index | IndexW'(e);
        ended_data = ended_data | data_q[e];
        ended_next = ended_next | next_q[e];
        ended_has_next = ended_has_next | !tail_q[e];
      end
    end
  end

  assign ended_valid = head_match != '0;

  // ENTRY FLAGS
  logic [ENTRIES-1:0] valid_next;
  logic [ENTRIES-1:0] head_next;
  logic [ENTRIES-1:0] tail_next;
  logic [ENTRIES-1:0] promote;

  assign promote = ended_has_next ? (ENTRIES'(1) << ended_next) : '0;
  assign valid_next = (valid_q & ~head_match) | alloc_one_hot;
  assign head_next = (head_q & ~head_match) | promote | (alloc_is_head ? alloc_one_hot : '0);
  assign tail_next = alloc_take ? ((tail_q & ~tail_match) | alloc_one_hot) : tail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
    end else begin
      valid_q <= valid_next;
      head_q  <= head_next;
      tail_q  <= tail_next;
    end
  end

  // ENTRY FIELDS
  for (genvar e = 0; e < ENTRIES; e++) begin : g_fields
    always_ff @(posedge clk) begin
      if (alloc_one_hot[e]) begin
        id_q[e]   <= alloc_id;
        data_q[e] <= alloc_data;
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_take && tail_match[e]) begin
        next_q[e] <= free_index;
      end
    end
  end

  // FREE ENTRY FOR THE NEXT CYCLE
  logic found_next;
  logic [IndexW-1:0] index_next;

  /* verilator lint_off PINCONNECTEMPTY */
  bss_find_first #(
      .WIDTH(ENTRIES)
  ) u_free (
      .in_vector(~valid_next),
      .found    (found_next),
      .index    (index_next),
      .one_hot  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign free_next = found_next;

  // The table is empty after reset, so entry 0 is free in the first cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid <= 1'b1;
      free_index <= '0;
    end else begin
      free_valid <= found_next;
      free_index <= index_next;
    end
  end

endmodule
