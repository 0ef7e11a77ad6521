// Assertions bound into every da_elastic.
module da_elastic_checker #(
  parameter int unsigned WIDTH = 1,
  parameter int unsigned DEPTH = 4
) (
  input logic                       clk,
  input logic                       rst_n,
  input logic                       clear,
  input logic                       reserve,
  input logic                       room,
  input logic                       idle,
  input logic                       in_valid,
  input logic [          WIDTH-1:0] in_data,
  input logic                       out_valid,
  input logic                       out_ready,
  input logic [          WIDTH-1:0] out_data,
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

  // EVERY BEAT OUT AS IT CAME IN
  // Beats wait in the FIFO, then in the skid buffer. The uncorrectable event
  // of a word comes in the cycle after its pop, which is the first cycle in
  // which it can leave, so only a flagged beat may differ from its input.
  typedef struct {
    logic [WIDTH-1:0] data;
    logic             flagged;
  } beat_t;

  beat_t stored[$];
  beat_t skid[$];
  logic  popped_before;
  logic  take;
  logic  head_known;
  logic  head_flagged;

  assign take = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored.delete();
      skid.delete();
      popped_before <= 1'b0;
    end else if (clear) begin
      stored.delete();
      skid.delete();
      popped_before <= 1'b0;
    end else begin
      if (popped_before && uncorrectable && skid.size() != 0) skid[skid.size()-1].flagged = 1'b1;
      if (take && skid.size() != 0) void'(skid.pop_front());
      if (pop && stored.size() != 0) skid.push_back('{data: stored.pop_front().data, flagged: 1'b0});
      if (in_valid && !full) stored.push_back('{data: in_data, flagged: 1'b0});
      popped_before <= pop;
    end
  end

  always_comb begin
    head_known   = skid.size() != 0;
    head_flagged = head_known && (skid[0].flagged
        || (popped_before && uncorrectable && skid.size() == 1));
  end

  assert property (take |-> head_known)
  else $error("da_elastic %m: beat out that never came in");

  assert property (take && head_known && !head_flagged |-> out_data == skid[0].data)
  else $error("da_elastic %m: beat out differs from its input without an uncorrectable event");

endmodule

bind da_elastic da_elastic_checker #(
  .WIDTH(WIDTH),
  .DEPTH(DEPTH)
) u_elastic_checker (
  .clk          (clk),
  .rst_n        (rst_n),
  .clear        (clear),
  .reserve      (reserve),
  .room         (room),
  .idle         (idle),
  .in_valid     (in_valid),
  .in_data      (in_data),
  .out_valid    (out_valid),
  .out_ready    (out_ready),
  .out_data     (out_data),
  .corrected    (corrected),
  .uncorrectable(uncorrectable),
  .full         (full),
  .pop          (pop),
  .count        (count),
  .reserved     (reserved)
);
