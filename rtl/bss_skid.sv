// Two-entry skid buffer with every output taken from a flop.
module bss_skid #(
    parameter int WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic in_ready_q;  // low while the skid entry is full
  logic out_valid_q;
  logic [WIDTH-1:0] out_data_q;
  logic [WIDTH-1:0] skid_data_q;
  logic push;
  logic out_load;
  logic out_valid_next;
  logic skid_load;

  assign in_ready = in_ready_q;
  assign out_valid = out_valid_q;
  assign out_data = out_data_q;

  // NEXT STATE
  assign push = in_valid && in_ready_q;
  assign out_load = !out_valid_q || out_ready;
  assign out_valid_next = !in_ready_q || push;
  assign skid_load = push && !out_load;

  // CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= out_valid_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ready_q <= 1'b1;
    end else if (out_load || skid_load) begin
      in_ready_q <= out_load;
    end
  end

  // DATA
  always_ff @(posedge clk) begin
    if (out_load && out_valid_next) begin
      out_data_q <= in_ready_q ? in_data : skid_data_q;
    end
  end

  always_ff @(posedge clk) begin
    if (skid_load) begin
      skid_data_q <= in_data;
    end
  end

endmodule
