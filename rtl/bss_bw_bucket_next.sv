// Next token count of one bucket for one candidate bank.
module bss_bw_bucket_next
  import bss_pkg::*;
(
    input regulator_part_t               settings,     // of the candidate bank
    input logic                          switched,     // candidate is not the current bank
    input logic                          enabled_now,  // EN in the current bank
    input logic                          refill,
    input logic            [TOKEN_W-1:0] count,

    output logic [TOKEN_W-1:0] idle_count,
    output logic [TOKEN_W-1:0] take_count,
    output logic               idle_empty,
    output logic               take_empty,
    output logic               update
);

  logic [TOKEN_W-1:0] count_minus_one;
  logic count_zero;
  logic count_one;
  logic load;
  logic add;
  logic [TOKEN_W:0] sum;
  logic [TOKEN_W-1:0] sum_after_take;
  logic rate_zero;
  logic burst_zero;
  logic limit_held;
  logic limit_added;
  logic [TOKEN_W-1:0] idle_held;
  logic [TOKEN_W-1:0] idle_added;
  logic [TOKEN_W-1:0] take_held;
  logic [TOKEN_W-1:0] take_added;
  logic idle_zero;
  logic take_zero;

  // A count never exceeds BURST of the regulator's bank, so limiting it to
  // BURST of the candidate is the switch limit and changes nothing without a
  // switch. A take lowers the count by one unless the result is at the limit.
  assign count_minus_one = count - 1'b1;
  assign count_zero = (count == '0);
  assign count_one = (count == TOKEN_W'(1));
  assign load = switched && settings.enable && !enabled_now;
  assign add = refill && settings.enable;

  assign sum = {1'b0, count} + {1'b0, settings.rate};
  assign sum_after_take = count_minus_one + settings.rate;
  assign rate_zero = (settings.rate == '0);
  assign burst_zero = (settings.burst == '0);

  assign limit_held = load || (count > settings.burst);
  assign limit_added = load || (sum > {1'b0, settings.burst});

  // WITHOUT REFILL
  assign idle_held = limit_held ? settings.burst : count;
  assign take_held = limit_held ? settings.burst : count_minus_one;

  // WITH REFILL
  assign idle_added = limit_added ? settings.burst : sum[TOKEN_W-1:0];
  assign take_added = limit_added ? settings.burst : sum_after_take;

  // ZERO FLAGS
  always_comb begin
    if (add) begin
      idle_zero = limit_added ? burst_zero : (count_zero && rate_zero);
      take_zero = limit_added ? burst_zero : (count_one && rate_zero);
    end else begin
      idle_zero = limit_held ? burst_zero : count_zero;
      take_zero = limit_held ? burst_zero : count_one;
    end
  end

  assign idle_count = add ? idle_added : idle_held;
  assign take_count = add ? take_added : take_held;
  assign idle_empty = settings.enable && idle_zero;
  assign take_empty = settings.enable && take_zero;
  assign update = switched || add;

endmodule
