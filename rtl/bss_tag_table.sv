// Double-banked steering-tag table with SECDED words in sixteen single-port macros.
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
    output logic                         corrected_c3,
    output logic                         uncorrectable_c3,

    // APB ACCESS TO THE SHADOW BANK
    input  tag_access_t                  rgs_cls_tag_access,
    output logic        [APB_DATA_W-1:0] cls_rgs_tag_rdata,
    output logic                         cls_rgs_tag_uncorrectable,
    output logic                         read_corrected,
    output tag_ref_t                     read_tag,

    output logic cls_all_init_done
);

  localparam int NumMacros = NUM_BANKS * TAG_MACROS_PER_BANK;
  localparam int MacroW = $clog2(NumMacros);
  localparam int NumRequesters = 3;
  localparam int RequestSweep = 0;
  localparam int RequestLookup = 1;
  localparam int RequestApb = 2;
  localparam logic [TAG_WORD_W-1:0] SweepWord = {ECC_CHECK_INVERT, {TAG_ENTRY_W{1'b0}}};

  logic [TAG_MACRO_ADDR_W-1:0] sweep_address_q;
  logic init_done_q;

  logic [MacroW-1:0] lookup_macro;
  logic [MacroW-1:0] access_macro;
  logic [NumMacros-1:0] lookup_hit;
  logic [NumMacros-1:0] access_hit;
  logic [NumMacros-1:0][NumRequesters-1:0] macro_request;
  logic [NumMacros-1:0] macro_write;
  logic [NumMacros-1:0][TAG_MACRO_ADDR_W-1:0] macro_address;
  logic [TAG_WORD_W-1:0] macro_write_data;
  logic [NumMacros-1:0][TAG_ENTRY_W-1:0] decoded_entry;
  logic [NumMacros-1:0] decoded_corrected;
  logic [NumMacros-1:0] decoded_uncorrectable;
  logic [MacroW-1:0] lookup_macro_c3_q;
  logic read_valid_q;
  logic [MacroW-1:0] access_macro_q;
  tag_ref_t read_tag_q;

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

  // WRITE WORD
  assign macro_write_data = init_done_q ? rgs_cls_tag_access.word : SweepWord;

  // MACRO SELECT
  // A macro holds one eighth of one bank, picked by the top three index bits.
  assign lookup_macro = {lookup_epoch_c2, lookup_index_c2[TAG_INDEX_W-1-:MacroW-1]};
  assign access_macro = {!active_bank, rgs_cls_tag_access.index[TAG_INDEX_W-1-:MacroW-1]};

  for (genvar macro = 0; macro < NumMacros; macro++) begin : g_macro
    logic [TAG_WORD_W-1:0] read_data;

    assign lookup_hit[macro] = lookup_valid_c2 && (lookup_macro == MacroW'(macro));
    assign access_hit[macro] = rgs_cls_tag_access.valid && (access_macro == MacroW'(macro));

    // The sweep owns every macro until it ends, then lookups go ahead of APB.
    // Each request reaches the wrapper ungated, so that two meeting on one
    // macro trip its checker.
    assign macro_request[macro][RequestSweep] = !init_done_q;
    assign macro_request[macro][RequestLookup] = lookup_hit[macro];
    assign macro_request[macro][RequestApb] = access_hit[macro];

    always_comb begin
      macro_write[macro]   = 1'b1;
      macro_address[macro] = sweep_address_q;
      if (init_done_q) begin
        macro_write[macro] = !lookup_hit[macro] && rgs_cls_tag_access.write;
        macro_address[macro] = lookup_hit[macro] ? lookup_index_c2[TAG_MACRO_ADDR_W-1:0]
            : rgs_cls_tag_access.index[TAG_MACRO_ADDR_W-1:0];
      end
    end

    bss_ram_1rw #(
        .ADDR_WIDTH    (TAG_MACRO_ADDR_W),
        .DATA_WIDTH    (TAG_WORD_W),
        .NUM_REQUESTERS(NumRequesters)
    ) u_ram (
        .clk       (clk),
        .request   (macro_request[macro]),
        .write     (macro_write[macro]),
        .address   (macro_address[macro]),
        .write_data(macro_write_data),
        .read_data (read_data)
    );

    // Each macro has its own decoder ahead of the read mux, so the syndrome
    // runs beside the select fan-out instead of after it.
    bss_ecc_decode u_decode (
        .word         (read_data),
        .entry        (decoded_entry[macro]),
        .corrected    (decoded_corrected[macro]),
        .uncorrectable(decoded_uncorrectable[macro])
    );
  end

  // LOOKUP READ
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_macro_c3_q <= '0;
    end else if (lookup_valid_c2) begin
      lookup_macro_c3_q <= lookup_macro;
    end
  end

  assign entry_c3 = tag_entry_t'(decoded_entry[lookup_macro_c3_q]);
  assign corrected_c3 = decoded_corrected[lookup_macro_c3_q];
  assign uncorrectable_c3 = decoded_uncorrectable[lookup_macro_c3_q];

  // APB READ
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= rgs_cls_tag_access.valid && !rgs_cls_tag_access.write;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_macro_q <= '0;
      read_tag_q <= '0;
    end else if (rgs_cls_tag_access.valid && !rgs_cls_tag_access.write) begin
      access_macro_q <= access_macro;
      read_tag_q <= '{bank: !active_bank, index: rgs_cls_tag_access.index};
    end
  end

  assign cls_rgs_tag_rdata = decoded_entry[access_macro_q];
  assign cls_rgs_tag_uncorrectable = read_valid_q && decoded_uncorrectable[access_macro_q];
  assign read_corrected = read_valid_q && decoded_corrected[access_macro_q];
  assign read_tag = read_tag_q;

endmodule
