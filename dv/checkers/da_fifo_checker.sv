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
  input logic [$clog2(DEPTH+1)-1:0] count,
  input logic [          WIDTH-1:0] slots    [DEPTH]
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

  // ORDER
  // A queue of the pushed words gives the word that every pop must return.
  // Each entry also remembers the slot it was written to, so a word that a
  // testbench flipped in storage is still checked for its place in order.
  typedef struct {
    logic [WIDTH-1:0] data;
    int unsigned      slot;
  } entry_t;

  entry_t      written[$];
  int unsigned write_slot;
  logic        head_known;
  logic        head_in_place;
  logic        head_intact;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written.delete();
      write_slot <= 0;
    end else if (clear) begin
      written.delete();
      write_slot <= 0;
    end else begin
      if (pop && written.size() != 0) void'(written.pop_front());
      if (push) begin
        written.push_back('{data: in_data, slot: write_slot});
        write_slot <= (write_slot == DEPTH - 1) ? 0 : write_slot + 1;
      end
    end
  end

  always_comb begin
    head_known    = written.size() != 0;
    head_in_place = head_known && out_data == slots[written[0].slot];
    head_intact   = head_known && slots[written[0].slot] == written[0].data;
  end

  assert property (pop |-> head_in_place)
  else $error("da_fifo %m: pop does not return the oldest word");

  assert property (pop && head_intact |-> out_data == written[0].data)
  else $error("da_fifo %m: popped word differs from the word pushed in its place");

  // HEAD HELD UNTIL TAKEN
  assert property (head_waiting |=> $stable(out_data))
  else $error("da_fifo %m: head changed before it was taken");

endmodule

bind da_fifo da_fifo_checker #(
  .WIDTH(WIDTH),
  .DEPTH(DEPTH)
) u_fifo_checker (.*);
