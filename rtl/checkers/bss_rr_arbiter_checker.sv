// Grant assertions for bss_rr_arbiter.
module bss_rr_arbiter_checker #(
    parameter int NUM = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [        NUM-1:0] request,
    input logic                   advance,
    input logic [        NUM-1:0] grant,
    input logic                   grant_valid,
    input logic [$clog2(NUM)-1:0] grant_index
);

  // GRANT SHAPE
  grant_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("grant %b is not one-hot", grant);

  grant_subset_of_request :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0)
  else $error("grant %b outside request %b", grant, request);

  grant_valid_matches :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid == (|request))
  else $error("grant_valid disagrees with request");

  grant_index_matches :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> grant[grant_index])
  else $error("grant_index %0d does not name the grant", grant_index);

  // KNOWN CONTROLS
  controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({request, advance}))
  else $error("request or advance is unknown");

endmodule
