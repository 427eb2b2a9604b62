// Used stash credits of every slice and partition pair.
module bss_credit_tracker
  import bss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CHECK AND CONSUME
    input  logic [    NUM_SLICES-1:0] check_slice_one_hot,
    input  logic [NUM_PARTITIONS-1:0] primary_one_hot,
    input  logic [      CREDIT_W-1:0] primary_limit,
    output logic                      primary_available,
    input  logic [NUM_PARTITIONS-1:0] donor_one_hot,
    input  logic [      CREDIT_W-1:0] donor_limit,
    output logic                      donor_available,
    input  logic                      consume_valid,
    input  logic                      consume_donor,        // 1 = donor pair, 0 = primary pair

    // RETURNS
    input logic          [NUM_SLICES-1:0]                  slice_credit_valid,
    input logic          [NUM_SLICES-1:0][PARTITION_W-1:0] slice_credit_partition,
    input part_event_t   [NUM_SLICES-1:0]                  trk_cls_nack_credit,
    input credit_event_t                                   trk_cls_redirect_credit,

    output err_event_t [NUM_SLICES-1:0] cls_evt_credit
);

  localparam int ReturnW = 2;  // up to three returns on one pair in a cycle
  localparam int SourcePartitionLsb = 8;  // error-log SOURCE is {partition, 3'b0, slice}

  logic [NUM_SLICES-1:0][NUM_PARTITIONS-1:0][CREDIT_W-1:0] used_q;
  logic [NUM_SLICES-1:0][NUM_PARTITIONS-1:0] consume_hit;
  logic [NUM_SLICES-1:0][NUM_PARTITIONS-1:0] empty;

  logic [NUM_SLICES-1:0] port_valid_q;
  logic [NUM_SLICES-1:0][PARTITION_W-1:0] port_partition_q;
  part_event_t [NUM_SLICES-1:0] nack_q;
  credit_event_t redirect_q;

  logic [NUM_SLICES-1:0][NUM_PARTITIONS-1:0] primary_pair;
  logic [NUM_SLICES-1:0][NUM_PARTITIONS-1:0] donor_pair;
  logic [CREDIT_W-1:0] primary_used;
  logic [CREDIT_W-1:0] donor_used;
  logic consume_primary_pair;
  logic consume_donor_pair;
  logic [NUM_SLICES-1:0] underflow;

  // RETURN INPUT STAGE
  // Every return is registered before it reaches a counter, so a check in
  // cycle c sees the returns offered in cycle c-2 and earlier. This gives the
  // exact credit-port rule for a line decided four cycles after acceptance.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_valid_q <= '0;
      nack_q <= '0;
      redirect_q <= '0;
    end else begin
      port_valid_q <= slice_credit_valid;
      nack_q <= trk_cls_nack_credit;
      redirect_q <= trk_cls_redirect_credit;
    end
  end

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_port
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_partition_q[slice] <= '0;
      end else if (slice_credit_valid[slice]) begin
        port_partition_q[slice] <= slice_credit_partition[slice];
      end
    end
  end

  // PAIR DECODE
  // The selects arrive one-hot, so every pair select is a single AND of two
  // flops and no binary select bit fans out to the 512 counters.
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_decode
    for (genvar partition = 0; partition < NUM_PARTITIONS; partition++) begin : g_pair
      assign primary_pair[slice][partition] = check_slice_one_hot[slice]
          && primary_one_hot[partition];
      assign donor_pair[slice][partition] = check_slice_one_hot[slice] && donor_one_hot[partition];
    end
  end

  // CHECK
  always_comb begin
    primary_used = '0;
    donor_used   = '0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
        primary_used |= used_q[slice][partition] & {CREDIT_W{primary_pair[slice][partition]}};
        donor_used |= used_q[slice][partition] & {CREDIT_W{donor_pair[slice][partition]}};
      end
    end
  end

  assign primary_available = primary_used < primary_limit;
  assign donor_available = donor_used < donor_limit;

  // CONSUME SELECT
  assign consume_primary_pair = consume_valid && !consume_donor;
  assign consume_donor_pair = consume_valid && consume_donor;

  // COUNTERS
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    for (genvar partition = 0; partition < NUM_PARTITIONS; partition++) begin : g_pair
      logic port_hit;
      logic nack_hit;
      logic redirect_hit;
      logic [ReturnW-1:0] returns;
      logic [CREDIT_W:0] count_plus_one;
      logic [CREDIT_W-1:0] idle_next;
      logic [CREDIT_W-1:0] consume_next;

      assign port_hit = port_valid_q[slice] && (port_partition_q[slice] == PARTITION_W'(partition));
      assign nack_hit = nack_q[slice].valid && (nack_q[slice].partition == PARTITION_W'(partition));
      assign redirect_hit = redirect_q.valid && (redirect_q.slice == SLICE_W'(slice))
          && (redirect_q.partition == PARTITION_W'(partition));
      assign consume_hit[slice][partition] =
          (consume_primary_pair && primary_pair[slice][partition])
          || (consume_donor_pair && donor_pair[slice][partition]);
      assign empty[slice][partition] = (used_q[slice][partition] == '0);

      // Subtraction saturates at zero. That drops a credit-port return to an
      // empty pair, and keeps NACK and redirect returns sane after a slice
      // has returned credits it never held.
      assign returns = ReturnW'(port_hit) + ReturnW'(nack_hit) + ReturnW'(redirect_hit);
      assign count_plus_one = {1'b0, used_q[slice][partition]} + 1'b1;

      assign idle_next = (used_q[slice][partition] < CREDIT_W'(returns)) ? '0
          : used_q[slice][partition] - CREDIT_W'(returns);
      assign consume_next = (count_plus_one < (CREDIT_W + 1)'(returns)) ? '0
          : CREDIT_W'(count_plus_one - (CREDIT_W + 1)'(returns));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          used_q[slice][partition] <= '0;
        end else if (consume_hit[slice][partition] || port_hit || nack_hit || redirect_hit) begin
          used_q[slice][partition] <= consume_hit[slice][partition] ? consume_next : idle_next;
        end
      end
    end
  end

  // UNDERFLOW EVENTS
  // The consume of the same cycle counts first, so a return that meets a
  // consume on an empty pair is not an underflow. The pair lookups use only
  // registered inputs, so the late consume choice only gates the result.
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_underflow
    logic return_to_empty;
    logic return_to_primary;
    logic return_to_donor;

    assign return_to_empty = port_valid_q[slice] && empty[slice][port_partition_q[slice]];
    assign return_to_primary = primary_pair[slice][port_partition_q[slice]];
    assign return_to_donor = donor_pair[slice][port_partition_q[slice]];
    assign underflow[slice] = return_to_empty
        && !((consume_primary_pair && return_to_primary)
             || (consume_donor_pair && return_to_donor));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cls_evt_credit[slice] <= '0;
      end else begin
        cls_evt_credit[slice] <= '0;
        if (underflow[slice]) begin
          cls_evt_credit[slice].valid <= 1'b1;
          cls_evt_credit[slice].cause <= ERR_SLICE_CREDIT_UNDERFLOW;
          cls_evt_credit[slice].source[SLICE_W-1:0] <= SLICE_W'(slice);
          cls_evt_credit[slice].source[SourcePartitionLsb+:PARTITION_W] <= port_partition_q[slice];
        end
      end
    end
  end

endmodule
