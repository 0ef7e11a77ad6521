// Scoreboard of one tracked word in a queue: the words ahead of it and its data.
module tracked_word #(
    parameter int unsigned WIDTH   = 4,
    parameter int unsigned COUNT_W = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear,
    input logic               check,      // properties hold in this cycle
    input logic               track,      // the word pushed in this cycle is the tracked one
    input logic               push,
    input logic [  WIDTH-1:0] push_data,
    input logic               pop,
    input logic [  WIDTH-1:0] pop_data,
    input logic [COUNT_W-1:0] held        // words in the queue before this cycle's push and pop
);

  logic               tracking;
  logic [COUNT_W-1:0] ahead;
  logic [  WIDTH-1:0] tracked_data;

  // WORDS AHEAD
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      ahead    <= '0;
    end else if (clear) begin
      tracking <= 1'b0;
      ahead    <= '0;
    end else if (!tracking) begin
      if (push && track) begin
        tracking <= 1'b1;
        ahead    <= held - COUNT_W'(pop);
      end
    end else if (pop) begin
      if (ahead == '0) tracking <= 1'b0;
      else ahead <= ahead - 1'b1;
    end
  end

  // DATA
  always_ff @(posedge clk) begin
    if (!tracking && push && track) tracked_data <= push_data;
  end

  // PROPERTIES
  // The tracked word leaves after exactly the words that were ahead of it,
  // with its own data, so no word is lost, duplicated or reordered.
  always_comb begin
    if (check) begin
      if (tracking) assert (ahead < held);
      if (tracking && pop && ahead == '0) assert (pop_data == tracked_data);
    end
  end

endmodule
