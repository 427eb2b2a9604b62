// Round-robin fairness of bss_rr_arbiter, proved formally.
module bss_rr_arbiter_formal_checker #(
    parameter int NUM = 4
) (
    input logic           clk,
    input logic           rst_n,
    input logic [NUM-1:0] request,
    input logic           advance,
    input logic [NUM-1:0] grant,
    input logic           grant_valid
);

  localparam int WaitWidth = $clog2(NUM + 1);
  localparam logic [WaitWidth-1:0] WaitLimit = WaitWidth'(NUM - 1);

  // GRANTS TO OTHERS WHILE WAITING
  // A requester that keeps its request up may see at most NUM-1 grants go to
  // others before its own. The count saturates so a fault cannot wrap it.
  logic [NUM-1:0][WaitWidth-1:0] passed_q;

  for (genvar slot = 0; slot < NUM; slot++) begin : g_slot
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_q[slot] <= '0;
      end else if (!request[slot] || (advance && grant[slot])) begin
        passed_q[slot] <= '0;
      end else if (advance && grant_valid && passed_q[slot] != WaitLimit + 1'b1) begin
        passed_q[slot] <= passed_q[slot] + 1'b1;
      end
    end

    formal_grant_within_num :
    assert property (@(posedge clk) disable iff (!rst_n) passed_q[slot] <= WaitLimit)
    else $error("requester %0d passed over %0d times", slot, passed_q[slot]);
  end

  // PROGRESS
  formal_grant_when_requested :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid == (request != '0)
      && (grant & request) == grant && (grant & (grant - 1'b1)) == '0)
  else $error("grant %b for request %b", grant, request);

endmodule
