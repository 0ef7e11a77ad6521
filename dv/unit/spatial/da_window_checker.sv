// Assertions bound into every da_window.
module da_window_checker #(
    parameter int unsigned COLUMN_LEAD = 1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic vert_valid,
    input logic tail_pending,
    input logic issue,
    input logic gap,
    input logic out_room,
    input logic out_reserve,
    input logic col_early_valid,
    input logic flushing,
    input logic flush_count_zero,
    input logic issue_flush_zero
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || clear);

  // ROW TAIL
  // The last beat of a row leaves in the idle cycle after it, which only
  // works if no beat comes out of the line store in that cycle.
  assert property (!(vert_valid && tail_pending))
  else $error("da_window %m: beat arrived while a row tail was pending");

  assert property (gap |-> !issue)
  else $error("da_window %m: beat issued in the idle cycle after a row end");

  // FLUSH STATE
  // Rows of the frame carry flush number 0, and the beat count of the
  // generated rows rests at 0 outside them.
  assert property (issue && !flushing |-> issue_flush_zero)
  else $error("da_window %m: row of the frame issued with a flush number");

  assert property (!flushing |-> flush_count_zero)
  else $error("da_window %m: flush beat count away from 0 outside the generated rows");

  // CREDITS
  assert property (out_reserve |-> out_room)
  else $error("da_window %m: window issued without a free credit");

  // COLUMN DECODE
  // A column handed to the unit's decoders comes back with the taps of its own beat.
  assert property (col_early_valid |-> ##(COLUMN_LEAD) vert_valid)
  else $error("da_window %m: decoded column out of step with the line store");

endmodule

bind da_window da_window_checker #(
    .COLUMN_LEAD(COLUMN_LEAD)
) u_window_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .clear           (clear),
    .vert_valid      (vert_valid),
    .tail_pending    (tail_pending),
    .issue           (issue),
    .gap             (gap),
    .out_room        (out_room),
    .out_reserve     (out_reserve),
    .col_early_valid (col_early_valid),
    .flushing        (flushing),
    .flush_count_zero(flush_count == '0),
    .issue_flush_zero(issue_side.flush == '0)
);
