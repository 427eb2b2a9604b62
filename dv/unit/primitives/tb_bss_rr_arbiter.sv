// Random-request testbench for bss_rr_arbiter against a reference round robin.
module tb_bss_rr_arbiter;

  localparam int MaxCycles = 20000;
  localparam int PhaseCycles = 500;

  logic clk;
  logic rst_n;
  int   passed;
  int   failed;

  // CLOCK, RESET AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  end

  initial begin
    repeat (MaxCycles + 100) @(posedge clk);
    $fatal(1, "watchdog: no result after %0d cycles", MaxCycles + 100);
  end

  function automatic void check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("%s", message);
    end
  endfunction

  // ONE ARBITER AND ITS REFERENCE PER SIZE
  for (genvar size = 0; size < 3; size++) begin : g_size
    localparam int Num = (size == 0) ? 17 : (size == 1) ? 4 : 2;
    localparam int IndexWidth = $clog2(Num);

    logic [Num-1:0] request;
    logic advance;
    logic [Num-1:0] grant;
    logic grant_valid;
    logic [IndexWidth-1:0] grant_index;
    int last_winner;
    int expected;
    int wraps;
    int request_percent;

    bss_rr_arbiter #(
        .NUM(Num)
    ) u_dut (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (request),
        .advance    (advance),
        .grant      (grant),
        .grant_valid(grant_valid),
        .grant_index(grant_index)
    );

    // Reference: scan upward from the requester after the last winner.
    function automatic int reference_winner(input logic [Num-1:0] requests, input int after);
      for (int offset = 1; offset <= Num; offset++) begin
        if (requests[(after+offset)%Num]) begin
          return (after + offset) % Num;
        end
      end
      return -1;
    endfunction

    initial begin
      request = '0;
      advance = 1'b0;
      last_winner = Num - 1;
      wraps = 0;
    end

    always @(posedge clk) begin
      if (rst_n) begin
        expected = reference_winner(request, last_winner);
        check(grant_valid == (expected >= 0), $sformatf(
              "num %0d: grant_valid %0b for request %b", Num, grant_valid, request));
        if (expected >= 0) begin
          check(grant == (Num'(1) << expected), $sformatf(
                "num %0d: grant %b for request %b after %0d, expected %0d",
                Num,
                grant,
                request,
                last_winner,
                expected
                ));
          check(int'(grant_index) == expected, $sformatf(
                "num %0d: grant_index %0d, expected %0d", Num, grant_index, expected));
          if (advance) begin
            if (expected <= last_winner) wraps++;
            last_winner = expected;
          end
        end else begin
          check(grant == '0, $sformatf("num %0d: grant %b with no request", Num, grant));
        end
      end

      // Request density moves from sparse to dense and back.
      case (($time / 10 / PhaseCycles) % 3)
        0: request_percent = 15;
        1: request_percent = 50;
        default: request_percent = 90;
      endcase
      for (int requester = 0; requester < Num; requester++) begin
        request[requester] <= ($urandom_range(99) < request_percent);
      end
      advance <= ($urandom_range(99) < 70);
    end
  end

  // RESULT
  initial begin
    repeat (MaxCycles) @(posedge clk);
    check(g_size[0].wraps > 0, "17-way pointer never wrapped");
    check(g_size[1].wraps > 0, "4-way pointer never wrapped");
    check(g_size[2].wraps > 0, "2-way pointer never wrapped");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_bss_rr_arbiter failed");
    end
    $finish;
  end

endmodule
