// Consume and return assertions for bss_credit_tracker.
module bss_credit_tracker_checker
  import bss_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic       [    NUM_SLICES-1:0] check_slice_one_hot,
    input logic       [NUM_PARTITIONS-1:0] primary_one_hot,
    input logic       [NUM_PARTITIONS-1:0] donor_one_hot,
    input logic                            primary_available,
    input logic                            donor_available,
    input logic                            consume_valid,
    input logic                            consume_donor,
    input logic       [    NUM_SLICES-1:0] port_valid_q,
    input err_event_t [    NUM_SLICES-1:0] cls_evt_credit
);

  logic [NUM_SLICES-1:0] port_valid_past_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_valid_past_q <= '0;
    end else begin
      port_valid_past_q <= port_valid_q;
    end
  end

  // SELECTS
  selects_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(
      check_slice_one_hot
  ) && $onehot(
      primary_one_hot
  ) && $onehot(
      donor_one_hot
  ))
  else $error("credit check selects are not one-hot");

  // CONSUME
  // A consume on a pair at its limit would let the count pass the limit and,
  // at 4095, wrap.
  consume_needs_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      consume_valid |-> (consume_donor ? donor_available : primary_available))
  else $error("credit consumed on a pair without credit");

  consume_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(consume_valid))
  else $error("consume valid is unknown");

  // UNDERFLOW EVENTS
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    underflow_from_a_return :
    assert property (@(posedge clk) disable iff (!rst_n)
        cls_evt_credit[slice].valid |-> port_valid_past_q[slice])
    else $error("credit underflow on slice %0d without a credit-port return", slice);
  end

endmodule
