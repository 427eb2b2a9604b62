// Per-partition throttle counters that stop at their maximum.
module bss_regs_throttle
  import bss_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  part_event_t                   cls_rgs_throttle,  // at most one per cycle
    input  logic                          clear_valid,
    input  logic        [PARTITION_W-1:0] clear_partition,
    input  logic                          read_capture,
    input  logic        [PARTITION_W-1:0] read_partition,
    output logic        [ APB_DATA_W-1:0] read_data          // cycle after read_capture
);

  part_event_t throttle_event_s1;
  logic [NUM_PARTITIONS-1:0][APB_DATA_W-1:0] count;
  logic [NUM_PARTITIONS-1:0] read_select;
  logic [NUM_PARTITIONS-1:0] read_select_q;

  // EVENT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      throttle_event_s1 <= '0;
    end else begin
      throttle_event_s1 <= cls_rgs_throttle;
    end
  end

  // COUNTERS
  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_counter
    localparam logic [PARTITION_W-1:0] Index = PARTITION_W'(p);
    logic count_valid;
    logic clear;
    assign count_valid = throttle_event_s1.valid && throttle_event_s1.partition == Index;
    assign clear = clear_valid && clear_partition == Index;
    assign read_select[p] = (read_partition == Index);

    bss_sat_counter #(
        .WIDTH(APB_DATA_W)
    ) u_counter (
        .clk        (clk),
        .rst_n      (rst_n),
        .count_valid(count_valid),
        .clear      (clear),
        .count      (count[p])
    );
  end

  // READ PORT
  // As in the banks, the partition is decoded into a one-hot select in the
  // setup cycle and the count is picked in the access phase, so the late APB
  // address does not reach the wide mux.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_select_q <= '0;
    end else if (read_capture) begin
      read_select_q <= read_select;
    end
  end

  always_comb begin
    read_data = '0;
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      read_data |= read_select_q[p] ? count[p] : '0;
    end
  end

endmodule
