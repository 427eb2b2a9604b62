// Simulation model of the ASAP7 128 x 64 single-port RAM macro.
module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  logic [63:0] memory [128];
  logic [63:0] read_q;

  // WRITE
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      memory[addr_in] <= wd_in;
    end
  end

  // Read data changes only on an enabled read and holds through writes.
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      read_q <= memory[addr_in];
    end
  end

`ifndef BSS_RAM_NO_FAULTS
  // STUCK READ DATA
  // The C++ testbench registers every instance by its path and is asked for
  // its stuck mode at each rising edge. The four-state reset test has no C
  // side, so it builds with BSS_RAM_NO_FAULTS defined.
  localparam int StuckZero = 1;
  localparam int StuckOne = 2;

  import "DPI-C" function int bss_ram_register(input string path);
  import "DPI-C" function int bss_ram_stuck_mode(input int id);

  int fault_id;
  int stuck_mode_q;  // 0 for none

  initial begin
    fault_id = bss_ram_register($sformatf("%m"));
  end

  always_ff @(posedge clk) begin
    stuck_mode_q <= bss_ram_stuck_mode(fault_id);
  end

  always_comb begin
    case (stuck_mode_q)
      StuckZero: rd_out = '0;
      StuckOne:  rd_out = '1;
      default:   rd_out = read_q;
    endcase
  end
`else
  assign rd_out = read_q;
`endif

endmodule
