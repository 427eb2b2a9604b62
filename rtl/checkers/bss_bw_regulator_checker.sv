// Token, bank and count assertions for bss_bw_regulator.
module bss_bw_regulator_checker
  import bss_pkg::*;
#(
    parameter int COUNT_W = TOKEN_W + 1
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input regulator_cfg_t [     NUM_BANKS-1:0]              cfg,
    input logic                                             next_bank,
    input logic           [               1:0]              stage_valid,
    input logic           [               1:0]              stage_epoch,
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
    input logic           [NUM_PARTITIONS-1:0]              take_hit
);

  regulator_part_t [NUM_PARTITIONS-1:0] settings;
  logic [PARTITION_W-1:0] take_partition;
  logic bank_next;
  logic next_past_q;
  logic expected_bank_q;
  logic c4_valid_q;  // a line left C3 last cycle
  logic c4_epoch_q;
  logic [NUM_PARTITIONS-1:0][COUNT_W-1:0] count_past_q;
  logic signed [COUNT_W-1:0] count[NUM_PARTITIONS];
  logic [NUM_PARTITIONS-1:0] idle_q;  // disabled in a cycle without a switch

  assign settings = cfg[bank].partitions;

  always_comb begin
    for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
      count[partition] = $signed(count_q[partition]);
    end
  end
  assign take_partition = take_donor ? donor_partition : primary_partition;

  // BANK HISTORY
  // The expected bank is rebuilt from the stage valids, oldest line first,
  // and from next_bank of the previous cycle.
  assign bank_next = stage_valid[1] ? stage_epoch[1] : stage_valid[0] ? stage_epoch[0] : next_past_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_past_q <= 1'b0;
      expected_bank_q <= 1'b0;
      c4_valid_q <= 1'b0;
      c4_epoch_q <= 1'b0;
    end else begin
      next_past_q <= next_bank;
      expected_bank_q <= bank_next;
      c4_valid_q <= stage_valid[1];
      c4_epoch_q <= stage_epoch[1];
    end
  end

  // COUNT HISTORY
  always_ff @(posedge clk) begin
    count_past_q <= count_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= '0;
    end else begin
      for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
        idle_q[partition] <= !settings[partition].enable && (bank_next == bank);
      end
    end
  end

  // BANK
  bank_follows_oldest_line :
  assert property (@(posedge clk) disable iff (!rst_n) bank == expected_bank_q)
  else $error("regulator bank %0d, expected %0d", bank, expected_bank_q);

  bank_is_epoch_of_decision :
  assert property (@(posedge clk) disable iff (!rst_n) c4_valid_q |-> bank == c4_epoch_q)
  else $error("line decided in epoch %0d on regulator bank %0d", c4_epoch_q, bank);

  // TAKE
  take_needs_token :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_valid && settings[take_partition].enable |-> count[take_partition] > 0)
  else $error("token taken from the empty bucket of partition %0d", take_partition);

  take_lines_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_valid |-> take_lines >= 7'd1 && take_lines <= 7'(READ_CHARGE_MAX))
  else $error("take of %0d lines", take_lines);

  one_take_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(take_hit))
  else $error("tokens taken from several partitions in one cycle: %h", take_hit);

  take_only_when_stashed :
  assert property (@(posedge clk) disable iff (!rst_n) take_hit != '0 |-> take_valid)
  else $error("token taken without a stash");

  // FLAGS AND COUNTS
  primary_flag_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      primary_allowed == (!settings[primary_partition].enable || count[primary_partition] > 0))
  else $error("primary allowed %0b for partition %0d", primary_allowed, primary_partition);

  donor_flag_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      donor_allowed == (!settings[donor_partition].enable || count[donor_partition] > 0))
  else $error("donor allowed %0b for partition %0d", donor_allowed, donor_partition);

  for (genvar partition = 0; partition < NUM_PARTITIONS; partition++) begin : g_partition
    count_within_burst :
    assert property (@(posedge clk) disable iff (!rst_n) count[partition] <= $signed(
        {1'b0, settings[partition].burst}
    ))
    else
      $error(
          "partition %0d holds %0d tokens over its burst %0d",
          partition,
          count[partition],
          settings[partition].burst
      );

    // A read takes at most 64 tokens from a count of at least one.
    count_above_floor :
    assert property (@(posedge clk) disable iff (!rst_n)
        count[partition] >= COUNT_W'(1 - READ_CHARGE_MAX))
    else $error("partition %0d holds %0d tokens", partition, count[partition]);

    empty_matches_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        empty[partition] == (settings[partition].enable && count[partition] <= 0))
    else $error("empty flag of partition %0d is %0b", partition, empty[partition]);

    // A disabled bucket only changes when the bank switches.
    disabled_count_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        idle_q[partition] |-> count_q[partition] == count_past_q[partition])
    else $error("disabled partition %0d changed its count without a switch", partition);
  end

  // KNOWN OUTPUTS
  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {primary_allowed, donor_allowed, bank, empty}
  ))
  else $error("regulator output is unknown");

endmodule
