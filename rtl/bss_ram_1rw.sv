// Single-port RAM wrapper over the ASAP7 fakeram macro.
module bss_ram_1rw #(
    parameter int ADDR_WIDTH = 8,
    parameter int DATA_WIDTH = 32
) (
    input  logic                  clk,
    input  logic                  enable,
    input  logic                  write,
    input  logic [ADDR_WIDTH-1:0] address,
    input  logic [DATA_WIDTH-1:0] write_data,
    output logic [DATA_WIDTH-1:0] read_data
);

  if (ADDR_WIDTH == 8 && DATA_WIDTH == 32) begin : g_256x32
    fakeram7_256x32 u_macro (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else begin : g_unsupported
    $error("bss_ram_1rw has no macro for %0d x %0d", 1 << ADDR_WIDTH, DATA_WIDTH);
  end

endmodule
