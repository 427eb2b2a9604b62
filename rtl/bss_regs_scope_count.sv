// Per-scope SCOPE_RANGE error counters that stop at their maximum.
module bss_regs_scope_count
  import bss_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  scope_event_t                  cls_rgs_scope_count,  // at most one per cycle
    input  logic                          clear_valid,
    input  logic         [   SCOPE_W-1:0] clear_scope,
    input  logic                          read_capture,
    input  logic         [   SCOPE_W-1:0] read_scope,
    output logic         [APB_DATA_W-1:0] read_data             // cycle after read_capture
);

  scope_event_t scope_event_s1;
  logic [NUM_SCOPES-1:0][APB_DATA_W-1:0] count;
  logic [NUM_SCOPES-1:0] read_select;
  logic [NUM_SCOPES-1:0] read_select_q;

  // EVENT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scope_event_s1 <= '0;
    end else begin
      scope_event_s1 <= cls_rgs_scope_count;
    end
  end

  // COUNTERS
  for (genvar s = 0; s < NUM_SCOPES; s++) begin : g_counter
    localparam logic [SCOPE_W-1:0] Index = SCOPE_W'(s);
    logic count_valid;
    logic clear;
    assign count_valid = scope_event_s1.valid && scope_event_s1.scope == Index;
    assign clear = clear_valid && clear_scope == Index;
    assign read_select[s] = (read_scope == Index);

    bss_sat_counter #(
        .WIDTH(APB_DATA_W)
    ) u_counter (
        .clk        (clk),
        .rst_n      (rst_n),
        .count_valid(count_valid),
        .clear      (clear),
        .count      (count[s])
    );
  end

  // READ PORT
  // The scope is decoded into a one-hot select in the setup cycle, so the
  // late APB address does not reach the wide mux.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_select_q <= '0;
    end else if (read_capture) begin
      read_select_q <= read_select;
    end
  end

  always_comb begin
    read_data = '0;
    for (int s = 0; s < NUM_SCOPES; s++) begin
      read_data |= read_select_q[s] ? count[s] : '0;
    end
  end

endmodule
