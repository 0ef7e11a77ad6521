// Assertions bound into every da_fifo.
module da_fifo_checker #(
  parameter int unsigned WIDTH = 1,
  parameter int unsigned DEPTH = 4
) (
  input logic                       clk,
  input logic                       rst_n,
  input logic                       clear,
  input logic                       in_valid,
  input logic                       in_ready,
  input logic [          WIDTH-1:0] in_data,
  input logic                       out_valid,
  input logic                       out_ready,
  input logic [          WIDTH-1:0] out_data,
  input logic [$clog2(DEPTH+1)-1:0] count
);

  logic        push;
  logic        pop;
  logic        offer_refused;
  logic        head_waiting;
  int unsigned model_count;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign offer_refused = in_valid && !in_ready;
  assign head_waiting = out_valid && !out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count <= 0;
    end else if (clear) begin
      model_count <= 0;
    end else begin
      model_count <= model_count + 32'(push) - 32'(pop);
    end
  end

  // A beat offered to a full FIFO must wait, so a pipeline that cannot stall has lost it here.
  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || clear);

  assert property (offer_refused |=> in_valid && $stable(in_data))
  else $error("da_fifo %m: push while full");

  // NO POP WHEN EMPTY
  assert property (disable iff (!rst_n) out_valid == (model_count != 0))
  else $error("da_fifo %m: out_valid with %0d entries", model_count);

  // COUNT AND FULL FLAG
  assert property (disable iff (!rst_n) 32'(count) == model_count)
  else $error("da_fifo %m: count %0d, expected %0d", count, model_count);

  assert property (disable iff (!rst_n) in_ready == (model_count < DEPTH))
  else $error("da_fifo %m: in_ready wrong with %0d entries", model_count);

  // HEAD HELD UNTIL TAKEN
  assert property (head_waiting |=> $stable(out_data))
  else $error("da_fifo %m: head changed before it was taken");

endmodule

bind da_fifo da_fifo_checker #(
  .WIDTH(WIDTH),
  .DEPTH(DEPTH)
) u_fifo_checker (.*);
