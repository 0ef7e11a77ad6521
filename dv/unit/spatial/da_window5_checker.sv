// Assertions bound into every da_window5.
module da_window5_checker (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic vert_valid,
    input logic tail_pending,
    input logic issue,
    input logic gap,
    input logic out_room,
    input logic out_reserve
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || clear);

  // ROW TAIL
  // The last beat of a row leaves in the idle cycle after it, which only
  // works if no beat comes out of the line store in that cycle.
  assert property (!(vert_valid && tail_pending))
  else $error("da_window5: beat arrived while a row tail was pending");

  assert property (gap |-> !issue)
  else $error("da_window5: beat issued in the idle cycle after a row end");

  // CREDITS
  assert property (out_reserve |-> out_room)
  else $error("da_window5: window issued without a free credit");

endmodule

bind da_window5 da_window5_checker u_window5_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .vert_valid  (vert_valid),
    .tail_pending(tail_pending),
    .issue       (issue),
    .gap         (gap),
    .out_room    (out_room),
    .out_reserve (out_reserve)
);
