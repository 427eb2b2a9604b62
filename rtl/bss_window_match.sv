// Address window match over the sixteen windows of the line's bank.
module bss_window_match
  import bss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input window_t [NUM_BANKS-1:0][NUM_WINDOWS-1:0] windows,

    input  logic                   lookup_valid_c1,
    input  logic                   lookup_epoch_c1,
    input  logic                   lookup_read_c1,
    input  logic [LINE_ADDR_W-1:0] line_addr_c1,
    output logic                   hit_c2,
    output logic [TAG_INDEX_W-1:0] tag_index_c2
);

  logic [NUM_WINDOWS-1:0] kind_enable_c1;
  logic [NUM_WINDOWS-1:0] inside_c1;
  logic lookup_valid_c2_q;
  logic lookup_epoch_c2_q;
  logic [NUM_WINDOWS-1:0] inside_c2_q;
  logic [NUM_WINDOWS-1:0] first_one_hot;

  // C1 COMPARE
  for (genvar window = 0; window < NUM_WINDOWS; window++) begin : g_compare
    assign kind_enable_c1[window] = lookup_read_c1 ? windows[lookup_epoch_c1][window].read_enable
        : windows[lookup_epoch_c1][window].write_enable;
    assign inside_c1[window] = windows[lookup_epoch_c1][window].valid && kind_enable_c1[window]
        && (windows[lookup_epoch_c1][window].base <= line_addr_c1)
        && (line_addr_c1 <= windows[lookup_epoch_c1][window].limit);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_c2_q <= 1'b0;
    end else begin
      lookup_valid_c2_q <= lookup_valid_c1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_epoch_c2_q <= 1'b0;
      inside_c2_q <= '0;
    end else if (lookup_valid_c1) begin
      lookup_epoch_c2_q <= lookup_epoch_c1;
      inside_c2_q <= inside_c1;
    end
  end

  // C2 PRIORITY ENCODE
  // Each bit is checked against all the bits below it at once, which avoids
  // the carry chain of the add-one form.
  for (genvar window = 0; window < NUM_WINDOWS; window++) begin : g_first
    localparam logic [NUM_WINDOWS-1:0] Below = NUM_WINDOWS'((1 << window) - 1);
    assign first_one_hot[window] = inside_c2_q[window] && ((inside_c2_q & Below) == '0);
  end

  always_comb begin
    tag_index_c2 = '0;
    for (int window = 0; window < NUM_WINDOWS; window++) begin
      tag_index_c2 |= windows[lookup_epoch_c2_q][window].tag_index
          & {TAG_INDEX_W{first_one_hot[window]}};
    end
  end

  assign hit_c2 = lookup_valid_c2_q && (inside_c2_q != '0);

endmodule
