// Single-error correction and double-error detection of a tag-table word.
module bss_ecc_decode
  import bss_pkg::*;
(
    input  logic [ TAG_WORD_W-1:0] word,
    output logic [TAG_ENTRY_W-1:0] entry,
    output logic                   corrected,
    output logic                   uncorrectable
);

  logic [TAG_ENTRY_W-1:0] stored_entry;
  logic [ECC_CHECK_W-1:0] stored_check;
  logic [ECC_CHECK_W-1:0] syndrome;
  logic [TAG_ENTRY_W-1:0] entry_flip;
  logic [ECC_CHECK_W-1:0] check_flip;

  assign stored_entry = word[TAG_ENTRY_W-1:0];
  assign stored_check = word[TAG_WORD_W-1:TAG_ENTRY_W];

  // SYNDROME
  // The inversion is a constant folded into each row's parity tree, so it
  // adds no gate to the read path.
  always_comb begin
    for (int row = 0; row < ECC_CHECK_W; row++) begin
      syndrome[row] = stored_check[row] ^ ECC_CHECK_INVERT[row]
          ^ (^(stored_entry & ECC_DATA_MASK[row]));
    end
  end

  // COLUMN MATCH
  // A syndrome equal to one column names the flipped bit. Entry columns have
  // weight three and check columns weight one, so at most one bit matches.
  always_comb begin
    for (int bit_index = 0; bit_index < TAG_ENTRY_W; bit_index++) begin
      logic [ECC_CHECK_W-1:0] column;
      for (int row = 0; row < ECC_CHECK_W; row++) begin
        column[row] = ECC_DATA_MASK[row][bit_index];
      end
      entry_flip[bit_index] = (syndrome == column);
    end
    for (int row = 0; row < ECC_CHECK_W; row++) begin
      check_flip[row] = (syndrome == ECC_CHECK_W'(1 << row));
    end
  end

  assign entry = stored_entry ^ entry_flip;
  assign corrected = (entry_flip != '0) || (check_flip != '0);
  assign uncorrectable = (syndrome != '0) && !corrected;

endmodule
