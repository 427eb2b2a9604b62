// Error log FIFO with a saturating count of lost errors.
module bss_event_log
  import bss_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  err_event_t [       NUM_ERR_SOURCES-1:0] all_evt_error,
    input  logic                                    rgs_evt_pop,
    input  logic                                    rgs_evt_clear_lost,
    output err_event_t                              evt_rgs_head,
    output logic       [$clog2(ERRLOG_DEPTH+1)-1:0] evt_rgs_level,
    output logic       [                      15:0] evt_rgs_lost
);

  // UNIT RESET
  logic rst_unit_n;

  bss_reset_stage u_reset_stage (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_unit_n(rst_unit_n)
  );

  localparam int EventWidth = $bits(err_event_t);
  localparam int EntryWidth = EventWidth - 1;
  localparam int ArrivalWidth = $clog2(NUM_ERR_SOURCES + 1);
  localparam int LostWidth = 16;

  typedef logic [EntryWidth-1:0] entry_t;

  logic [NUM_ERR_SOURCES-1:0] error_valid;
  logic [NUM_ERR_SOURCES-1:0] pick_one_hot;
  logic [EventWidth-1:0] picked_bits;
  err_event_t picked;
  logic [ArrivalWidth-1:0] arrivals;

  err_event_t picked_s1;
  logic [ArrivalWidth-1:0] arrivals_s1;

  logic push;
  logic fifo_ready;
  logic fifo_valid;
  entry_t fifo_head;
  logic [ArrivalWidth-1:0] lost_now;
  logic [LostWidth-1:0] lost_kept;
  logic [LostWidth:0] lost_sum;
  logic [LostWidth-1:0] lost_q;

  // PICK THE LOWEST SOURCE
  always_comb begin
    for (int k = 0; k < NUM_ERR_SOURCES; k++) begin
      error_valid[k] = all_evt_error[k].valid;
    end
  end

  // Lowest set bit
  assign pick_one_hot = error_valid & ~(error_valid - 1'b1);

  always_comb begin
    picked_bits = '0;
    for (int k = 0; k < NUM_ERR_SOURCES; k++) begin
      picked_bits |= pick_one_hot[k] ? EventWidth'(all_evt_error[k]) : '0;
    end
  end

  assign picked = err_event_t'(picked_bits);

  always_comb begin
    arrivals = '0;
    for (int k = 0; k < NUM_ERR_SOURCES; k++) begin
      arrivals += ArrivalWidth'(error_valid[k]);
    end
  end

  // PICK REGISTER
  // The pick is registered before the FIFO because the sources come from
  // several units and may arrive late in the cycle.
  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      picked_s1   <= '0;
      arrivals_s1 <= '0;
    end else begin
      picked_s1   <= picked;
      arrivals_s1 <= arrivals;
    end
  end

  // LOG FIFO
  // A full log refuses the error even when a pop comes in the same cycle.
  assign push = picked_s1.valid && fifo_ready;

  bss_fifo #(
      .WIDTH(EntryWidth),
      .DEPTH(ERRLOG_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_unit_n),
      .in_valid (picked_s1.valid),
      .in_ready (fifo_ready),
      .in_data  (picked_s1[EntryWidth-1:0]),
      .out_valid(fifo_valid),
      .out_ready(rgs_evt_pop),
      .out_data (fifo_head),
      .count    (evt_rgs_level)
  );

  // Empty head reads as zero, so stale storage never reaches the registers.
  assign evt_rgs_head = fifo_valid ? err_event_t'({1'b1, fifo_head}) : '0;

  // LOST COUNT
  // Both outcomes are formed ahead of the clear, which arrives late from the
  // APB pins and only picks between them.
  assign lost_now = arrivals_s1 - ArrivalWidth'(push);
  assign lost_sum = {1'b0, lost_q} + (LostWidth + 1)'(lost_now);
  assign lost_kept = lost_sum[LostWidth] ? '1 : lost_sum[LostWidth-1:0];

  always_ff @(posedge clk or negedge rst_unit_n) begin
    if (!rst_unit_n) begin
      lost_q <= '0;
    end else begin
      lost_q <= rgs_evt_clear_lost ? LostWidth'(lost_now) : lost_kept;
    end
  end

  assign evt_rgs_lost = lost_q;

endmodule
