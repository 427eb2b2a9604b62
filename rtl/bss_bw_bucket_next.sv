// Next token count of one bucket for one candidate bank, before the take.
module bss_bw_bucket_next
  import bss_pkg::*;
(
    input regulator_part_t               settings,     // of the candidate bank
    input logic                          switched,     // candidate is not the current bank
    input logic                          enabled_now,  // EN in the current bank
    input logic                          refill,
    input logic            [TOKEN_W-1:0] count,

    output logic [TOKEN_W-1:0] idle_count,
    output logic               idle_empty,
    output logic               idle_one,
    output logic               take_lowers,  // a take of this cycle leaves one token less
    output logic               update
);

  logic load;
  logic add;
  logic count_zero;
  logic count_one;
  logic rate_zero;
  logic rate_one;
  logic burst_zero;
  logic burst_one;
  logic signed [TOKEN_W+1:0] headroom;  // BURST minus RATE
  logic [TOKEN_W-1:0] sum;  // used only below the limit, where it fits
  logic limit_held;
  logic limit_added;
  logic empty_held;
  logic empty_added;
  logic one_held;
  logic one_added;

  // A count never exceeds BURST of the regulator's bank, so limiting it to
  // BURST of the candidate is the switch limit and changes nothing without a
  // switch. A take of this cycle lowers the result by one unless the result
  // is the limit, which it then still is. Both results, with and without the
  // refill, are built side by side, and the limit compares the count with
  // BURST minus RATE rather than the sum with BURST, so the late refill only
  // steers the last select.
  assign load = switched && settings.enable && !enabled_now;
  assign add = refill && settings.enable;

  assign count_zero = (count == '0);
  assign count_one = (count == TOKEN_W'(1));
  assign rate_zero = (settings.rate == '0);
  assign rate_one = (settings.rate == TOKEN_W'(1));
  assign burst_zero = (settings.burst == '0);
  assign burst_one = (settings.burst == TOKEN_W'(1));
  assign headroom = $signed({2'b00, settings.burst}) - $signed({2'b00, settings.rate});
  assign sum = count + settings.rate;

  // WITHOUT REFILL
  assign limit_held = load || (count > settings.burst);
  assign empty_held = limit_held ? burst_zero : count_zero;
  assign one_held = limit_held ? burst_one : count_one;

  // WITH REFILL
  assign limit_added = load || ($signed({2'b00, count}) > headroom);
  assign empty_added = limit_added ? burst_zero : (count_zero && rate_zero);
  assign one_added = limit_added ? burst_one
      : ((count_zero && rate_one) || (count_one && rate_zero));

  assign idle_count = add ? (limit_added ? settings.burst : sum)
      : (limit_held ? settings.burst : count);
  assign idle_empty = settings.enable && (add ? empty_added : empty_held);
  assign idle_one = settings.enable && (add ? one_added : one_held);
  assign take_lowers = add ? !limit_added : !limit_held;
  assign update = switched || add;

endmodule
