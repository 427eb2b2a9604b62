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
  localparam int Macros = DATA_WIDTH / MacroWidth;

  if (ADDR_WIDTH == 7 && DATA_WIDTH % MacroWidth == 0 && Macros > 0) begin : g_128x64
    for (genvar column = 0; column < Macros; column++) begin : g_column
      fakeregfile_128x64 u_macro (
          .wclk     (clk),
          .rclk     (clk),
          .wen_in   (write_enable),
          .ren_in   (read_enable),
          .waddr_in (write_address),
          .raddr_in (read_address),
          .wdata_in (write_data[column*MacroWidth+:MacroWidth]),
          .wmask_in ({MacroWidth{1'b1}}),
          .rdata_out(read_data[column*MacroWidth+:MacroWidth])
      );
    end
  end else begin : g_unsupported
    $error("bss_ram_1r1w has no macro arrangement for %0d x %0d", 1 << ADDR_WIDTH, DATA_WIDTH);
  end

endmodule
