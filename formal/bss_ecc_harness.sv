// Formal harness for the tag-table codec with a free entry, free flips and a free word.
module bss_ecc_harness
  import bss_pkg::*;
#(
    parameter int POSITION_W = $clog2(TAG_WORD_W)
) (
    input logic                   clk,
    input logic [TAG_ENTRY_W-1:0] entry,
    input logic [ POSITION_W-1:0] first_position,
    input logic [ POSITION_W-1:0] second_position,
    input logic [ TAG_WORD_W-1:0] any_word
);

  logic [ TAG_WORD_W-1:0] word;
  logic [ TAG_WORD_W-1:0] first_flip;
  logic [ TAG_WORD_W-1:0] second_flip;
  logic [ TAG_WORD_W-1:0] one_flip_word;
  logic [ TAG_WORD_W-1:0] two_flip_word;
  logic [ TAG_WORD_W-1:0] zero_entry_word;

  logic [TAG_ENTRY_W-1:0] clean_entry;
  logic                   clean_corrected;
  logic                   clean_uncorrectable;
  logic [TAG_ENTRY_W-1:0] one_flip_entry;
  logic                   one_flip_corrected;
  logic                   one_flip_uncorrectable;
  logic [TAG_ENTRY_W-1:0] two_flip_entry;
  logic                   two_flip_corrected;
  logic                   two_flip_uncorrectable;
  logic [TAG_ENTRY_W-1:0] any_entry;
  logic                   any_corrected;
  logic                   any_uncorrectable;
  logic [TAG_ENTRY_W-1:0] zero_word_entry;
  logic                   zero_word_corrected;
  logic                   zero_word_uncorrectable;
  logic [TAG_ENTRY_W-1:0] one_word_entry;
  logic                   one_word_corrected;
  logic                   one_word_uncorrectable;

  // FLIP POSITIONS
  always_comb begin
    assume (int'(first_position) < TAG_WORD_W);
    assume (int'(second_position) < TAG_WORD_W);
  end

  assign first_flip = TAG_WORD_W'(1) << first_position;
  assign second_flip = TAG_WORD_W'(1) << second_position;
  assign one_flip_word = word ^ first_flip;
  assign two_flip_word = word ^ first_flip ^ second_flip;

  // ENCODERS
  bss_ecc_encode u_encode (
      .entry(entry),
      .word (word)
  );

  bss_ecc_encode u_encode_zero (
      .entry('0),
      .word (zero_entry_word)
  );

  // DECODERS
  bss_ecc_decode u_decode_clean (
      .word         (word),
      .entry        (clean_entry),
      .corrected    (clean_corrected),
      .uncorrectable(clean_uncorrectable)
  );

  bss_ecc_decode u_decode_one_flip (
      .word         (one_flip_word),
      .entry        (one_flip_entry),
      .corrected    (one_flip_corrected),
      .uncorrectable(one_flip_uncorrectable)
  );

  bss_ecc_decode u_decode_two_flips (
      .word         (two_flip_word),
      .entry        (two_flip_entry),
      .corrected    (two_flip_corrected),
      .uncorrectable(two_flip_uncorrectable)
  );

  bss_ecc_decode u_decode_any (
      .word         (any_word),
      .entry        (any_entry),
      .corrected    (any_corrected),
      .uncorrectable(any_uncorrectable)
  );

  // Words that a stuck macro reads
  bss_ecc_decode u_decode_zero_word (
      .word         ('0),
      .entry        (zero_word_entry),
      .corrected    (zero_word_corrected),
      .uncorrectable(zero_word_uncorrectable)
  );

  bss_ecc_decode u_decode_one_word (
      .word         ('1),
      .entry        (one_word_entry),
      .corrected    (one_word_corrected),
      .uncorrectable(one_word_uncorrectable)
  );

  // The simulation checker runs on every decoder, so its own masks also
  // check the encoder's words.
  bss_ecc_decode_checker u_check_clean (
      .clk          (clk),
      .word         (word),
      .entry        (clean_entry),
      .corrected    (clean_corrected),
      .uncorrectable(clean_uncorrectable)
  );

  bss_ecc_decode_checker u_check_one_flip (
      .clk          (clk),
      .word         (one_flip_word),
      .entry        (one_flip_entry),
      .corrected    (one_flip_corrected),
      .uncorrectable(one_flip_uncorrectable)
  );

  bss_ecc_decode_checker u_check_two_flips (
      .clk          (clk),
      .word         (two_flip_word),
      .entry        (two_flip_entry),
      .corrected    (two_flip_corrected),
      .uncorrectable(two_flip_uncorrectable)
  );

  bss_ecc_decode_checker u_check_any (
      .clk          (clk),
      .word         (any_word),
      .entry        (any_entry),
      .corrected    (any_corrected),
      .uncorrectable(any_uncorrectable)
  );

  // ENCODE THEN DECODE
  formal_zero_entry_codeword :
  assert property (@(posedge clk) zero_entry_word == 39'h03_0000_0000);

  formal_clean_word :
  assert property (@(posedge clk) clean_entry == entry && !clean_corrected && !clean_uncorrectable);

  formal_one_flip_corrected :
  assert property (@(posedge clk)
      one_flip_entry == entry && one_flip_corrected && !one_flip_uncorrectable);

  formal_two_flips_uncorrectable :
  assert property (@(posedge clk) first_position == second_position
      || (two_flip_uncorrectable && !two_flip_corrected));

  // STUCK WORDS
  formal_zero_word_uncorrectable :
  assert property (@(posedge clk)
      zero_word_uncorrectable && !zero_word_corrected && zero_word_entry == '0);

  formal_one_word_uncorrectable :
  assert property (@(posedge clk)
      one_word_uncorrectable && !one_word_corrected && one_word_entry == '1);

endmodule
