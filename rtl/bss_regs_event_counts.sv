// Saturating event counters that any write to them clears.
module bss_regs_event_counts
  import bss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // EVENTS
    input part_event_t  cls_rgs_throttle,
    input scope_event_t cls_rgs_scope_count,
    input part_event_t  mm_rgs_read_hint,
    input logic         mm_rgs_hint_dropped,

    // APB
    input  logic                   clear_valid,        // write access phase to a counter
    input  logic [            1:0] clear_group,
    input  logic [PARTITION_W-1:0] clear_index,        // partition or scope
    input  logic                   read_capture,
    input  logic [            1:0] read_group,
    input  logic [PARTITION_W-1:0] read_index,
    output logic [APB_DATA_W-1:0] read_data,          // per-index counters, cycle after read_capture
    output logic [APB_DATA_W-1:0] hint_dropped_count
);

  // Address bits [9:8] name the group (0x0078, 0x0500, 0x0600, 0x0700) and
  // bits [6:2] the index
  localparam logic [1:0] GroupHintDropped = 2'd0;
  localparam logic [1:0] GroupThrottle = 2'd1;
  localparam logic [1:0] GroupScope = 2'd2;
  localparam logic [1:0] GroupReadHint = 2'd3;

  logic [1:0] read_group_q;
  logic hint_dropped_s1;
  logic [APB_DATA_W-1:0] throttle_read_data;
  logic [APB_DATA_W-1:0] scope_read_data;
  logic [APB_DATA_W-1:0] read_hint_read_data;

  // PER-INDEX COUNTERS
  bss_regs_count_bank #(
      .NUM_COUNTERS (NUM_PARTITIONS),
      .EVENT_INDEX_W(PARTITION_W)
  ) u_throttle (
      .clk         (clk),
      .rst_n       (rst_n),
      .count_valid (cls_rgs_throttle.valid),
      .count_index (cls_rgs_throttle.partition),
      .clear_valid (clear_valid && clear_group == GroupThrottle),
      .clear_index (clear_index),
      .read_capture(read_capture),
      .read_index  (read_index),
      .read_data   (throttle_read_data)
  );

  bss_regs_count_bank #(
      .NUM_COUNTERS (NUM_SCOPES),
      .EVENT_INDEX_W(SCOPE_W)
  ) u_scope_count (
      .clk         (clk),
      .rst_n       (rst_n),
      .count_valid (cls_rgs_scope_count.valid),
      .count_index (cls_rgs_scope_count.scope),
      .clear_valid (clear_valid && clear_group == GroupScope),
      .clear_index (clear_index),
      .read_capture(read_capture),
      .read_index  (read_index),
      .read_data   (scope_read_data)
  );

  bss_regs_count_bank #(
      .NUM_COUNTERS (NUM_PARTITIONS),
      .EVENT_INDEX_W(PARTITION_W)
  ) u_read_hint (
      .clk         (clk),
      .rst_n       (rst_n),
      .count_valid (mm_rgs_read_hint.valid),
      .count_index (mm_rgs_read_hint.partition),
      .clear_valid (clear_valid && clear_group == GroupReadHint),
      .clear_index (clear_index),
      .read_capture(read_capture),
      .read_index  (read_index),
      .read_data   (read_hint_read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_group_q <= GroupHintDropped;
    end else if (read_capture) begin
      read_group_q <= read_group;
    end
  end

  always_comb begin
    case (read_group_q)
      GroupThrottle: read_data = throttle_read_data;
      GroupScope: read_data = scope_read_data;
      GroupReadHint: read_data = read_hint_read_data;
      default: read_data = '0;
    endcase
  end

  // HINT_DROPPED
  // Registered first, as the per-index events are, so all four follow one
  // clear rule.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hint_dropped_s1 <= 1'b0;
    end else begin
      hint_dropped_s1 <= mm_rgs_hint_dropped;
    end
  end

  bss_sat_counter #(
      .WIDTH(APB_DATA_W)
  ) u_hint_dropped (
      .clk        (clk),
      .rst_n      (rst_n),
      .count_valid(hint_dropped_s1),
      .clear      (clear_valid && clear_group == GroupHintDropped),
      .count      (hint_dropped_count)
  );

endmodule
