// Count, saturation and clear assertions for bss_sat_counter.
module bss_sat_counter_checker #(
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             count_valid,
    input logic             clear,
    input logic [WIDTH-1:0] count,
    input logic             full
);

  localparam logic [WIDTH-1:0] MaxCount = '1;

  logic armed_q;
  logic valid_q;
  logic [WIDTH-1:0] count_q;

  // PREVIOUS CYCLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else begin
      armed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    valid_q <= count_valid;
    count_q <= count;
  end

  // COUNTING
  count_holds_without_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q && !count_valid && !clear |=> count == count_q)
  else $error("count moved from %0h to %0h without an event", count_q, count);

  count_steps_by_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q && count_valid && !clear && count != MaxCount |=> count == count_q + 1'b1)
  else $error("count went from %0h to %0h on one event", count_q, count);

  // SATURATION AND CLEAR
  count_stops_at_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q && !clear && count == MaxCount |=> count == MaxCount)
  else $error("count left its maximum without a clear");

  clear_keeps_only_new_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q && clear |=> count == WIDTH'(valid_q))
  else $error("count %0h after a clear", count);

  full_flag_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n) full == (count == MaxCount))
  else $error("full flag %0b with count %0h", full, count);

  count_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(count))
  else $error("count is unknown");

endmodule
