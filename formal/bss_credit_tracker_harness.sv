// Formal harness for bss_credit_tracker with free returns and checked consumes.
module bss_credit_tracker_harness
  import bss_pkg::*;
(
    input logic                                             clk,
    input logic                                             rst_n,
    input logic          [    SLICE_W-1:0]                  check_slice,
    input logic          [PARTITION_W-1:0]                  primary_partition,
    input logic          [   CREDIT_W-1:0]                  primary_limit,
    input logic          [PARTITION_W-1:0]                  donor_partition,
    input logic          [   CREDIT_W-1:0]                  donor_limit,
    input logic                                             consume_valid,
    input logic                                             consume_donor,
    input logic          [ NUM_SLICES-1:0]                  slice_credit_valid,
    input logic          [ NUM_SLICES-1:0][PARTITION_W-1:0] slice_credit_partition,
    input part_event_t   [ NUM_SLICES-1:0]                  trk_cls_nack_credit,
    input credit_event_t                                    trk_cls_redirect_credit
);

  logic [NUM_SLICES-1:0] check_slice_one_hot;
  logic [NUM_PARTITIONS-1:0] primary_one_hot;
  logic [NUM_PARTITIONS-1:0] donor_one_hot;
  logic primary_available;
  logic donor_available;
  err_event_t [NUM_SLICES-1:0] cls_evt_credit;
  logic started_q = 1'b0;

  // RESET AT THE START
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // CLASSIFY CONSUMES ONLY A CREDIT THAT IS THERE
  always_comb begin
    if (consume_valid) begin
      assume (consume_donor ? donor_available : primary_available);
    end
  end

  // ONE-HOT SELECTS
  always_comb begin
    check_slice_one_hot = '0;
    primary_one_hot = '0;
    donor_one_hot = '0;
    check_slice_one_hot[check_slice] = 1'b1;
    primary_one_hot[primary_partition] = 1'b1;
    donor_one_hot[donor_partition] = 1'b1;
  end

  bss_credit_tracker u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .check_slice_one_hot    (check_slice_one_hot),
      .primary_one_hot        (primary_one_hot),
      .primary_limit          (primary_limit),
      .primary_available      (primary_available),
      .donor_one_hot          (donor_one_hot),
      .donor_limit            (donor_limit),
      .donor_available        (donor_available),
      .consume_valid          (consume_valid),
      .consume_donor          (consume_donor),
      .slice_credit_valid     (slice_credit_valid),
      .slice_credit_partition (slice_credit_partition),
      .trk_cls_nack_credit    (trk_cls_nack_credit),
      .trk_cls_redirect_credit(trk_cls_redirect_credit),
      .cls_evt_credit         (cls_evt_credit)
  );

endmodule
