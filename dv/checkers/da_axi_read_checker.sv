// AXI4 read-master rules: held requests, fixed fields, bounded bursts.
module da_axi_read_checker #(
    parameter int unsigned ADDR_W = 40,
    parameter int unsigned DATA_W = 128
) (
    input logic              clk,
    input logic              rst_n,
    input logic [       3:0] arid,
    input logic [ADDR_W-1:0] araddr,
    input logic [       7:0] arlen,
    input logic [       2:0] arsize,
    input logic [       1:0] arburst,
    input logic              arlock,
    input logic [       3:0] arcache,
    input logic [       2:0] arprot,
    input logic [       3:0] arqos,
    input logic              arvalid,
    input logic              arready,
    input logic              rvalid,
    input logic              rready,
    input logic              rlast
);

  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam logic [2:0] BEAT_SIZE = 3'($clog2(BEAT_BYTES));

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // OUTSTANDING BURSTS
  int unsigned requests;
  int unsigned completions;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requests    <= 0;
      completions <= 0;
    end else begin
      if (arvalid && arready) requests <= requests + 1;
      if (rvalid && rready && rlast) completions <= completions + 1;
    end
  end

  // ADDRESS CHANNEL
  a_ar_held :
  assert property (arvalid && !arready |=> arvalid)
  else $error("arvalid dropped before arready");

  a_ar_stable :
  assert property (arvalid && !arready |=> $stable(
      {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos}
  ))
  else $error("read address payload changed while waiting for arready");

  a_ar_fields :
  assert property (arvalid |-> arid == '0 && arsize == BEAT_SIZE && arburst == 2'b01 && arlock == 1'b0 && arcache == 4'b0011 && arprot == '0 && arqos == '0)
  else $error("fixed read address field wrong");

  a_ar_page :
  assert property (arvalid |-> araddr[$clog2(
      BEAT_BYTES
  )-1:0] == '0 && arlen < 8'd16 && 32'(araddr[11:0]) + (32'(arlen) + 1) * BEAT_BYTES <= 4096)
  else
    $error(
        "read burst at 0x%0h of %0d beats is unaligned, too long or crosses 4 KB", araddr, arlen + 1
    );

  // DATA CHANNEL
  a_r_expected :
  assert property (rvalid && rready |-> completions < requests)
  else $error("read data with no burst outstanding");

endmodule
