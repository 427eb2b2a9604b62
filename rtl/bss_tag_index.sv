// Steering mode, tag index and sideband cause of the line in C2.
module bss_tag_index
  import bss_pkg::*;
(
    input logic                          valid_c2,
    input steer_mode_e                   bank_steer_mode_c2,   // MODE.STEER of the line's bank
    input logic                          scoped_c2,
    input steer_mode_e                   scope_steer_mode_c2,
    input logic        [TAG_INDEX_W-1:0] tag_base_c2,
    input logic        [ TAG_SIZE_W-1:0] tag_size_c2,

    // SIDEBAND FROM C1
    input logic                   tph_c2,
    input logic                   no_tph_c2,   // TPH = 0 with PH or ST nonzero
    input logic                   st_high_c2,  // ST at or above 1,024
    input logic [TAG_INDEX_W-1:0] st_index_c2,

    // RULE AND WINDOW HITS
    input logic                   rule_hit_c2,
    input logic [TAG_INDEX_W-1:0] rule_tag_index_c2,
    input logic                   window_hit_c2,
    input logic [TAG_INDEX_W-1:0] window_tag_index_c2,

    output logic                         lookup_c2,
    output logic       [TAG_INDEX_W-1:0] tag_index_c2,
    output err_cause_e                   sideband_c2
);

  steer_mode_e steer_mode;
  logic [TAG_INDEX_W-1:0] tph_index;
  logic out_of_scope;

  // LINE'S STEERING MODE
  assign steer_mode = scoped_c2 ? scope_steer_mode_c2 : bank_steer_mode_c2;

  // TPH INDEX
  // The scope fields read zero for an unscoped line, so its index is ST
  // through the same adder. Leaving out the select keeps the add, which
  // feeds the macro pins, as short as it can be.
  assign tph_index = tag_base_c2 + st_index_c2;

  // SCOPE RANGE
  // Bit 10 of TAG_SIZE alone marks a size of 1,024 or more, which every ST
  // below 1,024 fits.
  assign out_of_scope = st_high_c2
      || (!tag_size_c2[TAG_INDEX_W] && st_index_c2 >= tag_size_c2[TAG_INDEX_W-1:0]);

  always_comb begin
    sideband_c2 = ERR_NONE;
    if (no_tph_c2) begin
      sideband_c2 = ERR_SIDEBAND_NO_TPH;
    end else if (tph_c2 && steer_mode == STEER_TPH) begin
      if (!scoped_c2 && st_high_c2) begin
        sideband_c2 = ERR_SIDEBAND_ST_RANGE;
      end else if (scoped_c2 && out_of_scope) begin
        sideband_c2 = ERR_SIDEBAND_SCOPE_RANGE;
      end
    end
  end

  // TAG INDEX BY MODE
  always_comb begin
    lookup_c2 = 1'b0;
    tag_index_c2 = tph_index;
    case (steer_mode)
      STEER_TPH: begin
        lookup_c2 = tph_c2;
      end
      STEER_RULE: begin
        lookup_c2 = rule_hit_c2;
        tag_index_c2 = rule_tag_index_c2;
      end
      STEER_WINDOW: begin
        lookup_c2 = window_hit_c2;
        tag_index_c2 = window_tag_index_c2;
      end
      STEER_OFF: begin
        lookup_c2 = 1'b0;
      end
    endcase
    lookup_c2 = lookup_c2 && valid_c2 && (sideband_c2 == ERR_NONE);
  end

endmodule
