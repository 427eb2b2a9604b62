// Per-partition stash and fallback counters.
module bss_regs_counters
  import bss_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input part_event_t [NUM_SLICES-1:0] trk_rgs_stash,
    input part_event_t [NUM_SLICES-1:0] trk_rgs_nack_fallback,
    input part_event_t trk_rgs_redirect_fallback,
    input part_event_t cls_rgs_fallback,
    input logic read_fallback,  // 0 STASH_COUNT, 1 FALLBACK_COUNT
    input logic [PARTITION_W-1:0] read_partition,
    output logic [APB_DATA_W-1:0] read_data
);

  localparam int StashSources = NUM_SLICES;
  localparam int FallbackSources = NUM_SLICES + 2;
  localparam int StashSumWidth = $clog2(StashSources + 1);
  localparam int FallbackSumWidth = $clog2(FallbackSources + 1);
  localparam int CounterWidth = APB_DATA_W;
  localparam int LowW = 8;  // bits below the carry select

  part_event_t [StashSources-1:0] stash_events;
  part_event_t [FallbackSources-1:0] fallback_events;

  part_event_t [StashSources-1:0] stash_events_s1;
  part_event_t [FallbackSources-1:0] fallback_events_s1;
  logic [NUM_PARTITIONS-1:0][StashSumWidth-1:0] stash_sum;
  logic [NUM_PARTITIONS-1:0][FallbackSumWidth-1:0] fallback_sum;

  logic [NUM_PARTITIONS-1:0][StashSumWidth-1:0] stash_sum_s2;
  logic [NUM_PARTITIONS-1:0][FallbackSumWidth-1:0] fallback_sum_s2;
  logic [NUM_PARTITIONS-1:0][CounterWidth-1:0] stash_count_q;
  logic [NUM_PARTITIONS-1:0][CounterWidth-1:0] fallback_count_q;

  // EVENT REGISTER
  assign stash_events = trk_rgs_stash;
  assign fallback_events[NUM_SLICES-1:0] = trk_rgs_nack_fallback;
  assign fallback_events[NUM_SLICES] = trk_rgs_redirect_fallback;
  assign fallback_events[NUM_SLICES+1] = cls_rgs_fallback;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stash_events_s1    <= '0;
      fallback_events_s1 <= '0;
    end else begin
      stash_events_s1    <= stash_events;
      fallback_events_s1 <= fallback_events;
    end
  end

  // PER-PARTITION POPCOUNT
  always_comb begin
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      stash_sum[p] = '0;
      for (int k = 0; k < StashSources; k++) begin
        stash_sum[p] += StashSumWidth'(stash_events_s1[k].valid
                                       && (stash_events_s1[k].partition == p[PARTITION_W-1:0]));
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      fallback_sum[p] = '0;
      for (int k = 0; k < FallbackSources; k++) begin
        fallback_sum[p] += FallbackSumWidth'(fallback_events_s1[k].valid
                                             && (fallback_events_s1[k].partition == p[PARTITION_W-1:0]));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stash_sum_s2    <= '0;
      fallback_sum_s2 <= '0;
    end else begin
      stash_sum_s2    <= stash_sum;
      fallback_sum_s2 <= fallback_sum;
    end
  end

  // COUNTERS
  // A cycle adds at most 18, so the upper bits take a carry of at most one
  // from the low byte. Their increment is formed from the flops beside the
  // low add and picked by its carry, to keep the add off a 32-bit ripple.
  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_counter
    logic [LowW:0] stash_low;
    logic [CounterWidth-LowW-1:0] stash_high_next;
    logic [LowW:0] fallback_low;
    logic [CounterWidth-LowW-1:0] fallback_high_next;

    assign stash_low = {1'b0, stash_count_q[p][LowW-1:0]} + (LowW + 1)'(stash_sum_s2[p]);
    assign stash_high_next = stash_count_q[p][CounterWidth-1:LowW] + (CounterWidth - LowW)'(1);
    assign fallback_low = {1'b0, fallback_count_q[p][LowW-1:0]} + (LowW + 1)'(fallback_sum_s2[p]);
    assign fallback_high_next = fallback_count_q[p][CounterWidth-1:LowW]
        + (CounterWidth - LowW)'(1);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stash_count_q[p] <= '0;
      end else if (stash_sum_s2[p] != '0) begin
        stash_count_q[p][LowW-1:0] <= stash_low[LowW-1:0];
        if (stash_low[LowW]) begin
          stash_count_q[p][CounterWidth-1:LowW] <= stash_high_next;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fallback_count_q[p] <= '0;
      end else if (fallback_sum_s2[p] != '0) begin
        fallback_count_q[p][LowW-1:0] <= fallback_low[LowW-1:0];
        if (fallback_low[LowW]) begin
          fallback_count_q[p][CounterWidth-1:LowW] <= fallback_high_next;
        end
      end
    end
  end

  // READ PORT
  assign read_data = read_fallback ? fallback_count_q[read_partition]
                                   : stash_count_q[read_partition];

endmodule
