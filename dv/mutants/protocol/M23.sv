// Y writer with the burst count reset to ones after a clear, against the original.
module harness (
  input logic        clk,
  input logic        clear,
  input logic        in_valid,
  input logic [19:0] in_item,
  input logic [ 2:0] in_mark,
  input logic        in_ctx,
  input logic [79:0] cfg_base,
  input logic [31:0] cfg_stride,
  input logic        burst_ready,
  input logic        word_ready
);

  // RESET IN THE FIRST CYCLE
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // After reset and after an abort the aligner passes nothing before a frame start.
  logic seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!started || clear) seen <= 1'b0;
    else if (in_valid) seen <= 1'b1;
  end

  always_comb begin
    if (started && !clear && in_valid && !seen) assume (in_mark[2]);
  end

  // BOTH COPIES
  logic        gold_burst_valid;
  logic        gate_burst_valid;
  logic [56:0] gold_burst;
  logic [56:0] gate_burst;
  logic        gold_word_valid;
  logic        gate_word_valid;
  logic [79:0] gold_word;
  logic [79:0] gate_word;

  gold u_gold (
    .clk        (clk),
    .rst_n      (started),
    .clear      (clear),
    .in_valid   (in_valid),
    .in_item    (in_item),
    .in_mark    (in_mark),
    .in_ctx     (in_ctx),
    .cfg_base   (cfg_base),
    .cfg_stride (cfg_stride),
    .burst_valid(gold_burst_valid),
    .burst      (gold_burst),
    .burst_ready(burst_ready),
    .word_valid (gold_word_valid),
    .word       (gold_word),
    .word_ready (word_ready)
  );

  gate u_gate (
    .clk        (clk),
    .rst_n      (started),
    .clear      (clear),
    .in_valid   (in_valid),
    .in_item    (in_item),
    .in_mark    (in_mark),
    .in_ctx     (in_ctx),
    .cfg_base   (cfg_base),
    .cfg_stride (cfg_stride),
    .burst_valid(gate_burst_valid),
    .burst      (gate_burst),
    .burst_ready(burst_ready),
    .word_valid (gate_word_valid),
    .word       (gate_word),
    .word_ready (word_ready)
  );

  // Payloads are compared only while they are valid.
  always_comb begin
    if (started) begin
      assert (gold_burst_valid == gate_burst_valid);
      assert (gold_word_valid == gate_word_valid);
      assert (!gold_burst_valid || gold_burst == gate_burst);
      assert (!gold_word_valid || gold_word == gate_word);
    end
  end

endmodule
