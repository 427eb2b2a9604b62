// Logged and lost errors of bss_event_log against the errors raised, proved formally.
module bss_event_log_formal_checker
  import bss_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input err_event_t [       NUM_ERR_SOURCES-1:0] all_evt_error,
    input logic                                    rgs_evt_pop,
    input logic                                    rgs_evt_clear_lost,
    input err_event_t                              evt_rgs_head,
    input logic       [$clog2(ERRLOG_DEPTH+1)-1:0] evt_rgs_level,
    input logic       [                      15:0] evt_rgs_lost
);

  localparam int LevelWidth = $clog2(ERRLOG_DEPTH + 1);
  localparam int RaisedWidth = $clog2(NUM_ERR_SOURCES + 1);
  localparam logic [LevelWidth-1:0] FullLevel = LevelWidth'(ERRLOG_DEPTH);
  localparam int LostMax = 65535;

  logic [RaisedWidth-1:0] raised;
  err_event_t lowest;

  // RAISED THIS CYCLE
  always_comb begin
    raised = '0;
    lowest = '0;
    for (int source = NUM_ERR_SOURCES - 1; source >= 0; source--) begin
      raised += RaisedWidth'(all_evt_error[source].valid);
      if (all_evt_error[source].valid) begin
        lowest = all_evt_error[source];
      end
    end
  end

  // HISTORY
  // An error raised in cycle c is logged or counted lost at the end of c+1.
  logic [RaisedWidth-1:0] raised_d1;
  logic [RaisedWidth-1:0] raised_d2;
  err_event_t lowest_d1;
  err_event_t lowest_d2;
  logic [LevelWidth-1:0] level_q;
  logic popped_q;
  logic clear_q;
  logic [15:0] lost_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raised_d1 <= '0;
      raised_d2 <= '0;
      lowest_d1 <= '0;
      lowest_d2 <= '0;
      level_q <= '0;
      popped_q <= 1'b0;
      clear_q <= 1'b0;
      lost_q <= '0;
    end else begin
      raised_d1 <= raised;
      raised_d2 <= raised_d1;
      lowest_d1 <= lowest;
      lowest_d2 <= lowest_d1;
      level_q <= evt_rgs_level;
      popped_q <= rgs_evt_pop && evt_rgs_level != '0;
      clear_q <= rgs_evt_clear_lost;
      lost_q <= evt_rgs_lost;
    end
  end

  // BALANCE OF THE LAST CYCLE
  int logged;
  int lost_expected;

  always_comb begin
    logged = int'(evt_rgs_level) - int'(level_q) + int'(popped_q);
    lost_expected = (clear_q ? 0 : int'(lost_q)) + int'(raised_d2) - logged;
    if (lost_expected > LostMax) begin
      lost_expected = LostMax;
    end
  end

  formal_level_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n) evt_rgs_level <= FullLevel)
  else $error("log level %0d above depth", evt_rgs_level);

  formal_one_logged_when_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      logged == int'(raised_d2 != '0 && level_q != FullLevel))
  else $error("%0d errors logged of %0d raised at level %0d", logged, raised_d2, level_q);

  formal_logged_plus_lost_is_raised :
  assert property (@(posedge clk) disable iff (!rst_n) int'(evt_rgs_lost) == lost_expected)
  else $error("lost count %0d, expected %0d", evt_rgs_lost, lost_expected);

  // An error that enters an empty log is the head a cycle later.
  formal_lowest_source_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      level_q != '0 || logged == 0 || evt_rgs_head == lowest_d2)
  else $error("logged entry is not the lowest raised source");

endmodule
