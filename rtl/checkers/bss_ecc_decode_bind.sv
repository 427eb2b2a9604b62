// Binds the decode checker to the decoder of every tag-table macro.
// The decoder has no clock, so each checker is bound into the tag table and
// samples its macro's decoder on the table's clock.
bind bss_tag_table bss_ecc_decode_checker u_bss_ecc_decode_checker_0 (
    .clk          (clk),
    .word         (g_macro[0].u_decode.word),
    .entry        (g_macro[0].u_decode.entry),
    .corrected    (g_macro[0].u_decode.corrected),
    .uncorrectable(g_macro[0].u_decode.uncorrectable)
);

bind bss_tag_table bss_ecc_decode_checker u_bss_ecc_decode_checker_1 (
    .clk          (clk),
    .word         (g_macro[1].u_decode.word),
    .entry        (g_macro[1].u_decode.entry),
    .corrected    (g_macro[1].u_decode.corrected),
    .uncorrectable(g_macro[1].u_decode.uncorrectable)
);

bind bss_tag_table bss_ecc_decode_checker u_bss_ecc_decode_checker_2 (
    .clk          (clk),
    .word         (g_macro[2].u_decode.word),
    .entry        (g_macro[2].u_decode.entry),
    .corrected    (g_macro[2].u_decode.corrected),
    .uncorrectable(g_macro[2].u_decode.uncorrectable)
);

bind bss_tag_table bss_ecc_decode_checker u_bss_ecc_decode_checker_3 (
    .clk          (clk),
    .word         (g_macro[3].u_decode.word),
    .entry        (g_macro[3].u_decode.entry),
    .corrected    (g_macro[3].u_decode.corrected),
    .uncorrectable(g_macro[3].u_decode.uncorrectable)
);

bind bss_tag_table bss_ecc_decode_checker u_bss_ecc_decode_checker_4 (
    .clk          (clk),
    .word         (g_macro[4].u_decode.word),
    .entry        (g_macro[4].u_decode.entry),
    .corrected    (g_macro[4].u_decode.corrected),
    .uncorrectable(g_macro[4].u_decode.uncorrectable)
);

bind bss_tag_table bss_ecc_decode_checker u_bss_ecc_decode_checker_5 (
    .clk          (clk),
    .word         (g_macro[5].u_decode.word),
    .entry        (g_macro[5].u_decode.entry),
    .corrected    (g_macro[5].u_decode.corrected),
    .uncorrectable(g_macro[5].u_decode.uncorrectable)
);

bind bss_tag_table bss_ecc_decode_checker u_bss_ecc_decode_checker_6 (
    .clk          (clk),
    .word         (g_macro[6].u_decode.word),
    .entry        (g_macro[6].u_decode.entry),
    .corrected    (g_macro[6].u_decode.corrected),
    .uncorrectable(g_macro[6].u_decode.uncorrectable)
);

bind bss_tag_table bss_ecc_decode_checker u_bss_ecc_decode_checker_7 (
    .clk          (clk),
    .word         (g_macro[7].u_decode.word),
    .entry        (g_macro[7].u_decode.entry),
    .corrected    (g_macro[7].u_decode.corrected),
    .uncorrectable(g_macro[7].u_decode.uncorrectable)
);

bind bss_tag_table bss_ecc_decode_checker u_bss_ecc_decode_checker_8 (
    .clk          (clk),
    .word         (g_macro[8].u_decode.word),
    .entry        (g_macro[8].u_decode.entry),
    .corrected    (g_macro[8].u_decode.corrected),
    .uncorrectable(g_macro[8].u_decode.uncorrectable)
);

bind bss_tag_table bss_ecc_decode_checker u_bss_ecc_decode_checker_9 (
    .clk          (clk),
    .word         (g_macro[9].u_decode.word),
    .entry        (g_macro[9].u_decode.entry),
    .corrected    (g_macro[9].u_decode.corrected),
    .uncorrectable(g_macro[9].u_decode.uncorrectable)
);

bind bss_tag_table bss_ecc_decode_checker u_bss_ecc_decode_checker_10 (
    .clk          (clk),
    .word         (g_macro[10].u_decode.word),
    .entry        (g_macro[10].u_decode.entry),
    .corrected    (g_macro[10].u_decode.corrected),
    .uncorrectable(g_macro[10].u_decode.uncorrectable)
);

bind bss_tag_table bss_ecc_decode_checker u_bss_ecc_decode_checker_11 (
    .clk          (clk),
    .word         (g_macro[11].u_decode.word),
    .entry        (g_macro[11].u_decode.entry),
    .corrected    (g_macro[11].u_decode.corrected),
    .uncorrectable(g_macro[11].u_decode.uncorrectable)
);

bind bss_tag_table bss_ecc_decode_checker u_bss_ecc_decode_checker_12 (
    .clk          (clk),
    .word         (g_macro[12].u_decode.word),
    .entry        (g_macro[12].u_decode.entry),
    .corrected    (g_macro[12].u_decode.corrected),
    .uncorrectable(g_macro[12].u_decode.uncorrectable)
);

bind bss_tag_table bss_ecc_decode_checker u_bss_ecc_decode_checker_13 (
    .clk          (clk),
    .word         (g_macro[13].u_decode.word),
    .entry        (g_macro[13].u_decode.entry),
    .corrected    (g_macro[13].u_decode.corrected),
    .uncorrectable(g_macro[13].u_decode.uncorrectable)
);

bind bss_tag_table bss_ecc_decode_checker u_bss_ecc_decode_checker_14 (
    .clk          (clk),
    .word         (g_macro[14].u_decode.word),
    .entry        (g_macro[14].u_decode.entry),
    .corrected    (g_macro[14].u_decode.corrected),
    .uncorrectable(g_macro[14].u_decode.uncorrectable)
);

bind bss_tag_table bss_ecc_decode_checker u_bss_ecc_decode_checker_15 (
    .clk          (clk),
    .word         (g_macro[15].u_decode.word),
    .entry        (g_macro[15].u_decode.entry),
    .corrected    (g_macro[15].u_decode.corrected),
    .uncorrectable(g_macro[15].u_decode.uncorrectable)
);
