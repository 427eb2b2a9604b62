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
  regulator_part_t [NUM_PARTITIONS-1:0] current;
  regulator_part_t [NUM_PARTITIONS-1:0] upcoming;

  logic [PERIOD_W-1:0] period_q;
  logic [PERIOD_W:0] period_plus_one;
  logic refill;

  logic [NUM_PARTITIONS-1:0][TOKEN_W-1:0] count_q;
  logic [NUM_PARTITIONS-1:0] empty_q;
  logic [NUM_PARTITIONS-1:0] primary_one_hot;
  logic [NUM_PARTITIONS-1:0] donor_one_hot;
  logic [NUM_PARTITIONS-1:0] take_one_hot;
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
  assign current = cfg[bank_q].partitions;
  assign upcoming = cfg[bank_next].partitions;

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
  assign refill = (period_plus_one >= {1'b0, cfg[bank_next].refill_period});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_q <= '0;
    end else begin
      period_q <= refill ? '0 : period_plus_one[PERIOD_W-1:0];
    end
  end

  // CHECK
  assign primary_allowed = !empty_q[primary_partition];
  assign donor_allowed   = !empty_q[donor_partition];

  // TAKE DECODE
  // The take arrives late, after the credit check, so it only steers the
  // final select between two precomputed updates of every count.
  always_comb begin
    primary_one_hot = '0;
    donor_one_hot = '0;
    primary_one_hot[primary_partition] = 1'b1;
    donor_one_hot[donor_partition] = 1'b1;
  end

  assign take_one_hot = take_donor ? donor_one_hot : primary_one_hot;

  // COUNTS
  for (genvar partition = 0; partition < NUM_PARTITIONS; partition++) begin : g_count
    logic load;
    logic update;
    logic [TOKEN_W-1:0] taken;
    logic [TOKEN_W-1:0] idle_switched;
    logic [TOKEN_W-1:0] take_switched;
    logic [TOKEN_W:0] idle_sum;
    logic [TOKEN_W:0] take_sum;
    logic [TOKEN_W-1:0] idle_next;
    logic [TOKEN_W-1:0] take_next;

    assign take_hit[partition] = take_valid && take_one_hot[partition] && current[partition].enable;
    assign load = switch_bank && upcoming[partition].enable && !current[partition].enable;
    assign taken = count_q[partition] - 1'b1;

    // Switch
    always_comb begin
      idle_switched = count_q[partition];
      take_switched = taken;
      if (load) begin
        idle_switched = upcoming[partition].burst;
        take_switched = upcoming[partition].burst;
      end else if (switch_bank) begin
        if (count_q[partition] > upcoming[partition].burst) begin
          idle_switched = upcoming[partition].burst;
        end
        if (taken > upcoming[partition].burst) begin
          take_switched = upcoming[partition].burst;
        end
      end
    end

    // Refill
    assign idle_sum = {1'b0, idle_switched} + {1'b0, upcoming[partition].rate};
    assign take_sum = {1'b0, take_switched} + {1'b0, upcoming[partition].rate};

    always_comb begin
      idle_next = idle_switched;
      take_next = take_switched;
      if (refill && upcoming[partition].enable) begin
        idle_next = (idle_sum > {1'b0, upcoming[partition].burst}) ? upcoming[partition].burst
            : idle_sum[TOKEN_W-1:0];
        take_next = (take_sum > {1'b0, upcoming[partition].burst}) ? upcoming[partition].burst
            : take_sum[TOKEN_W-1:0];
      end
    end

    assign update = take_hit[partition] || switch_bank || (refill && upcoming[partition].enable);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[partition] <= '0;
        empty_q[partition] <= 1'b0;
      end else if (update) begin
        count_q[partition] <= take_hit[partition] ? take_next : idle_next;
        empty_q[partition] <= upcoming[partition].enable
            && (take_hit[partition] ? (take_next == '0) : (idle_next == '0));
      end
    end
  end

  assign bank  = bank_q;
  assign empty = empty_q;

endmodule
