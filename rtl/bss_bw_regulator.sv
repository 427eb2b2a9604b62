// Token buckets that limit the stash rate of every partition.
module bss_bw_regulator
  import bss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // SETTINGS AND BANK
    input regulator_cfg_t [NUM_BANKS-1:0] cfg,
    input logic                           next_bank,
    input logic           [          1:0] stage_valid,  // C2, C3
    input logic           [          1:0] stage_epoch,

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

  regulator_cfg_t [NUM_BANKS-1:0] settings_q;
  logic next_q;  // next_bank of the previous cycle
  logic bank_q;
  logic bank_next;
  logic switch_bank;

  logic [PERIOD_W-1:0] period_q;
  logic [PERIOD_W:0] period_plus_one;
  logic [NUM_BANKS-1:0] refill;  // by the next bank

  logic [NUM_PARTITIONS-1:0][TOKEN_W-1:0] base_q;  // count before the pending take
  logic [NUM_PARTITIONS-1:0] pending_q;  // take of the last cycle, not yet in base_q
  logic [NUM_PARTITIONS-1:0] base_empty_q;
  logic [NUM_PARTITIONS-1:0] base_one_q;
  logic [NUM_PARTITIONS-1:0][TOKEN_W-1:0] count;
  logic [NUM_PARTITIONS-1:0] empty_now;
  logic [NUM_PARTITIONS-1:0] primary_one_hot;
  logic [NUM_PARTITIONS-1:0] donor_one_hot;
  logic [NUM_PARTITIONS-1:0] take_hit;

  // SETTINGS
  // The settings are registered to keep the wide bank tables off the count
  // update. A bank is written only while it is the unlocked shadow, and a
  // COMMIT comes at least two cycles after the last write, so the copy is
  // current before the bank can become the regulator's.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settings_q <= '0;
    end else begin
      settings_q <= cfg;
    end
  end

  // REGULATOR BANK
  // The oldest line in C2 or C3 decides the bank of the next cycle, so the
  // bank moves between the last old-epoch and the first new-epoch decision.
  // Without one, last cycle's next_bank gives the epoch of the line now in
  // C1, of the oldest held line, or of a line accepted last cycle, so the C1
  // line register and the holding registers stay off the count update.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_q <= 1'b0;
    end else begin
      next_q <= next_bank;
    end
  end

  always_comb begin
    bank_next = next_q;
    if (stage_valid[1]) begin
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
    assign refill[candidate] = (period_plus_one >= {1'b0, settings_q[candidate].refill_period});
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_q <= '0;
    end else begin
      period_q <= refill[bank_next] ? '0 : period_plus_one[PERIOD_W-1:0];
    end
  end

  // CHECK
  assign primary_allowed = !empty_now[primary_partition];
  assign donor_allowed   = !empty_now[donor_partition];

  // TAKE DECODE
  always_comb begin
    primary_one_hot = '0;
    donor_one_hot = '0;
    primary_one_hot[primary_partition] = 1'b1;
    donor_one_hot[donor_partition] = 1'b1;
  end

  // COUNTS
  // A take is kept as a pending bit and taken off the count in the next
  // cycle, so the late take only drives one flop per bucket. The switch and
  // refill results are computed for both banks before the take, and a take
  // lowers the result by one unless the limit absorbs it, as the order take,
  // switch, refill gives.
  for (genvar partition = 0; partition < NUM_PARTITIONS; partition++) begin : g_count
    logic [NUM_BANKS-1:0] update_by_bank;
    logic [NUM_BANKS-1:0][TOKEN_W-1:0] idle_by_bank;
    logic [NUM_BANKS-1:0] empty_by_bank;
    logic [NUM_BANKS-1:0] one_by_bank;
    logic [NUM_BANKS-1:0] lowers_by_bank;
    logic enabled;
    logic primary_ready;
    logic donor_ready;
    logic update;

    assign count[partition] = base_q[partition] - TOKEN_W'(pending_q[partition]);
    assign empty_now[partition] = base_empty_q[partition]
        || (base_one_q[partition] && pending_q[partition]);

    assign enabled = settings_q[bank_q].partitions[partition].enable;
    assign primary_ready = primary_one_hot[partition] && enabled;
    assign donor_ready = donor_one_hot[partition] && enabled;

    // A take of an empty bucket is dropped, so a count never wraps even if
    // the decision logic takes a token it was not allowed.
    assign take_hit[partition] = take_valid && (take_donor ? donor_ready : primary_ready)
        && !empty_now[partition];

    // Update for each bank
    for (genvar candidate = 0; candidate < NUM_BANKS; candidate++) begin : g_bank
      bss_bw_bucket_next u_bucket_next (
          .settings   (settings_q[candidate].partitions[partition]),
          .switched   (bank_q != 1'(candidate)),
          .enabled_now(enabled),
          .refill     (refill[candidate]),
          .count      (count[partition]),
          .idle_count (idle_by_bank[candidate]),
          .idle_empty (empty_by_bank[candidate]),
          .idle_one   (one_by_bank[candidate]),
          .take_lowers(lowers_by_bank[candidate]),
          .update     (update_by_bank[candidate])
      );
    end

    assign update = pending_q[partition] || update_by_bank[bank_next];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        base_q[partition] <= '0;
        base_empty_q[partition] <= 1'b0;
        base_one_q[partition] <= 1'b0;
      end else if (update) begin
        base_q[partition] <= idle_by_bank[bank_next];
        base_empty_q[partition] <= empty_by_bank[bank_next];
        base_one_q[partition] <= one_by_bank[bank_next];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[partition] <= 1'b0;
      end else if (pending_q[partition] || primary_ready || donor_ready) begin
        pending_q[partition] <= take_hit[partition] && lowers_by_bank[bank_next];
      end
    end
  end

  assign bank  = bank_q;
  assign empty = empty_now;

endmodule
