// Random-traffic testbench for bss_fifo against a queue model.
module tb_bss_fifo;

  localparam int MaxCycles = 20000;
  localparam int PhaseCycles = 400;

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

  // ONE FIFO AND ITS MODEL PER SHAPE
  for (genvar shape = 0; shape < 3; shape++) begin : g_shape
    localparam int Width = (shape == 0) ? 8 : (shape == 1) ? 16 : 3;
    localparam int Depth = (shape == 0) ? 4 : (shape == 1) ? 3 : 2;
    localparam int CountWidth = $clog2(Depth + 1);

    logic in_valid;
    logic in_ready;
    logic [Width-1:0] in_data;
    logic out_valid;
    logic out_ready;
    logic [Width-1:0] out_data;
    logic [CountWidth-1:0] count;
    logic [Width-1:0] model[$];
    int full_cycles;
    int empty_cycles;
    int push_percent;
    int pop_percent;

    bss_fifo #(
        .WIDTH(Width),
        .DEPTH(Depth)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );

    initial begin
      in_valid = 1'b0;
      out_ready = 1'b0;
      in_data = '0;
      full_cycles = 0;
      empty_cycles = 0;
    end

    // Outputs are read before the edge updates them, and inputs are driven
    // with nonblocking assignments, so the model sees what the FIFO saw.
    always @(posedge clk) begin
      if (rst_n) begin
        check(int'(count) == model.size(), $sformatf(
              "depth %0d: count %0d, model holds %0d", Depth, count, model.size()));
        check(in_ready == (model.size() < Depth), $sformatf(
              "depth %0d: in_ready %0b with %0d held", Depth, in_ready, model.size()));
        check(out_valid == (model.size() > 0), $sformatf(
              "depth %0d: out_valid %0b with %0d held", Depth, out_valid, model.size()));
        if (out_valid && model.size() > 0) begin
          check(out_data == model[0], $sformatf(
                "depth %0d: out_data %h, expected %h", Depth, out_data, model[0]));
        end
        if (model.size() == Depth) full_cycles++;
        if (model.size() == 0) empty_cycles++;

        if (out_valid && out_ready && model.size() > 0) begin
          void'(model.pop_front());
        end
        if (in_valid && in_ready) begin
          model.push_back(in_data);
        end
      end

      // Traffic shifts between filling, draining and balanced phases.
      case (($time / 10 / PhaseCycles) % 3)
        0: begin
          push_percent = 80;
          pop_percent  = 30;
        end
        1: begin
          push_percent = 30;
          pop_percent  = 80;
        end
        default: begin
          push_percent = 60;
          pop_percent  = 60;
        end
      endcase
      in_valid  <= ($urandom_range(99) < push_percent);
      out_ready <= ($urandom_range(99) < pop_percent);
      in_data   <= Width'($urandom);
    end
  end

  // RESULT
  initial begin
    repeat (MaxCycles) @(posedge clk);
    check(g_shape[0].full_cycles > 0 && g_shape[0].empty_cycles > 0,
          "depth 4 never full and empty");
    check(g_shape[1].full_cycles > 0 && g_shape[1].empty_cycles > 0,
          "depth 3 never full and empty");
    check(g_shape[2].full_cycles > 0 && g_shape[2].empty_cycles > 0,
          "depth 2 never full and empty");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_bss_fifo failed");
    end
    $finish;
  end

endmodule
