// Flop-based valid/ready FIFO with registered read data.
module bss_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           in_valid,
    output logic                           in_ready,
    input  logic [              WIDTH-1:0] in_data,
    output logic                           out_valid,
    input  logic                           out_ready,
    output logic [              WIDTH-1:0] out_data,
    output logic [$clog2(DEPTH + 1) - 1:0] count
);

  localparam int PointerWidth = $clog2(DEPTH);
  localparam int CountWidth = $clog2(DEPTH + 1);
  localparam logic [PointerWidth-1:0] LastSlot = PointerWidth'(DEPTH - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(DEPTH);

  if (DEPTH < 2) begin : g_depth_check
    $error("bss_fifo needs DEPTH of at least 2");
  end

  logic [DEPTH-1:0][WIDTH-1:0] storage_q;
  logic [PointerWidth-1:0] write_pointer_q;
  logic [PointerWidth-1:0] read_pointer_q;
  logic [CountWidth-1:0] count_q;
  logic push;
  logic pop;

  // HANDSHAKE
  assign in_ready = (count_q != FullCount);
  assign out_valid = (count_q != '0);
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign count = count_q;

  // READ ROWS
  // The read mux has a row for every pointer value, and rows past the last
  // slot repeat it. With a depth that is not a power of two, a read past the
  // end would otherwise leave the netlist free to return any value there.
  logic [2**PointerWidth-1:0][WIDTH-1:0] read_rows;

  for (genvar row = 0; row < 2 ** PointerWidth; row++) begin : g_read_row
    localparam int Slot = (row < DEPTH) ? row : DEPTH - 1;
    assign read_rows[row] = storage_q[Slot];
  end

  assign out_data = read_rows[read_pointer_q];

  // STORAGE
  always_ff @(posedge clk) begin
    if (push) begin
      storage_q[write_pointer_q] <= in_data;
    end
  end

  // POINTERS AND COUNT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (push) begin
      write_pointer_q <= (write_pointer_q == LastSlot) ? '0 : write_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
    end else if (pop) begin
      read_pointer_q <= (read_pointer_q == LastSlot) ? '0 : read_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push != pop) begin
      count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

endmodule
