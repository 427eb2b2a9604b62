// Level, head and lost-count assertions for bss_event_log.
module bss_event_log_checker
  import bss_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    rgs_evt_clear_lost,
    input err_event_t                              evt_rgs_head,
    input logic       [$clog2(ERRLOG_DEPTH+1)-1:0] evt_rgs_level,
    input logic       [                      15:0] evt_rgs_lost
);

  localparam int LevelW = $clog2(ERRLOG_DEPTH + 1);
  localparam logic [LevelW-1:0] FullLevel = LevelW'(ERRLOG_DEPTH);

  logic armed_q;
  logic clear_q;
  logic [15:0] lost_q;

  // PREVIOUS CYCLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else begin
      armed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    clear_q <= rgs_evt_clear_lost;
    lost_q  <= evt_rgs_lost;
  end

  // HEAD AND LEVEL
  level_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) evt_rgs_level <= FullLevel)
  else $error("log level %0d above depth", evt_rgs_level);

  head_valid_matches_level :
  assert property (@(posedge clk) disable iff (!rst_n) evt_rgs_head.valid == (evt_rgs_level != '0))
  else $error("head valid disagrees with level %0d", evt_rgs_level);

  empty_head_is_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !evt_rgs_head.valid |-> evt_rgs_head == '0)
  else $error("empty log shows a head entry");

  head_cause_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_rgs_head.valid |-> evt_rgs_head.cause != ERR_NONE)
  else $error("logged entry has no cause");

  // LOST COUNT
  // Without a clear the count only grows, and it saturates instead of wrapping.
  lost_never_drops :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q && !clear_q |-> evt_rgs_lost >= lost_q)
  else $error("lost count fell from %0d to %0d without a clear", lost_q, evt_rgs_lost);

  // KNOWN OUTPUTS
  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {evt_rgs_head, evt_rgs_level, evt_rgs_lost}
  ))
  else $error("event log output is unknown");

endmodule
