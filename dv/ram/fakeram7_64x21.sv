// Simulation model of the ASAP7 fakeram7_64x21 macro with flip injection.
module fakeram7_64x21 (
  output logic [20:0] rd_out,
  input  logic [ 5:0] addr_in,
  input  logic        we_in,
  input  logic [20:0] wd_in,
  input  logic        clk,
  input  logic        ce_in
);

  localparam int BITS = 21;
  localparam int WORDS = 64;

  `include "dv_ram_body.svh"

endmodule
