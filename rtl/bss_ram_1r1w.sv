// One-read one-write RAM wrapper built from 64-bit ASAP7 register file macros.
module bss_ram_1r1w #(
    parameter int ADDR_WIDTH = 7,
    parameter int DATA_WIDTH = 576
) (
    input  logic                  clk,
    input  logic                  write_enable,
    input  logic [ADDR_WIDTH-1:0] write_address,
    input  logic [DATA_WIDTH-1:0] write_data,
    input  logic                  read_enable,
    input  logic [ADDR_WIDTH-1:0] read_address,
    output logic [DATA_WIDTH-1:0] read_data
);

  localparam int MacroWidth = 64;
  localparam int MacroAddrW = 7;
  localparam int Macros = (DATA_WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int PaddedW = Macros * MacroWidth;

  if (ADDR_WIDTH == MacroAddrW && DATA_WIDTH > 0) begin : g_128x64
    logic [PaddedW-1:0] write_word;
    // The last macro is filled with zeros past DATA_WIDTH, and its read data
    // there is dropped.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PaddedW-1:0] read_word;
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      write_word = '0;
      write_word[DATA_WIDTH-1:0] = write_data;
    end

    assign read_data = read_word[DATA_WIDTH-1:0];

    for (genvar column = 0; column < Macros; column++) begin : g_column
      fakeregfile_128x64 u_macro (
          .wclk     (clk),
          .rclk     (clk),
          .wen_in   (write_enable),
          .ren_in   (read_enable),
          .waddr_in (write_address),
          .raddr_in (read_address),
          .wdata_in (write_word[column*MacroWidth+:MacroWidth]),
          .wmask_in ({MacroWidth{1'b1}}),
          .rdata_out(read_word[column*MacroWidth+:MacroWidth])
      );
    end

  end else if (ADDR_WIDTH > 0 && ADDR_WIDTH < MacroAddrW && DATA_WIDTH > 0) begin : g_flops
    // Arrays shallower than the macro, as in the reduced sizes of the
    // proofs, are held in flops that read like the macro.
    logic [(1<<ADDR_WIDTH)-1:0][DATA_WIDTH-1:0] memory_q;

    always_ff @(posedge clk) begin
      if (write_enable) begin
        memory_q[write_address] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data <= memory_q[read_address];
      end
    end

  end else begin : g_unsupported
    $error("bss_ram_1r1w has no macro arrangement for %0d x %0d", 1 << ADDR_WIDTH, DATA_WIDTH);
  end

endmodule
