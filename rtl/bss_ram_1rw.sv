// Single-port RAM wrapper over the ASAP7 128 x 64 fakeram macro.
module bss_ram_1rw #(
    parameter int ADDR_WIDTH = 7,
    parameter int DATA_WIDTH = 39,
    parameter int NUM_REQUESTERS = 1
) (
    input  logic                      clk,
    input  logic [NUM_REQUESTERS-1:0] request,
    input  logic                      write,
    input  logic [    ADDR_WIDTH-1:0] address,
    input  logic [    DATA_WIDTH-1:0] write_data,
    output logic [    DATA_WIDTH-1:0] read_data
);

  localparam int MacroWidth = 64;
  localparam int MacroAddrW = 7;

  logic enable;

  // Each requester has its own enable, so the checker sees two of them meet
  // on the one port. Write, address and data come already selected.
  assign enable = |request;

  if (ADDR_WIDTH == MacroAddrW && DATA_WIDTH > 0 && DATA_WIDTH <= MacroWidth) begin : g_128x64
    logic [MacroWidth-1:0] write_word;
    // Columns past DATA_WIDTH are written with zeros, and their read data is
    // dropped.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [MacroWidth-1:0] read_word;
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      write_word = '0;
      write_word[DATA_WIDTH-1:0] = write_data;
    end

    assign read_data = read_word[DATA_WIDTH-1:0];

    fakeram7_128x64 u_macro (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write),
        .addr_in(address),
        .wd_in  (write_word),
        .rd_out (read_word)
    );

  end else begin : g_unsupported
    $error("bss_ram_1rw has no macro for %0d x %0d", 1 << ADDR_WIDTH, DATA_WIDTH);
  end

endmodule
