// Simulation model of the ASAP7 fakeram7_2048x39 macro with flip injection.
module fakeram7_2048x39 (
  output logic [38:0] rd_out,
  input  logic [10:0] addr_in,
  input  logic        we_in,
  input  logic [38:0] wd_in,
  input  logic        clk,
  input  logic        ce_in
);

  localparam int BITS = 39;
  localparam int WORDS = 2048;

  `include "dv_ram_body.svh"

endmodule
