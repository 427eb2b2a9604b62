// Binds the formal regulator checker into bss_bw_regulator.
bind bss_bw_regulator bss_bw_regulator_formal_checker #(
    .COUNT_W(CountW)
) u_bss_bw_regulator_formal_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg              (cfg),
    .next_bank        (next_bank),
    .stage_valid      (stage_valid),
    .stage_epoch      (stage_epoch),
    .primary_partition(primary_partition),
    .donor_partition  (donor_partition),
    .primary_allowed  (primary_allowed),
    .donor_allowed    (donor_allowed),
    .take_valid       (take_valid),
    .take_donor       (take_donor),
    .take_lines       (take_lines),
    .bank             (bank),
    .empty            (empty),
    .count_q          (count),
    .settings_q       (settings_q),
    .next_q           (next_q)
);
