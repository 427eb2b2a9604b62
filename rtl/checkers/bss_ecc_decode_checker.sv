// Decode of one tag-table word against an encoder of the checker's own.
module bss_ecc_decode_checker
  import bss_pkg::*;
(
    input logic                   clk,
    input logic [ TAG_WORD_W-1:0] word,
    input logic [TAG_ENTRY_W-1:0] entry,
    input logic                   corrected,
    input logic                   uncorrectable
);

  // The masks of C0 to C6 are typed here again instead of taken from the
  // package, so that a fault in the shared table fails these assertions.
  localparam logic [TAG_ENTRY_W-1:0] CheckMask[ECC_CHECK_W] = '{
      32'h00001FFF,
      32'h007FE00F,
      32'h1F81E0F0,
      32'h638E2311,
      32'hACB24D22,
      32'hD5549644,
      32'hFA691888
  };
  localparam logic [ECC_CHECK_W-1:0] CheckInvert = 7'h03;  // C0 and C1 stored inverted
  localparam logic [TAG_WORD_W-1:0] AllOnes = '1;

  logic                   word_known;
  logic [TAG_ENTRY_W-1:0] stored_entry;
  logic [ECC_CHECK_W-1:0] stored_check;
  logic [ECC_CHECK_W-1:0] expected_check;
  logic [ECC_CHECK_W-1:0] syndrome;
  logic [ TAG_WORD_W-1:0] flipped_bit;  // one-hot when the syndrome names a bit
  logic                   one_flip;
  logic [TAG_ENTRY_W-1:0] corrected_entry;

  // An unknown bit keeps word ^ word unknown in a four-state simulator, so
  // this skips words not yet read. It stands in for $isunknown, which the
  // proof's front end does not take.
  assign word_known   = ((word ^ word) === '0);
  assign stored_entry = word[TAG_ENTRY_W-1:0];
  assign stored_check = word[TAG_WORD_W-1:TAG_ENTRY_W];

  // ENCODER
  always_comb begin
    for (int check = 0; check < ECC_CHECK_W; check++) begin
      expected_check[check] = ^(stored_entry & CheckMask[check]);
    end
  end

  assign syndrome = stored_check ^ CheckInvert ^ expected_check;

  // BIT NAMED BY THE SYNDROME
  always_comb begin
    for (int bit_index = 0; bit_index < TAG_ENTRY_W; bit_index++) begin
      logic [ECC_CHECK_W-1:0] column;
      for (int check = 0; check < ECC_CHECK_W; check++) begin
        column[check] = CheckMask[check][bit_index];
      end
      flipped_bit[bit_index] = (syndrome == column);
    end
    for (int check = 0; check < ECC_CHECK_W; check++) begin
      flipped_bit[TAG_ENTRY_W+check] = (syndrome == ECC_CHECK_W'(1 << check));
    end
  end

  assign one_flip = (flipped_bit != '0);
  assign corrected_entry = stored_entry ^ flipped_bit[TAG_ENTRY_W-1:0];

  // DECODE
  ecc_clean_word :
  assert property (@(posedge clk) !word_known || syndrome != '0
      || (entry == stored_entry && !corrected && !uncorrectable))
  else $error("clean word %h decoded to %h", word, entry);

  // A macro stuck at 0 or at 1 must never read as a clean or corrected word.
  ecc_zero_word_uncorrectable :
  assert property (@(posedge clk) !word_known || word != '0
      || (syndrome == 7'h03 && uncorrectable && !corrected))
  else $error("all-zero word with syndrome %h decoded with corrected %b", syndrome, corrected);

  ecc_one_word_uncorrectable :
  assert property (@(posedge clk) !word_known || word != AllOnes
      || (syndrome == 7'h75 && uncorrectable && !corrected))
  else $error("all-one word with syndrome %h decoded with corrected %b", syndrome, corrected);

  ecc_one_flip_corrected :
  assert property (@(posedge clk) !word_known || !one_flip
      || (entry == corrected_entry && corrected && !uncorrectable))
  else $error("word %h decoded to %h, expected %h corrected", word, entry, corrected_entry);

  ecc_other_uncorrectable :
  assert property (@(posedge clk) !word_known || syndrome == '0 || one_flip
      || (uncorrectable && !corrected))
  else $error("word %h with syndrome %b not flagged uncorrectable", word, syndrome);

endmodule
