// Formal harness for a small bss_read_table with free reads and last beats.
module bss_read_table_harness #(
    parameter int ENTRIES = 4,
    parameter int ID_W = 2,
    parameter int SOURCES = 2
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         alloc_valid,
    input logic [SOURCES-1:0]           alloc_source,
    input logic [SOURCES-1:0][ID_W-1:0] alloc_ids,
    input logic                         end_valid,
    input logic [   ID_W-1:0]           end_id
);

  localparam int IndexW = $clog2(ENTRIES);

  logic started_q = 1'b0;
  logic free_valid;
  logic [IndexW-1:0] free_index;
  logic free_next;
  logic ended_valid;
  logic [IndexW-1:0] ended_index;
  logic ended_next_valid;
  logic [IndexW-1:0] ended_next_index;

  // RESET AT THE START
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // A read is offered only while an entry is free, as the gate ready does,
  // and one source is picked in every cycle, as the grant does.
  always_comb begin
    if (!free_valid) begin
      assume (!alloc_valid);
    end
    assume (alloc_source != '0 && (alloc_source & (alloc_source - 1'b1)) == '0);
  end

  /* verilator lint_off PINCONNECTEMPTY */
  bss_read_table #(
      .ENTRIES(ENTRIES),
      .ID_W   (ID_W),
      .SOURCES(SOURCES)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .free_valid      (free_valid),
      .free_index      (free_index),
      .free_next       (free_next),
      .alloc_valid     (alloc_valid),
      .alloc_source    (alloc_source),
      .alloc_ids       (alloc_ids),
      .alloc_head      (),
      .new_head        (),
      .end_valid       (end_valid),
      .end_id          (end_id),
      .ended_valid     (ended_valid),
      .ended_index     (ended_index),
      .ended_next_valid(ended_next_valid),
      .ended_next_index(ended_next_index)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
