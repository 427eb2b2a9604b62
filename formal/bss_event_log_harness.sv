// Formal harness for bss_event_log with free error sources, pops and clears.
module bss_event_log_harness
  import bss_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input err_event_t [NUM_ERR_SOURCES-1:0] all_evt_error,
    input logic                             rgs_evt_pop,
    input logic                             rgs_evt_clear_lost
);

  err_event_t evt_rgs_head;
  logic [$clog2(ERRLOG_DEPTH+1)-1:0] evt_rgs_level;
  logic [15:0] evt_rgs_lost;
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

  // Every raised error carries a cause, as every source does.
  for (genvar source = 0; source < NUM_ERR_SOURCES; source++) begin : g_source
    always_comb begin
      if (all_evt_error[source].valid) begin
        assume (all_evt_error[source].cause != ERR_NONE);
      end
    end
  end

  bss_event_log u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .all_evt_error     (all_evt_error),
      .rgs_evt_pop       (rgs_evt_pop),
      .rgs_evt_clear_lost(rgs_evt_clear_lost),
      .evt_rgs_head      (evt_rgs_head),
      .evt_rgs_level     (evt_rgs_level),
      .evt_rgs_lost      (evt_rgs_lost)
  );

endmodule
