// Double-banked steering-tag table in eight single-port macros.
module bss_tag_table
  import bss_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic active_bank,

    // LOOKUP
    input  logic                         lookup_valid_c2,
    input  logic                         lookup_epoch_c2,
    input  logic       [TAG_INDEX_W-1:0] lookup_index_c2,
    output tag_entry_t                   entry_c3,

    // APB ACCESS TO THE SHADOW BANK
    input  tag_access_t                  rgs_cls_tag_access,
    output logic        [APB_DATA_W-1:0] cls_rgs_tag_rdata,

    output logic cls_all_init_done
);

  localparam int NumMacros = NUM_BANKS * TAG_MACROS_PER_BANK;
  localparam int MacroW = $clog2(NumMacros);
  localparam int EntryW = $bits(tag_entry_t);

  logic [TAG_MACRO_ADDR_W-1:0] sweep_address_q;
  logic init_done_q;

  logic [MacroW-1:0] lookup_macro;
  logic [MacroW-1:0] access_macro;
  logic [NumMacros-1:0] lookup_hit;
  logic [NumMacros-1:0] access_hit;
  logic [NumMacros-1:0][EntryW-1:0] read_data;
  logic [MacroW-1:0] lookup_macro_c3_q;
  logic [MacroW-1:0] access_macro_q;

  // RESET SWEEP
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_address_q <= '0;
      init_done_q <= 1'b0;
    end else if (!init_done_q) begin
      sweep_address_q <= sweep_address_q + 1'b1;
      init_done_q <= (sweep_address_q == '1);
    end
  end

  assign cls_all_init_done = init_done_q;

  // MACRO SELECT
  // A macro holds a quarter of one bank, picked by the top two index bits.
  assign lookup_macro = {lookup_epoch_c2, lookup_index_c2[TAG_INDEX_W-1-:MacroW-1]};
  assign access_macro = {!active_bank, rgs_cls_tag_access.index[TAG_INDEX_W-1-:MacroW-1]};

  for (genvar macro = 0; macro < NumMacros; macro++) begin : g_macro
    logic enable;
    logic write;
    logic [TAG_MACRO_ADDR_W-1:0] address;
    logic [EntryW-1:0] write_data;

    assign lookup_hit[macro] = lookup_valid_c2 && (lookup_macro == MacroW'(macro));
    assign access_hit[macro] = rgs_cls_tag_access.valid && (access_macro == MacroW'(macro));

    // The sweep owns every macro until it ends, then lookups go ahead of APB.
    always_comb begin
      enable = 1'b1;
      write = 1'b1;
      address = sweep_address_q;
      write_data = '0;
      if (init_done_q) begin
        enable = lookup_hit[macro] || access_hit[macro];
        write = !lookup_hit[macro] && rgs_cls_tag_access.write;
        address = lookup_hit[macro] ? lookup_index_c2[TAG_MACRO_ADDR_W-1:0]
            : rgs_cls_tag_access.index[TAG_MACRO_ADDR_W-1:0];
        write_data = rgs_cls_tag_access.wdata;
      end
    end

    bss_ram_1rw #(
        .ADDR_WIDTH(TAG_MACRO_ADDR_W),
        .DATA_WIDTH(EntryW)
    ) u_ram (
        .clk       (clk),
        .enable    (enable),
        .write     (write),
        .address   (address),
        .write_data(write_data),
        .read_data (read_data[macro])
    );
  end

  // READ DATA
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_macro_c3_q <= '0;
    end else if (lookup_valid_c2) begin
      lookup_macro_c3_q <= lookup_macro;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_macro_q <= '0;
    end else if (rgs_cls_tag_access.valid && !rgs_cls_tag_access.write) begin
      access_macro_q <= access_macro;
    end
  end

  assign entry_c3 = tag_entry_t'(read_data[lookup_macro_c3_q]);
  assign cls_rgs_tag_rdata = read_data[access_macro_q];

endmodule
