// Used-credit counts of bss_credit_tracker against their consumes and returns, proved formally.
module bss_credit_tracker_formal_checker
  import bss_pkg::*;
#(
    parameter bit WATCH_ALL = 1'b1,  // 0 checks only the pair below
    parameter int WATCH_SLICE = 0,
    parameter int WATCH_PARTITION = 0
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_SLICES-1:0] check_slice_one_hot,
    input logic [NUM_PARTITIONS-1:0] primary_one_hot,
    input logic [CREDIT_W-1:0] primary_limit,
    input logic [NUM_PARTITIONS-1:0] donor_one_hot,
    input logic [CREDIT_W-1:0] donor_limit,
    input logic consume_valid,
    input logic consume_donor,
    input logic [NUM_SLICES-1:0] slice_credit_valid,
    input logic [NUM_SLICES-1:0][PARTITION_W-1:0] slice_credit_partition,
    input part_event_t [NUM_SLICES-1:0] trk_cls_nack_credit,
    input credit_event_t trk_cls_redirect_credit,
    input err_event_t [NUM_SLICES-1:0] cls_evt_credit,
    input logic [NUM_SLICES-1:0][NUM_PARTITIONS-1:0][CREDIT_W-1:0] used_q
);

  logic armed_q;
  logic [SLICE_W-1:0] check_slice;
  logic [PARTITION_W-1:0] primary_partition;
  logic [PARTITION_W-1:0] donor_partition;
  logic [PARTITION_W-1:0] consume_partition;
  logic [CREDIT_W-1:0] consume_limit;

  // RETURNS AS OFFERED A CYCLE EARLIER
  // A return offered in cycle c changes the count at the end of cycle c+1.
  logic [NUM_SLICES-1:0] port_valid_d;
  logic [NUM_SLICES-1:0][PARTITION_W-1:0] port_partition_d;
  part_event_t [NUM_SLICES-1:0] nack_d;
  credit_event_t redirect_d;

  // STATE OF THE PREVIOUS CYCLE
  logic consume_q;
  logic [SLICE_W-1:0] consume_slice_q;
  logic [PARTITION_W-1:0] consume_partition_q;
  logic [CREDIT_W-1:0] consume_limit_q;

  // SELECTS AS NUMBERS
  always_comb begin
    check_slice = '0;
    primary_partition = '0;
    donor_partition = '0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      if (check_slice_one_hot[slice]) begin
        check_slice = SLICE_W'(slice);
      end
    end
    for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
      if (primary_one_hot[partition]) begin
        primary_partition = PARTITION_W'(partition);
      end
      if (donor_one_hot[partition]) begin
        donor_partition = PARTITION_W'(partition);
      end
    end
  end

  assign consume_partition = consume_donor ? donor_partition : primary_partition;
  assign consume_limit = consume_donor ? donor_limit : primary_limit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      port_valid_d <= '0;
      nack_d <= '0;
      redirect_d <= '0;
      consume_q <= 1'b0;
    end else begin
      armed_q <= 1'b1;
      port_valid_d <= slice_credit_valid;
      nack_d <= trk_cls_nack_credit;
      redirect_d <= trk_cls_redirect_credit;
      consume_q <= consume_valid;
    end
  end

  always_ff @(posedge clk) begin
    port_partition_d <= slice_credit_partition;
    consume_slice_q <= check_slice;
    consume_partition_q <= consume_partition;
    consume_limit_q <= consume_limit;
  end

  // CHECKED PAIRS
  // Simulation checks every pair. A proof of all 512 pairs at once, or of a
  // pair picked by the prover, does not finish in minutes, so each proof
  // task checks one fixed pair.
  localparam int PairLanes = WATCH_ALL ? NUM_SLICES * NUM_PARTITIONS : 1;
  localparam int SliceLanes = WATCH_ALL ? NUM_SLICES : 1;
  localparam logic [SLICE_W-1:0] WatchSlice = SLICE_W'(WATCH_SLICE);
  localparam logic [PARTITION_W-1:0] WatchPartition = PARTITION_W'(WATCH_PARTITION);

  // EXPECTED COUNTS
  // A consume and every return on one pair all apply in the same cycle.
  // Returns beyond the count are dropped, so a count stops at zero.
  for (genvar lane = 0; lane < PairLanes; lane++) begin : g_pair
    logic [SLICE_W-1:0] slice;
    logic [PARTITION_W-1:0] partition;
    logic taken;
    logic [CREDIT_W:0] total;
    logic [CREDIT_W:0] returned;
    logic [CREDIT_W-1:0] expected_q;

    assign slice = WATCH_ALL ? SLICE_W'(lane / NUM_PARTITIONS) : WatchSlice;
    assign partition = WATCH_ALL ? PARTITION_W'(lane % NUM_PARTITIONS) : WatchPartition;
    assign taken = consume_valid && check_slice == slice && consume_partition == partition;
    assign returned = (CREDIT_W + 1)'(port_valid_d[slice] && port_partition_d[slice] == partition)
        + (CREDIT_W + 1)'(nack_d[slice].valid && nack_d[slice].partition == partition)
        + (CREDIT_W + 1)'(redirect_d.valid && redirect_d.slice == slice
                          && redirect_d.partition == partition);
    assign total = {1'b0, used_q[slice][partition]} + (CREDIT_W + 1)'(taken);

    always_ff @(posedge clk) begin
      expected_q <= (total > returned) ? CREDIT_W'(total - returned) : '0;
    end

    formal_count_follows_events :
    assert property (@(posedge clk) disable iff (!rst_n)
        !armed_q || used_q[slice][partition] == expected_q)
    else
      $error(
          "slice %0d partition %0d count %0d, expected %0d",
          slice,
          partition,
          used_q[slice][partition],
          expected_q
      );
  end

  // UNDERFLOW EVENTS
  // A credit-port return to an empty pair is an underflow unless a consume
  // on the pair meets it.
  for (genvar lane = 0; lane < SliceLanes; lane++) begin : g_slice
    logic [SLICE_W-1:0] slice;
    logic [PARTITION_W-1:0] partition;
    logic underflow_expected_q;

    assign slice = WATCH_ALL ? SLICE_W'(lane) : WatchSlice;
    assign partition = port_partition_d[slice];

    always_ff @(posedge clk) begin
      underflow_expected_q <= port_valid_d[slice] && used_q[slice][partition] == '0
          && !(consume_valid && check_slice == slice && consume_partition == partition);
    end

    formal_underflow_reported :
    assert property (@(posedge clk) disable iff (!rst_n)
        !armed_q || cls_evt_credit[slice].valid == underflow_expected_q)
    else $error("slice %0d underflow event is %0d", slice, cls_evt_credit[slice].valid);
  end

  // LIMIT
  formal_consume_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      !armed_q || !consume_q || used_q[consume_slice_q][consume_partition_q] <= consume_limit_q)
  else
    $error(
        "consume left slice %0d partition %0d above its limit", consume_slice_q, consume_partition_q
    );

endmodule
