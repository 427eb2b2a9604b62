// Check bits of a tag-table entry under the (39,32) Hsiao code.
module bss_ecc_encode
  import bss_pkg::*;
(
    input  logic [TAG_ENTRY_W-1:0] entry,
    output logic [ TAG_WORD_W-1:0] word
);

  logic [ECC_CHECK_W-1:0] check;

  always_comb begin
    for (int row = 0; row < ECC_CHECK_W; row++) begin
      check[row] = ^(entry & ECC_DATA_MASK[row]);
    end
  end

  assign word = {check ^ ECC_CHECK_INVERT, entry};

endmodule
