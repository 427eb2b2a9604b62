// Bank of saturating event counters, one event per cycle, cleared by index.
module bss_regs_count_bank
  import bss_pkg::*;
#(
    parameter int NUM_COUNTERS = 32,
    parameter int EVENT_INDEX_W = 5
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  count_valid,   // at most one event per cycle
    input  logic [   EVENT_INDEX_W-1:0] count_index,
    input  logic                  clear_valid,
    input  logic [   EVENT_INDEX_W-1:0] clear_index,
    input  logic                  read_capture,
    input  logic [   EVENT_INDEX_W-1:0] read_index,
    output logic [APB_DATA_W-1:0] read_data      // cycle after read_capture
);

  logic event_valid_s1;
  logic [EVENT_INDEX_W-1:0] event_index_s1;
  logic [NUM_COUNTERS-1:0][APB_DATA_W-1:0] count;
  logic [NUM_COUNTERS-1:0] read_select;
  logic [NUM_COUNTERS-1:0] read_select_q;

  // EVENT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_s1 <= 1'b0;
      event_index_s1 <= '0;
    end else begin
      event_valid_s1 <= count_valid;
      event_index_s1 <= count_index;
    end
  end

  // COUNTERS
  for (genvar k = 0; k < NUM_COUNTERS; k++) begin : g_counter
    localparam logic [EVENT_INDEX_W-1:0] Index = EVENT_INDEX_W'(k);
    logic counter_event;
    logic counter_clear;
    assign counter_event = event_valid_s1 && event_index_s1 == Index;
    assign counter_clear = clear_valid && clear_index == Index;
    assign read_select[k] = (read_index == Index);

    bss_sat_counter #(
        .WIDTH(APB_DATA_W)
    ) u_counter (
        .clk        (clk),
        .rst_n      (rst_n),
        .count_valid(counter_event),
        .clear      (counter_clear),
        .count      (count[k])
    );
  end

  // READ PORT
  // The index is decoded into a one-hot select in the setup cycle and the
  // count is picked in the access phase, so the late APB address does not
  // reach the wide mux.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_select_q <= '0;
    end else if (read_capture) begin
      read_select_q <= read_select;
    end
  end

  always_comb begin
    read_data = '0;
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      read_data |= read_select_q[k] ? count[k] : '0;
    end
  end

endmodule
