// Token buckets that limit the stash rate of every partition.
module bss_bw_regulator
  import bss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // SETTINGS AND BANK
    input regulator_cfg_t [NUM_BANKS-1:0] cfg,
    input logic                           active_bank,
    input logic           [          2:0] stage_valid,  // C1, C2, C3
    input logic           [          2:0] stage_epoch,

    // CHECK AND TAKE
    input  logic [PARTITION_W-1:0] primary_partition,
    input  logic [PARTITION_W-1:0] donor_partition,
    output logic                   primary_allowed,
    output logic                   donor_allowed,
    input  logic                   take_valid,
    input  logic                   take_donor,         // 1 = donor, 0 = primary

    output logic                      bank,
    output logic [NUM_PARTITIONS-1:0] empty
);

  logic bank_q;
  logic bank_next;
  logic switch_bank;

  logic [PERIOD_W-1:0] period_q;
  logic [PERIOD_W:0] period_plus_one;
  logic [NUM_BANKS-1:0] refill;  // by the next bank

  logic [NUM_PARTITIONS-1:0][TOKEN_W-1:0] count_q;
  logic [NUM_PARTITIONS-1:0] empty_q;
  logic [NUM_PARTITIONS-1:0] primary_one_hot;
  logic [NUM_PARTITIONS-1:0] donor_one_hot;
  logic [NUM_PARTITIONS-1:0] take_hit;

  // REGULATOR BANK
  // The oldest line still ahead of C4 decides the bank of the next cycle,
  // so the bank moves between the last old-epoch and the first new-epoch
  // decision.
  always_comb begin
    bank_next = active_bank;
    if (stage_valid[2]) begin
      bank_next = stage_epoch[2];
    end else if (stage_valid[1]) begin
      bank_next = stage_epoch[1];
    end else if (stage_valid[0]) begin
      bank_next = stage_epoch[0];
    end
  end

  assign switch_bank = (bank_next != bank_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q <= 1'b0;
    end else if (switch_bank) begin
      bank_q <= bank_next;
    end
  end

  // PERIOD COUNTER
  // PERIOD 0 needs no special case, because the counter plus one is always
  // at least 0.
  assign period_plus_one = {1'b0, period_q} + 1'b1;

  for (genvar candidate = 0; candidate < NUM_BANKS; candidate++) begin : g_refill
    assign refill[candidate] = (period_plus_one >= {1'b0, cfg[candidate].refill_period});
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_q <= '0;
    end else begin
      period_q <= refill[bank_next] ? '0 : period_plus_one[PERIOD_W-1:0];
    end
  end

  // CHECK
  assign primary_allowed = !empty_q[primary_partition];
  assign donor_allowed   = !empty_q[donor_partition];

  // TAKE DECODE
  // The take arrives late, after the credit check, so it only steers the
  // final select of every count.
  always_comb begin
    primary_one_hot = '0;
    donor_one_hot = '0;
    primary_one_hot[primary_partition] = 1'b1;
    donor_one_hot[donor_partition] = 1'b1;
  end

  // COUNTS
  // Every count is updated for both banks as the next one, with and without
  // a refill and a take, so the period compare, the next bank and the late
  // take only steer selects. A count never exceeds BURST of the regulator's
  // bank, so limiting it to BURST of the next bank is the switch limit and
  // changes nothing without a switch. A take lowers the count by one unless
  // the result is already at the limit.
  for (genvar partition = 0; partition < NUM_PARTITIONS; partition++) begin : g_count
    logic [TOKEN_W-1:0] count_minus_one;
    logic count_zero;
    logic count_one;
    logic [NUM_BANKS-1:0] update_by_bank;
    logic [NUM_BANKS-1:0][TOKEN_W-1:0] idle_by_bank;
    logic [NUM_BANKS-1:0][TOKEN_W-1:0] take_by_bank;
    logic [NUM_BANKS-1:0] idle_empty_by_bank;
    logic [NUM_BANKS-1:0] take_empty_by_bank;
    logic enabled;
    logic primary_ready;
    logic donor_ready;
    logic update;

    assign count_minus_one = count_q[partition] - 1'b1;
    assign count_zero = (count_q[partition] == '0);
    assign count_one = (count_q[partition] == TOKEN_W'(1));
    assign enabled = cfg[bank_q].partitions[partition].enable;
    assign primary_ready = primary_one_hot[partition] && enabled;
    assign donor_ready = donor_one_hot[partition] && enabled;
    assign take_hit[partition] = take_valid && (take_donor ? donor_ready : primary_ready);

    for (genvar candidate = 0; candidate < NUM_BANKS; candidate++) begin : g_bank
      regulator_part_t settings;
      logic switched;
      logic load;
      logic add;
      logic [TOKEN_W:0] sum;
      logic [TOKEN_W-1:0] sum_after_take;
      logic rate_zero;
      logic burst_zero;
      logic limit_held;
      logic limit_added;
      logic [TOKEN_W-1:0] idle_held;
      logic [TOKEN_W-1:0] idle_added;
      logic [TOKEN_W-1:0] take_held;
      logic [TOKEN_W-1:0] take_added;
      logic idle_zero;
      logic take_zero;

      assign settings = cfg[candidate].partitions[partition];
      assign switched = (bank_q != 1'(candidate));
      assign load = switched && settings.enable && !cfg[bank_q].partitions[partition].enable;
      assign add = refill[candidate] && settings.enable;

      assign sum = {1'b0, count_q[partition]} + {1'b0, settings.rate};
      assign sum_after_take = count_minus_one + settings.rate;
      assign rate_zero = (settings.rate == '0);
      assign burst_zero = (settings.burst == '0);

      assign limit_held = load || (count_q[partition] > settings.burst);
      assign limit_added = load || (sum > {1'b0, settings.burst});

      // Without refill
      assign idle_held = limit_held ? settings.burst : count_q[partition];
      assign take_held = limit_held ? settings.burst : count_minus_one;

      // With refill
      assign idle_added = limit_added ? settings.burst : sum[TOKEN_W-1:0];
      assign take_added = limit_added ? settings.burst : sum_after_take;

      // Zero flags
      always_comb begin
        if (add) begin
          idle_zero = limit_added ? burst_zero : (count_zero && rate_zero);
          take_zero = limit_added ? burst_zero : (count_one && rate_zero);
        end else begin
          idle_zero = limit_held ? burst_zero : count_zero;
          take_zero = limit_held ? burst_zero : count_one;
        end
      end

      assign idle_by_bank[candidate] = add ? idle_added : idle_held;
      assign take_by_bank[candidate] = add ? take_added : take_held;
      assign idle_empty_by_bank[candidate] = settings.enable && idle_zero;
      assign take_empty_by_bank[candidate] = settings.enable && take_zero;
      assign update_by_bank[candidate] = switched || add;
    end

    // The enable covers both partitions of the line in C4, which keeps the
    // take out of it. Without a take, switch or refill the update leaves the
    // count as it is.
    assign update = primary_ready || donor_ready || update_by_bank[bank_next];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[partition] <= '0;
        empty_q[partition] <= 1'b0;
      end else if (update) begin
        count_q[partition] <= take_hit[partition] ? take_by_bank[bank_next]
            : idle_by_bank[bank_next];
        empty_q[partition] <= take_hit[partition] ? take_empty_by_bank[bank_next]
            : idle_empty_by_bank[bank_next];
      end
    end
  end

  assign bank  = bank_q;
  assign empty = empty_q;

endmodule
