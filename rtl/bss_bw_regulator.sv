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
    input  logic [            6:0] take_lines,         // 1 for a write line, up to 64 for a read

    output logic                      bank,
    output logic [NUM_PARTITIONS-1:0] empty
);

  localparam int CountW = TOKEN_W + 1;  // -63 to 4,095

  regulator_cfg_t [NUM_BANKS-1:0] settings_q;
  logic next_q;  // next_bank of the previous cycle
  logic bank_q;
  logic bank_next;
  logic switch_bank;

  logic [PERIOD_W-1:0] period_q;
  logic [PERIOD_W:0] period_plus_one;
  logic [NUM_BANKS-1:0] refill;  // by the next bank

  logic [NUM_PARTITIONS-1:0][CountW-1:0] kept_count_q;  // signed, without the last take
  logic [NUM_PARTITIONS-1:0][CountW-1:0] taken_count_q;  // signed, with it
  logic [NUM_PARTITIONS-1:0] kept_empty_q;
  logic [NUM_PARTITIONS-1:0] taken_empty_q;
  logic [NUM_PARTITIONS-1:0] taken_q;  // the last cycle's take hit this partition
  logic [NUM_PARTITIONS-1:0][CountW-1:0] count;  // at the start of this cycle
  logic [NUM_PARTITIONS-1:0] empty_now;  // EN of this cycle's bank and a count of zero or below
  regulator_part_t [NUM_PARTITIONS-1:0] upcoming;  // settings of the next bank
  logic [NUM_BANKS-1:0][NUM_PARTITIONS-1:0][CountW:0] headroom;  // BURST minus RATE, signed
  logic refill_next;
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
      period_q <= refill_next ? '0 : period_plus_one[PERIOD_W-1:0];
    end
  end

  assign refill_next = refill[bank_next];
  assign upcoming = settings_q[bank_next].partitions;

  // Both banks' BURST minus RATE is formed from the settings flops, so the
  // bank select is not ahead of that subtract.
  for (genvar candidate = 0; candidate < NUM_BANKS; candidate++) begin : g_headroom
    for (genvar partition = 0; partition < NUM_PARTITIONS; partition++) begin : g_partition
      assign headroom[candidate][partition] =
          (CountW + 1)'(settings_q[candidate].partitions[partition].burst)
          - (CountW + 1)'(settings_q[candidate].partitions[partition].rate);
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
  // The take is the last input to arrive. Every bucket registers its next
  // count and flag both without and with the take's lines, each after the
  // switch and the refill, and a registered take bit picks one of the two in
  // the next cycle. The late take then drives only that bit. A select of the
  // two results in the take's own cycle was merged by synthesis into one
  // subtract behind the take.
  for (genvar partition = 0; partition < NUM_PARTITIONS; partition++) begin : g_count
    logic enabled;
    logic load;
    logic add;
    logic primary_ready;
    logic donor_ready;
    logic [CountW-1:0] kept_count;
    logic [CountW-1:0] taken_count;
    logic kept_empty;
    logic taken_empty;

    assign count[partition] = taken_q[partition] ? taken_count_q[partition]
        : kept_count_q[partition];
    assign empty_now[partition] = taken_q[partition] ? taken_empty_q[partition]
        : kept_empty_q[partition];

    assign enabled = settings_q[bank_q].partitions[partition].enable;
    assign load = switch_bank && upcoming[partition].enable && !enabled;
    assign add = refill_next && upcoming[partition].enable;

    // A take needs a count above zero, so a take that classify was not
    // allowed is dropped and a count never goes below -63.
    assign primary_ready = primary_one_hot[partition] && enabled && !empty_now[partition];
    assign donor_ready = donor_one_hot[partition] && enabled && !empty_now[partition];
    assign take_hit[partition] = take_valid && (take_donor ? donor_ready : primary_ready);

    bss_bw_bucket_next #(
        .COUNT_W(CountW),
        .LINES_W($bits(take_lines))
    ) u_bucket_next (
        .settings   (upcoming[partition]),
        .headroom   ($signed(headroom[bank_next][partition])),
        .load       (load),
        .add        (add),
        .count      ($signed(count[partition])),
        .take_lines (take_lines),
        .kept_count (kept_count),
        .kept_empty (kept_empty),
        .taken_count(taken_count),
        .taken_empty(taken_empty)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        kept_count_q[partition] <= '0;
        kept_empty_q[partition] <= 1'b0;
      end else if (taken_q[partition] || switch_bank || add) begin
        kept_count_q[partition] <= kept_count;
        kept_empty_q[partition] <= kept_empty;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        taken_count_q[partition] <= '0;
        taken_empty_q[partition] <= 1'b0;
      end else if (primary_ready || donor_ready) begin
        taken_count_q[partition] <= taken_count;
        taken_empty_q[partition] <= taken_empty;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        taken_q[partition] <= 1'b0;
      end else if (taken_q[partition] || primary_ready || donor_ready) begin
        taken_q[partition] <= take_hit[partition];
      end
    end
  end

  assign bank  = bank_q;
  assign empty = empty_now;

endmodule
