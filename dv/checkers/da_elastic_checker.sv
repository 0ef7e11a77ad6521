// Assertions bound into every da_elastic.
module da_elastic_checker #(
  parameter int unsigned DEPTH = 4
) (
  input logic                       clk,
  input logic                       rst_n,
  input logic                       clear,
  input logic                       reserve,
  input logic                       room,
  input logic                       idle,
  input logic                       in_valid,
  input logic                       out_valid,
  input logic                       corrected,
  input logic                       uncorrectable,
  input logic                       full,
  input logic                       pop,
  input logic [$clog2(DEPTH+1)-1:0] count,
  input logic [$clog2(DEPTH+1)-1:0] reserved
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || clear);

  // THE PIPELINE NEVER MEETS A FULL FIFO
  assert property (in_valid |-> !full)
  else $error("da_elastic %m: beat reached a full FIFO");

  // CREDITS
  assert property (disable iff (!rst_n) 32'(reserved) <= DEPTH)
  else $error("da_elastic %m: %0d credits reserved", reserved);

  assert property (reserve |-> room)
  else $error("da_elastic %m: beat admitted without a credit");

  assert property (pop |-> reserved != '0)
  else $error("da_elastic %m: word read without a reserved credit");

  assert property (disable iff (!rst_n) count <= reserved)
  else $error("da_elastic %m: %0d words stored on %0d credits", count, reserved);

  // EVENTS ONLY FOR A WORD READ
  assert property (corrected || uncorrectable |-> $past(pop))
  else $error("da_elastic %m: event without a word read");

  // IDLE AFTER CLEAR
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> idle)
  else $error("da_elastic %m: not idle in the cycle after a clear");

  assert property (disable iff (!rst_n) idle |-> !out_valid && reserved == '0)
  else $error("da_elastic %m: idle with a beat held");

endmodule

bind da_elastic da_elastic_checker #(
  .DEPTH(DEPTH)
) u_elastic_checker (
  .clk          (clk),
  .rst_n        (rst_n),
  .clear        (clear),
  .reserve      (reserve),
  .room         (room),
  .idle         (idle),
  .in_valid     (in_valid),
  .out_valid    (out_valid),
  .corrected    (corrected),
  .uncorrectable(uncorrectable),
  .full         (full),
  .pop          (pop),
  .count        (count),
  .reserved     (reserved)
);
