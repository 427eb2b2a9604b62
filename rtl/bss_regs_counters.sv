// Per-partition stash, fallback and throttle counters.
module bss_regs_counters
  import bss_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input part_event_t [NUM_SLICES-1:0] trk_rgs_stash,
    input part_event_t [NUM_SLICES-1:0] trk_rgs_nack_fallback,
    input part_event_t trk_rgs_redirect_fallback,
    input part_event_t cls_rgs_fallback,
    input part_event_t cls_rgs_throttle,
    input logic throttle_clear,
    input logic [PARTITION_W-1:0] throttle_clear_partition,
    input logic [1:0] read_kind,  // 0 STASH_COUNT, 1 FALLBACK_COUNT, 2 THROTTLE_COUNT
    input logic [PARTITION_W-1:0] read_partition,
    output logic [APB_DATA_W-1:0] read_data
);

  localparam int StashSources = NUM_SLICES;
  localparam int FallbackSources = NUM_SLICES + 2;
  localparam int StashSumWidth = $clog2(StashSources + 1);
  localparam int FallbackSumWidth = $clog2(FallbackSources + 1);
  localparam int CounterWidth = APB_DATA_W;
  localparam logic [1:0] ReadStash = 2'd0;
  localparam logic [1:0] ReadFallback = 2'd1;
  localparam logic [1:0] ReadThrottle = 2'd2;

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

  part_event_t throttle_event_s1;
  logic [NUM_PARTITIONS-1:0][CounterWidth-1:0] throttle_count;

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
  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_counter
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stash_count_q[p] <= '0;
      end else if (stash_sum_s2[p] != '0) begin
        stash_count_q[p] <= stash_count_q[p] + CounterWidth'(stash_sum_s2[p]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fallback_count_q[p] <= '0;
      end else if (fallback_sum_s2[p] != '0) begin
        fallback_count_q[p] <= fallback_count_q[p] + CounterWidth'(fallback_sum_s2[p]);
      end
    end
  end

  // THROTTLE COUNTERS
  // At most one throttled line per cycle, so these take a single event.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      throttle_event_s1 <= '0;
    end else begin
      throttle_event_s1 <= cls_rgs_throttle;
    end
  end

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_throttle
    localparam logic [PARTITION_W-1:0] Index = PARTITION_W'(p);
    logic count_valid;
    logic clear;
    assign count_valid = throttle_event_s1.valid && throttle_event_s1.partition == Index;
    assign clear = throttle_clear && throttle_clear_partition == Index;

    bss_sat_counter #(
        .WIDTH(CounterWidth)
    ) u_counter (
        .clk        (clk),
        .rst_n      (rst_n),
        .count_valid(count_valid),
        .clear      (clear),
        .count      (throttle_count[p])
    );
  end

  // READ PORT
  always_comb begin
    case (read_kind)
      ReadStash: read_data = stash_count_q[read_partition];
      ReadFallback: read_data = fallback_count_q[read_partition];
      ReadThrottle: read_data = throttle_count[read_partition];
      default: read_data = '0;
    endcase
  end

endmodule
