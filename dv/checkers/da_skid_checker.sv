// Assertions bound into every da_skid.
module da_skid_checker #(
  parameter int unsigned WIDTH = 1
) (
  input logic             clk,
  input logic             rst_n,
  input logic             clear,
  input logic             in_valid,
  input logic             in_ready,
  input logic [WIDTH-1:0] in_data,
  input logic             out_valid,
  input logic             out_ready,
  input logic [WIDTH-1:0] out_data
);

  logic        head_waiting;
  int unsigned held;

  assign head_waiting = out_valid && !out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= 0;
    end else if (clear) begin
      held <= 0;
    end else begin
      held <= held + 32'(in_valid && in_ready) - 32'(out_valid && out_ready);
    end
  end

  // OUTPUT HELD UNTIL TAKEN
  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || clear);

  assert property (head_waiting |=> out_valid && $stable(out_data))
  else $error("da_skid %m: output dropped or changed while waiting for ready");

  // FLAGS MATCH THE BEATS HELD
  assert property (disable iff (!rst_n) held == 32'(out_valid) + 32'(!in_ready))
  else $error("da_skid %m: %0d beats held, flags disagree", held);

  wire unused_in_data = ^in_data;

endmodule

bind da_skid da_skid_checker #(.WIDTH(WIDTH)) u_skid_checker (.*);
