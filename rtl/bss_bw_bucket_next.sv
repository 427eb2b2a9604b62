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
  logic [TOKEN_W:0] sum;
  logic limit;

  // A count never exceeds BURST of the regulator's bank, so limiting it to
  // BURST of the candidate is the switch limit and changes nothing without a
  // switch. A take of this cycle lowers the result by one unless the result
  // is the limit, which it then still is.
  assign load = switched && settings.enable && !enabled_now;
  assign add = refill && settings.enable;
  assign sum = {1'b0, count} + (add ? {1'b0, settings.rate} : '0);
  assign limit = load || (sum > {1'b0, settings.burst});

  assign idle_count = limit ? settings.burst : sum[TOKEN_W-1:0];
  assign idle_empty = settings.enable && (idle_count == '0);
  assign idle_one = settings.enable && (idle_count == TOKEN_W'(1));
  assign take_lowers = !limit;
  assign update = switched || add;

endmodule
