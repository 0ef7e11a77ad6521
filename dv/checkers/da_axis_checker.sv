// AXI4-Stream slave port checks: the source holds each beat until it is taken.
module da_axis_checker #(
  parameter int unsigned DATA_W = 32,
  parameter int unsigned USER_W = 1
) (
  input logic              clk,
  input logic              rst_n,
  input logic [DATA_W-1:0] tdata,
  input logic [USER_W-1:0] tuser,
  input logic              tlast,
  input logic              tvalid,
  input logic              tready
);

  localparam int unsigned PAYLOAD_W = DATA_W + USER_W + 1;

  logic                 waiting;
  logic [PAYLOAD_W-1:0] payload_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting <= 1'b0;
    end else begin
      waiting <= tvalid && !tready;
    end
  end

  always_ff @(posedge clk) begin
    payload_before <= {tdata, tuser, tlast};
  end

  // VALID HELD UNTIL READY
  assert property (@(posedge clk) disable iff (!rst_n) waiting |-> tvalid)
  else $error("axis: tvalid dropped before tready");

  // PAYLOAD HELD UNTIL READY
  assert property (@(posedge clk) disable iff (!rst_n)
    waiting |-> {tdata, tuser, tlast} == payload_before)
  else $error("axis: payload changed before tready");

  // NOTHING TAKEN IN RESET
  assert property (@(posedge clk) !rst_n |-> !tready)
  else $error("axis: tready high in reset");

  // KNOWN HANDSHAKE
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({tvalid, tready}))
  else $error("axis: unknown tvalid or tready");

endmodule
