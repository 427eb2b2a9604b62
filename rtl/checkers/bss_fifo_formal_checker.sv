// Order and occupancy of bss_fifo against a shift-register model, proved formally.
module bss_fifo_formal_checker #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           in_valid,
    input logic                           in_ready,
    input logic [              WIDTH-1:0] in_data,
    input logic                           out_valid,
    input logic                           out_ready,
    input logic [              WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH + 1) - 1:0] count,
    input logic [    $clog2(DEPTH) - 1:0] write_pointer,
    input logic [    $clog2(DEPTH) - 1:0] read_pointer
);

  localparam int CountWidth = $clog2(DEPTH + 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(DEPTH);

  logic push;
  logic pop;
  logic [DEPTH-1:0][WIDTH-1:0] model_q;  // entry 0 is the oldest
  logic [DEPTH-1:0][WIDTH-1:0] model_next;
  logic [CountWidth-1:0] model_count_q;
  logic [CountWidth-1:0] model_count_next;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign model_count_next = model_count_q + CountWidth'(push) - CountWidth'(pop);

  // MODEL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count_q <= '0;
    end else if (push || pop) begin
      model_count_q <= model_count_next;
    end
  end

  always_comb begin
    model_next = pop ? model_q >> WIDTH : model_q;
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (push && CountWidth'(slot) == model_count_q - CountWidth'(pop)) begin
        model_next[slot] = in_data;
      end
    end
  end

  always_ff @(posedge clk) begin
    model_q <= model_next;
  end

  // OCCUPANCY
  formal_count_matches_model :
  assert property (@(posedge clk) disable iff (!rst_n) count == model_count_q)
  else $error("count %0d, model holds %0d", count, model_count_q);

  formal_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) !push || model_count_q != FullCount)
  else $error("entry accepted with %0d held", model_count_q);

  formal_valid_while_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (model_count_q != '0))
  else $error("out_valid is %0d with %0d held", out_valid, model_count_q);

  // The write pointer leads the read pointer by the count, modulo the depth.
  // This holds the proofs of the units around the FIFO by induction.
  formal_pointers_follow_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (int'(write_pointer) + DEPTH - int'(read_pointer)) % DEPTH == int'(count) % DEPTH)
  else $error("pointers %0d and %0d disagree with count %0d", write_pointer, read_pointer, count);

  // ORDER
  // The head must be the oldest entry not yet popped, so nothing is lost,
  // repeated or overtaken.
  formal_head_is_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid || out_data == model_q[0])
  else $error("head differs from the oldest entry");

endmodule
