// Bank, token counts and flags of bss_bw_regulator against the specified buckets, proved formally.
module bss_bw_regulator_formal_checker
  import bss_pkg::*;
#(
    parameter int STAGES  = 2,           // C2 and C3
    parameter int COUNT_W = TOKEN_W + 1
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input regulator_cfg_t [     NUM_BANKS-1:0]              cfg,
    input logic                                             next_bank,
    input logic           [        STAGES-1:0]              stage_valid,
    input logic           [        STAGES-1:0]              stage_epoch,
    input logic           [   PARTITION_W-1:0]              primary_partition,
    input logic           [   PARTITION_W-1:0]              donor_partition,
    input logic                                             primary_allowed,
    input logic                                             donor_allowed,
    input logic                                             take_valid,
    input logic                                             take_donor,
    input logic           [               6:0]              take_lines,
    input logic                                             bank,
    input logic           [NUM_PARTITIONS-1:0]              empty,
    input logic           [NUM_PARTITIONS-1:0][COUNT_W-1:0] count_q,
    input regulator_cfg_t [     NUM_BANKS-1:0]              settings_q,
    input logic                                             next_q
);

  // The model counts in a wider signed range than the unit, so a wrap in
  // the unit cannot match it.
  localparam int ModelW = COUNT_W + 3;
  localparam logic signed [ModelW-1:0] Floor = ModelW'(1 - READ_CHARGE_MAX);

  // EXPECTED STATE
  logic bank_q;  // R of this cycle
  logic signed [ModelW-1:0] expected_q[NUM_PARTITIONS];
  logic [PERIOD_W-1:0] period_count_q;

  // HISTORY FOR THE ONE-CYCLE PROPERTIES
  logic history_valid_q;
  logic quiet_q;  // no switch and no refill at the end of the previous cycle
  logic [NUM_PARTITIONS-1:0] taken_q;  // partition whose take applied
  logic [NUM_PARTITIONS-1:0] empty_q;
  logic [6:0] lines_q;  // take_lines of the take that applied
  logic signed [ModelW-1:0] count[NUM_PARTITIONS];  // the unit's counts, widened
  logic signed [ModelW-1:0] count_before_q[NUM_PARTITIONS];

  logic bank_next;
  logic next_past_q;
  regulator_cfg_t [NUM_BANKS-1:0] cfg_past_q;
  regulator_part_t [NUM_PARTITIONS-1:0] current;
  regulator_cfg_t upcoming;
  logic [PARTITION_W-1:0] take_partition;
  logic switching;
  logic refilling;
  logic [NUM_PARTITIONS-1:0] taken;
  logic [NUM_PARTITIONS-1:0] empty_expected;
  logic signed [ModelW-1:0] expected_next[NUM_PARTITIONS];
  logic [NUM_PARTITIONS-1:0] count_matches;
  logic [PERIOD_W-1:0] period_count_next;

  // BANK RULE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_past_q <= 1'b0;
      cfg_past_q  <= '0;
    end else begin
      next_past_q <= next_bank;
      cfg_past_q  <= cfg;
    end
  end

  always_comb begin
    bank_next = next_past_q;
    for (int stage = 0; stage < STAGES; stage++) begin
      if (stage_valid[stage]) begin
        bank_next = stage_epoch[stage];
      end
    end
  end

  assign current = cfg[bank_q].partitions;
  assign upcoming = cfg[bank_next];
  assign take_partition = take_donor ? donor_partition : primary_partition;
  assign switching = bank_next != bank_q;

  always_comb begin
    for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
      count[partition] = ModelW'($signed(count_q[partition]));
      count_matches[partition] = (count[partition] == expected_q[partition]);
    end
  end

  // PERIOD 0 acts as 1, which the comparison gives without a special case.
  assign refilling = {1'b0, period_count_q} + (PERIOD_W + 1)'(1) >= {1'b0, upcoming.refill_period};
  assign period_count_next = refilling ? '0 : period_count_q + PERIOD_W'(1);

  // TAKE, SWITCH, REFILL
  // A take from a count of zero or below is dropped.
  always_comb begin
    for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
      logic signed [ModelW-1:0] value;
      logic signed [ModelW-1:0] burst;
      logic signed [ModelW-1:0] rate;

      empty_expected[partition] = current[partition].enable && expected_q[partition] <= 0;
      taken[partition] = take_valid && take_partition == PARTITION_W'(partition)
          && current[partition].enable && expected_q[partition] > 0;

      burst = ModelW'(upcoming.partitions[partition].burst);
      rate = ModelW'(upcoming.partitions[partition].rate);
      value = expected_q[partition];
      if (taken[partition]) begin
        value = value - ModelW'(take_lines);
      end
      if (switching) begin
        if (upcoming.partitions[partition].enable && !current[partition].enable) begin
          value = burst;
        end else if (value > burst) begin
          value = burst;
        end
      end
      if (refilling && upcoming.partitions[partition].enable) begin
        value = (value + rate > burst) ? burst : value + rate;
      end
      expected_next[partition] = value;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q <= 1'b0;
      expected_q <= '{default: '0};
      period_count_q <= '0;
      history_valid_q <= 1'b0;
      quiet_q <= 1'b0;
      taken_q <= '0;
      lines_q <= '0;
      empty_q <= '0;
      count_before_q <= '{default: '0};
    end else begin
      bank_q <= bank_next;
      expected_q <= expected_next;
      period_count_q <= period_count_next;
      history_valid_q <= 1'b1;
      quiet_q <= !switching && !refilling;
      taken_q <= taken;
      lines_q <= take_lines;
      empty_q <= empty;
      count_before_q <= count;
    end
  end

  // REGISTERED INPUTS
  // The unit's copies of the settings and of next_bank are last
  // cycle's inputs, which also closes the induction.
  formal_settings_registered :
  assert property (@(posedge clk) disable iff (!rst_n) settings_q == cfg_past_q)
  else $error("registered settings differ from the last cycle's");

  formal_next_registered :
  assert property (@(posedge clk) disable iff (!rst_n) next_q == next_past_q)
  else $error("registered next bank %0d, expected %0d", next_q, next_past_q);

  // EMPTY FLAGS
  // The registered flags follow the counts and the enables of the
  // registered settings of the regulator's bank.
  for (genvar partition = 0; partition < NUM_PARTITIONS; partition++) begin : g_flag
    formal_flag_follows_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        empty[partition] == (settings_q[bank].partitions[partition].enable
        && count[partition] <= 0))
    else $error("partition %0d empty flag %0b", partition, empty[partition]);
  end

  // OUTPUTS
  formal_bank_follows_rule :
  assert property (@(posedge clk) disable iff (!rst_n) bank == bank_q)
  else $error("bank %0d, expected %0d", bank, bank_q);

  formal_empty_follows_counts :
  assert property (@(posedge clk) disable iff (!rst_n) empty == empty_expected)
  else $error("empty %h, expected %h", empty, empty_expected);

  formal_primary_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
      primary_allowed == !empty_expected[primary_partition])
  else $error("primary %0d allowed %0b", primary_partition, primary_allowed);

  formal_donor_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
      donor_allowed == !empty_expected[donor_partition])
  else $error("donor %0d allowed %0b", donor_partition, donor_allowed);

  // COUNTS
  // The counts are the specified ones for every partition, enabled or not,
  // which also closes the induction.
  formal_counts_follow_spec :
  assert property (@(posedge clk) disable iff (!rst_n) &count_matches)
  else $error("counts differ from the specified ones in partitions %h", ~count_matches);

  for (genvar partition = 0; partition < NUM_PARTITIONS; partition++) begin : g_partition
    formal_count_within_burst :
    assert property (@(posedge clk) disable iff (!rst_n) count[partition] <= $signed(
        ModelW'(current[partition].burst)
    ))
    else
      $error(
          "partition %0d count %0d above BURST %0d",
          partition,
          count[partition],
          current[partition].burst
      );

    formal_count_above_floor :
    assert property (@(posedge clk) disable iff (!rst_n) count[partition] >= Floor)
    else $error("partition %0d count %0d below -63", partition, count[partition]);

    // Without a switch or a refill, only the take moves a count, by its lines.
    formal_take_lowers_by_lines :
    assert property (@(posedge clk) disable iff (!rst_n)
        !history_valid_q || !quiet_q
        || count[partition] == count_before_q[partition]
        - (taken_q[partition] ? ModelW'(lines_q) : ModelW'(0)))
    else
      $error(
          "partition %0d count %0d after %0d and take %0b of %0d lines",
          partition,
          count[partition],
          count_before_q[partition],
          taken_q[partition],
          lines_q
      );

    // A count only wraps by rising without a refill or a switch.
    formal_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n)
        !history_valid_q || !quiet_q || count[partition] <= count_before_q[partition])
    else
      $error(
          "partition %0d count rose from %0d to %0d",
          partition,
          count_before_q[partition],
          count[partition]
      );
  end

  // ONE TAKE, ONE PARTITION, NO WRAP
  // Without a switch or a refill, only the partition that took a token can
  // turn empty, and no empty partition gains a token.
  formal_take_empties_only_its_partition :
  assert property (@(posedge clk) disable iff (!rst_n)
      !history_valid_q || !quiet_q || (empty & ~empty_q & ~taken_q) == '0)
  else $error("empty %h rose beside the take %h", empty & ~empty_q, taken_q);

  formal_no_token_from_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      !history_valid_q || !quiet_q || (empty_q & ~empty) == '0)
  else $error("empty %h fell without a refill or switch", empty_q & ~empty);

endmodule
