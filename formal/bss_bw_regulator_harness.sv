// Formal harness for bss_bw_regulator with free lines, commits, settings and takes of any size.
module bss_bw_regulator_harness
  import bss_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input regulator_cfg_t [  NUM_BANKS-1:0] cfg,
    input logic                             next_bank,
    input logic           [            1:0] stage_valid,
    input logic           [            1:0] stage_epoch,
    input logic           [PARTITION_W-1:0] primary_partition,
    input logic           [PARTITION_W-1:0] donor_partition,
    input logic                             take_valid,
    input logic                             take_donor,
    input logic           [            6:0] take_lines
);

  logic primary_allowed;
  logic donor_allowed;
  logic bank;
  logic [NUM_PARTITIONS-1:0] empty;
  logic started_q = 1'b0;

  // RESET AT THE START
  // The registers reset with the block, so the settings are zero in reset.
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (!rst_n) begin
      assume (cfg == '0);
    end
  end

  // SETTINGS OF THE REGULATOR'S BANK HOLD
  // The harness follows the bank rule itself, so the assumption does not
  // rest on the design's own bank output.
  logic bank_next;
  logic next_past_q;
  logic regulator_bank_q;
  regulator_cfg_t held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_past_q <= 1'b0;
    end else begin
      next_past_q <= next_bank;
    end
  end

  always_comb begin
    bank_next = next_past_q;
    for (int stage = 0; stage < 2; stage++) begin
      if (stage_valid[stage]) begin
        bank_next = stage_epoch[stage];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regulator_bank_q <= 1'b0;
    end else begin
      regulator_bank_q <= bank_next;
    end
  end

  always_ff @(posedge clk) begin
    held_q <= cfg[bank_next];
  end

  always_comb begin
    if (started_q) begin
      assume (cfg[regulator_bank_q] == held_q);
    end
  end

  // A COMMIT comes at least two cycles after the last shadow write, so the
  // bank that the regulator moves to was not written in the cycle before.
  regulator_cfg_t [NUM_BANKS-1:0] cfg_past_q;

  always_ff @(posedge clk) begin
    cfg_past_q <= cfg;
  end

  always_comb begin
    if (started_q && rst_n) begin
      assume (cfg[bank_next] == cfg_past_q[bank_next]);
    end
  end

  // The induction needs the copies tied to the unit's bank, next bank and
  // settings, which lets it close at depth 2.
  harness_bank_follows_unit :
  assert property (@(posedge clk) disable iff (!rst_n) regulator_bank_q == bank);

  harness_next_follows_unit :
  assert property (@(posedge clk) disable iff (!rst_n) next_past_q == u_dut.next_q);

  harness_settings_follow_unit :
  assert property (@(posedge clk) disable iff (!rst_n)
      !started_q || cfg_past_q == u_dut.settings_q);

  harness_held_follows_unit :
  assert property (@(posedge clk) disable iff (!rst_n)
      !started_q || held_q == u_dut.settings_q[regulator_bank_q]);

  // REFILL IN EVERY CYCLE
  // The period counter is not at the ports, and a counter that differs from
  // the checker's stays hidden while no bucket can take a refill, so the
  // induction holds the period at 0 or 1, where the counter does not matter.
`ifdef REFILL_EVERY_CYCLE
  always_comb begin
    for (int index = 0; index < NUM_BANKS; index++) begin
      assume (cfg[index].refill_period <= PERIOD_W'(1));
    end
  end
`endif

  // A READ TAKES AT MOST THE LINES OF ONE PAGE
  always_comb begin
    if (take_valid) begin
      assume (take_lines >= 7'd1 && take_lines <= 7'(READ_CHARGE_MAX));
    end
  end

  // CLASSIFY TAKES ONLY WHAT IS ALLOWED
`ifndef FREE_TAKES
  always_comb begin
    if (take_valid) begin
      assume (take_donor ? donor_allowed : primary_allowed);
    end
  end
`endif

  bss_bw_regulator u_dut (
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
      .empty            (empty)
  );

endmodule
