// Assertions bound into every da_ram_sp.
module da_ram_sp_checker #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 1024
) (
  input logic                     clk,
  input logic                     en,
  input logic                     we,
  input logic [$clog2(DEPTH)-1:0] addr,
  input logic [        WIDTH-1:0] wdata,
  input logic [        WIDTH-1:0] rdata
);

  // A single port cannot read and write in one cycle, so only the address needs a check.
  assert property (@(posedge clk) en |-> 32'(addr) < DEPTH)
  else $error("da_ram_sp %m: address %0d beyond depth %0d", addr, DEPTH);

  assert property (@(posedge clk) !$isunknown({en, we}))
  else $error("da_ram_sp %m: unknown enable or write enable");

  wire unused_data = ^{wdata, rdata};

endmodule

bind da_ram_sp da_ram_sp_checker #(
  .WIDTH(WIDTH),
  .DEPTH(DEPTH)
) u_ram_checker (.*);
