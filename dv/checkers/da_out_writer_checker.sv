// Assertions bound into every da_out_writer.
module da_out_writer_checker (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic in_valid,
    input logic in_row_end,
    input logic held,
    input logic burst_done
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || clear);

  // A ROW END WITHOUT AN ITEM CARRIES NONE
  assert property (in_row_end |-> !in_valid)
  else $error("da_out_writer %m: row end and item in one cycle");

  // A RELEASE NEVER MEETS A NEW BURST
  // Both would need the one burst register in the same cycle.
  assert property (held && in_valid |-> !burst_done)
  else $error("da_out_writer %m: held burst released by an item that ends a burst");

endmodule

bind da_out_writer da_out_writer_checker u_writer_checker (.*);
