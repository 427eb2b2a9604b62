// Exhaustive flip testbench for the tag-table encoder and decoder.
module tb_bss_ecc;
  import bss_pkg::*;

  localparam int RandomEntries = 200;
  localparam int ThreeFlipWords = 3000;
  localparam int RandomWords = 3000;
  localparam int PairsPerWord = TAG_WORD_W * (TAG_WORD_W - 1) / 2;
  localparam int MaxCycles = 400000;

  logic                   clk;
  int                     passed;
  int                     failed;
  int                     cycle;

  logic [TAG_ENTRY_W-1:0] encode_entry;
  logic [ TAG_WORD_W-1:0] encode_word;
  logic [ TAG_WORD_W-1:0] flip_mask;
  logic [ TAG_WORD_W-1:0] decode_word;
  logic [TAG_ENTRY_W-1:0] decode_entry;
  logic                   decode_corrected;
  logic                   decode_uncorrectable;

  // Counts of what was applied
  int                     entries;
  int                     clean_words;
  int                     one_flip_words;
  int                     two_flip_words;
  int                     three_flip_corrected;
  int                     three_flip_uncorrectable;
  int                     random_clean;
  int                     random_corrected;
  int                     random_uncorrectable;

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $fatal(1, "watchdog: no result after %0d cycles", MaxCycles);
  end

  function automatic void check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  // DESIGN
  assign decode_word = encode_word ^ flip_mask;

  bss_ecc_encode u_encode (
      .entry(encode_entry),
      .word (encode_word)
  );

  bss_ecc_decode u_decode (
      .word         (decode_word),
      .entry        (decode_entry),
      .corrected    (decode_corrected),
      .uncorrectable(decode_uncorrectable)
  );

  bss_ecc_decode_checker u_bss_ecc_decode_checker (
      .clk          (clk),
      .word         (decode_word),
      .entry        (decode_entry),
      .corrected    (decode_corrected),
      .uncorrectable(decode_uncorrectable)
  );

  // MODEL
  // The check bits are summed column by column, and a word is decoded by
  // searching for the codeword one flip away, so neither step shares its
  // method with the design.
  localparam logic [TAG_ENTRY_W-1:0] DataMask[ECC_CHECK_W] = '{
      32'h00001FFF,
      32'h007FE00F,
      32'h1F81E0F0,
      32'h638E2311,
      32'hACB24D22,
      32'hD5549644,
      32'hFA691888
  };
  localparam logic [ECC_CHECK_W-1:0] StoredInvert = 7'h03;  // C0 and C1

  function automatic logic [ECC_CHECK_W-1:0] model_check(input logic [TAG_ENTRY_W-1:0] entry);
    logic [ECC_CHECK_W-1:0] sum;
    sum = '0;
    for (int bit_index = 0; bit_index < TAG_ENTRY_W; bit_index++) begin
      if (entry[bit_index]) begin
        for (int row = 0; row < ECC_CHECK_W; row++) begin
          sum[row] ^= DataMask[row][bit_index];
        end
      end
    end
    return sum;
  endfunction

  function automatic logic [TAG_WORD_W-1:0] model_word(input logic [TAG_ENTRY_W-1:0] entry);
    return {model_check(entry) ^ StoredInvert, entry};
  endfunction

  function automatic bit is_codeword(input logic [TAG_WORD_W-1:0] word);
    return word == model_word(word[TAG_ENTRY_W-1:0]);
  endfunction

  // 0 clean, 1 corrected, 2 uncorrectable
  function automatic int model_decode(input logic [TAG_WORD_W-1:0] word,
                                      output logic [TAG_ENTRY_W-1:0] entry);
    int neighbours;
    entry = word[TAG_ENTRY_W-1:0];
    if (is_codeword(word)) return 0;
    neighbours = 0;
    for (int position = 0; position < TAG_WORD_W; position++) begin
      logic [TAG_WORD_W-1:0] neighbour;
      neighbour = word ^ (TAG_WORD_W'(1) << position);
      if (is_codeword(neighbour)) begin
        neighbours++;
        entry = neighbour[TAG_ENTRY_W-1:0];
      end
    end
    check(neighbours <= 1, $sformatf("word %h lies one flip from %0d codewords", word, neighbours));
    return (neighbours == 0) ? 2 : 1;
  endfunction

  // ONE WORD
  // The word is driven on the falling edge, checked here, and sampled by the
  // checker on the next rising edge.
  task automatic apply(input logic [TAG_ENTRY_W-1:0] entry, input logic [TAG_WORD_W-1:0] flips);
    @(negedge clk);
    encode_entry = entry;
    flip_mask = flips;
    #1;
  endtask

  function automatic string flags();
    return $sformatf(
        "entry %h corrected %b uncorrectable %b",
        decode_entry,
        decode_corrected,
        decode_uncorrectable
    );
  endfunction

  // EVERY FLIP OF ONE OR TWO BITS
  task automatic every_flip(input logic [TAG_ENTRY_W-1:0] entry);
    entries++;

    apply(entry, '0);
    clean_words++;
    check(encode_word == model_word(entry), $sformatf("entry %h encoded to %h", entry, encode_word
          ));
    check(decode_entry == entry && !decode_corrected && !decode_uncorrectable, $sformatf(
          "clean word %h of entry %h: %s", decode_word, entry, flags()));

    for (int first = 0; first < TAG_WORD_W; first++) begin
      apply(entry, TAG_WORD_W'(1) << first);
      one_flip_words++;
      check(decode_entry == entry && decode_corrected && !decode_uncorrectable, $sformatf(
            "entry %h with bit %0d flipped: %s", entry, first, flags()));
    end

    for (int first = 0; first < TAG_WORD_W; first++) begin
      for (int second = first + 1; second < TAG_WORD_W; second++) begin
        apply(entry, (TAG_WORD_W'(1) << first) | (TAG_WORD_W'(1) << second));
        two_flip_words++;
        check(!decode_corrected && decode_uncorrectable, $sformatf(
              "entry %h with bits %0d and %0d flipped: %s", entry, first, second, flags()));
      end
    end
  endtask

  // ANY WORD AGAINST THE MODEL DECODE
  task automatic against_model(input logic [TAG_ENTRY_W-1:0] entry,
                               input logic [TAG_WORD_W-1:0] flips, output int outcome);
    logic [TAG_ENTRY_W-1:0] expected_entry;
    apply(entry, flips);
    outcome = model_decode(decode_word, expected_entry);
    if (outcome == 0) begin
      check(decode_entry == expected_entry && !decode_corrected && !decode_uncorrectable, $sformatf(
            "clean word %h: %s", decode_word, flags()));
    end else if (outcome == 1) begin
      check(decode_entry == expected_entry && decode_corrected && !decode_uncorrectable, $sformatf(
            "word %h, expected %h corrected: %s", decode_word, expected_entry, flags()));
    end else begin
      check(!decode_corrected && decode_uncorrectable, $sformatf(
            "word %h, expected uncorrectable: %s", decode_word, flags()));
    end
  endtask

  function automatic logic [TAG_WORD_W-1:0] three_flips();
    int first;
    int second;
    int third;
    first = $urandom_range(TAG_WORD_W - 1);
    do second = $urandom_range(TAG_WORD_W - 1); while (second == first);
    do third = $urandom_range(TAG_WORD_W - 1); while (third == first || third == second);
    return (TAG_WORD_W'(1) << first) | (TAG_WORD_W'(1) << second) | (TAG_WORD_W'(1) << third);
  endfunction

  // SEQUENCE
  initial begin
    int outcome;
    logic [TAG_ENTRY_W-1:0] model_entry;
    encode_entry = '0;
    flip_mask = '0;
    @(posedge clk);

    // Reset entry and the words of a stuck macro
    apply('0, '0);
    check(encode_word == 39'h03_0000_0000, $sformatf("entry 0 encoded to %h", encode_word));
    apply('0, 39'h03_0000_0000);
    check(decode_word == '0, $sformatf("all-zero word applied as %h", decode_word));
    check(!decode_corrected && decode_uncorrectable, $sformatf("all-zero word: %s", flags()));
    check(model_decode(decode_word, model_entry) == 2, "model decodes the all-zero word");
    apply('1, ~model_word('1));
    check(decode_word == '1, $sformatf("all-one word applied as %h", decode_word));
    check(!decode_corrected && decode_uncorrectable, $sformatf("all-one word: %s", flags()));
    check(model_decode(decode_word, model_entry) == 2, "model decodes the all-one word");

    // Corner entries
    every_flip('0);
    every_flip('1);
    for (int bit_index = 0; bit_index < TAG_ENTRY_W; bit_index++) begin
      every_flip(TAG_ENTRY_W'(1) << bit_index);
      every_flip(~(TAG_ENTRY_W'(1) << bit_index));
    end

    // Random entries
    for (int count = 0; count < RandomEntries; count++) begin
      every_flip($urandom);
    end

    // Three flips
    for (int count = 0; count < ThreeFlipWords; count++) begin
      against_model($urandom, three_flips(), outcome);
      check(outcome != 0, "three flips gave a codeword");
      if (outcome == 1) three_flip_corrected++;
      else three_flip_uncorrectable++;
    end

    // Random words
    for (int count = 0; count < RandomWords; count++) begin
      against_model($urandom, TAG_WORD_W'({$urandom, $urandom}), outcome);
      case (outcome)
        0: random_clean++;
        1: random_corrected++;
        default: random_uncorrectable++;
      endcase
    end

    // A word that only a check-bit flip spoils
    for (int check_bit = 0; check_bit < ECC_CHECK_W; check_bit++) begin
      against_model($urandom, TAG_WORD_W'(1) << (TAG_ENTRY_W + check_bit), outcome);
      check(outcome == 1, $sformatf("model calls a flip of C%0d uncorrectable", check_bit));
    end

    // The checker reports a failure after its edge, so the last word gets a
    // second edge before the run ends.
    repeat (2) @(posedge clk);

    // RESULT
    check(two_flip_words == entries * PairsPerWord, $sformatf(
          "%0d two-bit flips applied to %0d entries", two_flip_words, entries));
    check(three_flip_corrected > 0 && three_flip_uncorrectable > 0,
          "three flips did not reach both decode outcomes");
    check(random_corrected > 0 && random_uncorrectable > 0,
          "random words did not reach both corrected and uncorrectable");
    $display("entries %0d: clean words %0d, one flip %0d, two flips %0d", entries, clean_words,
             one_flip_words, two_flip_words);
    $display("three flips: %0d miscorrected, %0d uncorrectable", three_flip_corrected,
             three_flip_uncorrectable);
    $display("random words: %0d clean, %0d corrected, %0d uncorrectable", random_clean,
             random_corrected, random_uncorrectable);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_bss_ecc failed");
    end
    $finish;
  end

endmodule
