// Bank, token counts and flags of bss_bw_regulator against the specified buckets, proved formally.
module bss_bw_regulator_formal_checker
  import bss_pkg::*;
#(
    parameter int STAGES = 2  // C2 and C3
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
    input logic                                             bank,
    input logic           [NUM_PARTITIONS-1:0]              empty,
    input logic           [NUM_PARTITIONS-1:0][TOKEN_W-1:0] count_q,
    input regulator_cfg_t [     NUM_BANKS-1:0]              settings_q,
    input logic                                             next_q,
    input logic           [NUM_PARTITIONS-1:0][TOKEN_W-1:0] base_q,
    input logic           [NUM_PARTITIONS-1:0]              pending_q,
    input logic           [NUM_PARTITIONS-1:0]              base_empty_q,
    input logic           [NUM_PARTITIONS-1:0]              base_one_q
);

  // EXPECTED STATE
  logic bank_q;  // R of this cycle
  logic [NUM_PARTITIONS-1:0][TOKEN_W-1:0] expected_q;
  logic [PERIOD_W-1:0] period_count_q;

  // HISTORY FOR THE ONE-CYCLE PROPERTIES
  logic history_valid_q;
  logic quiet_q;  // no switch and no refill at the end of the previous cycle
  logic [NUM_PARTITIONS-1:0] taken_q;  // partition whose take applied
  logic [NUM_PARTITIONS-1:0] empty_q;
  logic [NUM_PARTITIONS-1:0][TOKEN_W-1:0] count_before_q;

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
  logic [NUM_PARTITIONS-1:0][TOKEN_W-1:0] expected_next;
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

  // PERIOD 0 acts as 1, which the comparison gives without a special case.
  assign refilling = {1'b0, period_count_q} + (PERIOD_W + 1)'(1) >= {1'b0, upcoming.refill_period};
  assign period_count_next = refilling ? '0 : period_count_q + PERIOD_W'(1);

  // TAKE, SWITCH, REFILL
  // A take from a zero count leaves it at zero.
  always_comb begin
    for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
      logic [TOKEN_W-1:0] count;
      logic [  TOKEN_W:0] sum;

      empty_expected[partition] = current[partition].enable && expected_q[partition] == '0;
      taken[partition] = take_valid && take_partition == PARTITION_W'(partition)
          && current[partition].enable && expected_q[partition] != '0;

      count = expected_q[partition] - TOKEN_W'(taken[partition]);
      if (switching) begin
        if (upcoming.partitions[partition].enable && !current[partition].enable) begin
          count = upcoming.partitions[partition].burst;
        end else if (count > upcoming.partitions[partition].burst) begin
          count = upcoming.partitions[partition].burst;
        end
      end
      sum = {1'b0, count} + {1'b0, upcoming.partitions[partition].rate};
      if (refilling && upcoming.partitions[partition].enable) begin
        count = (sum > {1'b0, upcoming.partitions[partition].burst}) ? upcoming.partitions[partition].burst
            : sum[TOKEN_W-1:0];
      end
      expected_next[partition] = count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q <= 1'b0;
      expected_q <= '0;
      period_count_q <= '0;
      history_valid_q <= 1'b0;
      quiet_q <= 1'b0;
      taken_q <= '0;
      empty_q <= '0;
      count_before_q <= '0;
    end else begin
      bank_q <= bank_next;
      expected_q <= expected_next;
      period_count_q <= period_count_next;
      history_valid_q <= 1'b1;
      quiet_q <= !switching && !refilling;
      taken_q <= taken;
      empty_q <= empty;
      count_before_q <= count_q;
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

  // PENDING TAKE
  // A pending take sits on a nonzero base, and the base flags follow the
  // base and the enables of the regulator's bank.
  for (genvar partition = 0; partition < NUM_PARTITIONS; partition++) begin : g_base
    formal_pending_on_tokens :
    assert property (@(posedge clk) disable iff (!rst_n)
        !pending_q[partition] || base_q[partition] != '0)
    else $error("partition %0d has a pending take on an empty base", partition);

    formal_base_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
        base_empty_q[partition] == (settings_q[bank].partitions[partition].enable
        && base_q[partition] == '0))
    else $error("partition %0d base empty flag %0b", partition, base_empty_q[partition]);

    formal_base_one :
    assert property (@(posedge clk) disable iff (!rst_n)
        base_one_q[partition] == (settings_q[bank].partitions[partition].enable
        && base_q[partition] == TOKEN_W'(1)))
    else $error("partition %0d base one flag %0b", partition, base_one_q[partition]);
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
  assert property (@(posedge clk) disable iff (!rst_n) count_q == expected_q)
  else $error("counts %h, expected %h", count_q, expected_q);

  for (genvar partition = 0; partition < NUM_PARTITIONS; partition++) begin : g_partition
    formal_count_within_burst :
    assert property (@(posedge clk) disable iff (!rst_n)
        count_q[partition] <= current[partition].burst)
    else
      $error(
          "partition %0d count %0d above BURST %0d",
          partition,
          count_q[partition],
          current[partition].burst
      );

    // Without a switch or a refill, only the take moves a count, by one.
    formal_take_lowers_by_one :
    assert property (@(posedge clk) disable iff (!rst_n)
        !history_valid_q || !quiet_q
        || count_q[partition] == count_before_q[partition] - TOKEN_W'(taken_q[partition]))
    else
      $error(
          "partition %0d count %0d after %0d and take %0b",
          partition,
          count_q[partition],
          count_before_q[partition],
          taken_q[partition]
      );

    // A count only wraps by rising without a refill or a switch.
    formal_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n)
        !history_valid_q || !quiet_q || count_q[partition] <= count_before_q[partition])
    else
      $error(
          "partition %0d count rose from %0d to %0d",
          partition,
          count_before_q[partition],
          count_q[partition]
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
