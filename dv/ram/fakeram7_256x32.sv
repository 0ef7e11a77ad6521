// Simulation model of the ASAP7 fakeram7_256x32 macro with flip injection.
module fakeram7_256x32 (
  output logic [31:0] rd_out,
  input  logic [ 7:0] addr_in,
  input  logic        we_in,
  input  logic [31:0] wd_in,
  input  logic        clk,
  input  logic        ce_in
);

  localparam int BITS = 32;
  localparam int WORDS = 256;

  `include "dv_ram_body.svh"

endmodule
