// Hazard CAM that links every new line to its youngest unlanded ID and line predecessors.
module bss_hazard_cam
  import bss_pkg::*;
#(
    parameter  int ENTRIES = NUM_ENTRIES,
    localparam int IndexW  = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // C1 LINE AND ENTRY STATE
    input logic                   line_valid_c1,
    input logic [     IndexW-1:0] line_index_c1,
    input logic [     PORT_W-1:0] line_port_c1,
    input logic [   AXI_ID_W-1:0] line_awid_c1,
    input logic [LINE_ADDR_W-1:0] line_addr_c1,
    input logic [    ENTRIES-1:0] entry_pending,     // allocated and not landed
    input logic [    ENTRIES-1:0] entry_land,        // landing in this cycle
    input logic [    ENTRIES-1:0] entry_placed_mem,  // listed or issued on memory
    input logic [    ENTRIES-1:0] entry_join_mem,    // decided for memory in this cycle
    input logic                   unpark_join_mem,   // the parked entry joins memory
    input logic [     IndexW-1:0] unpark_index,

    // STORED KEYS
    output logic [ENTRIES-1:0][LINE_ADDR_W-1:0] entry_line_addr,

    // C2 LINK
    output logic                          link_valid_c2,
    output logic [IndexW-1:0]             link_index_c2,
    output logic [       1:0]             link_pred_valid_c2,  // 0 ID, 1 line
    output logic [       1:0][IndexW-1:0] link_pred_index_c2,
    output logic [       1:0]             link_pred_mem_c2
);

  localparam int PredId = 0;
  localparam int PredLine = 1;

  logic [ENTRIES-1:0][PORT_W-1:0] port_q;
  logic [ENTRIES-1:0][AXI_ID_W-1:0] awid_q;
  logic [ENTRIES-1:0][LINE_ADDR_W-1:0] line_addr_q;
  logic [ENTRIES-1:0] id_tail_q;  // youngest allocated line of its AXI ID
  logic [ENTRIES-1:0] line_tail_q;  // youngest allocated line of its address

  logic [ENTRIES-1:0] id_equal;
  logic [ENTRIES-1:0] line_equal;
  logic [ENTRIES-1:0] id_hit;
  logic [ENTRIES-1:0] line_hit;
  logic [ENTRIES-1:0] alloc_onehot;

  logic [1:0][ENTRIES-1:0] match_q;
  logic link_valid_q;
  logic [IndexW-1:0] link_index_q;

  // C1 COMPARE
  // Only the tail of each ID and each address can match, so a hit is one-hot
  // and no age order is needed. A predecessor that lands in this cycle is
  // dropped here, and one that lands in the link cycle is dropped below.
  // An AXI ID orders lines of its own port only, while a line address orders
  // lines of both ports.
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      id_equal[entry]   = {port_q[entry], awid_q[entry]} == {line_port_c1, line_awid_c1};
      line_equal[entry] = line_addr_q[entry] == line_addr_c1;
    end
  end

  assign id_hit   = entry_pending & id_tail_q & id_equal;
  assign line_hit = entry_pending & line_tail_q & line_equal;

  always_comb begin
    alloc_onehot = '0;
    alloc_onehot[line_index_c1] = line_valid_c1;
  end

  // KEYS AND TAILS
  always_ff @(posedge clk) begin
    if (line_valid_c1) begin
      port_q[line_index_c1] <= line_port_c1;
      awid_q[line_index_c1] <= line_awid_c1;
      line_addr_q[line_index_c1] <= line_addr_c1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_tail_q   <= '0;
      line_tail_q <= '0;
    end else if (line_valid_c1) begin
      id_tail_q   <= (id_tail_q & ~id_hit) | alloc_onehot;
      line_tail_q <= (line_tail_q & ~line_hit) | alloc_onehot;
    end
  end

  assign entry_line_addr = line_addr_q;

  // C1 TO C2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_q <= '0;
      link_valid_q <= 1'b0;
      link_index_q <= '0;
    end else begin
      match_q[PredId] <= line_valid_c1 ? (id_hit & ~entry_land) : '0;
      match_q[PredLine] <= line_valid_c1 ? (line_hit & ~entry_land) : '0;
      link_valid_q <= line_valid_c1;
      link_index_q <= line_index_c1;
    end
  end

  // C2 LINK
  // The unpark valid comes late from the live check of the parked entry, so
  // it meets its match bit after the wide OR rather than in front of it.
  always_comb begin
    for (int kind = 0; kind < 2; kind++) begin
      link_pred_valid_c2[kind] = |(match_q[kind] & ~entry_land);
      link_pred_mem_c2[kind] = |(match_q[kind] & (entry_placed_mem | entry_join_mem))
          || (unpark_join_mem && match_q[kind][unpark_index]);
      link_pred_index_c2[kind] = '0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        link_pred_index_c2[kind] |= match_q[kind][entry] ? IndexW'(unsigned'(entry)) : '0;
      end
    end
  end

  assign link_valid_c2 = link_valid_q;
  assign link_index_c2 = link_index_q;

endmodule
