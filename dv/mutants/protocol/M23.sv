// Plane writer with the burst count set to ones by a clear, against the original.
module harness (
  input logic        clk,
  input logic        clear,
  input logic        in_valid,
  input logic [19:0] in_item,
  input logic [ 2:0] in_mark,
  input logic        in_ctx,
  input logic        in_row_end,
  input logic        in_hold_row_end,
  input logic [79:0] cfg_base,
  input logic [31:0] cfg_stride,
  input logic        burst_ready,
  input logic        word_ready,
  input logic        words_in_ready,
  input logic        words_out_valid,
  input logic [93:0] words_out_data,
  input logic [ 5:0] words_count,
  input logic        bursts_in_ready,
  input logic        bursts_out_valid,
  input logic [56:0] bursts_out_data,
  input logic [ 4:0] bursts_count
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
  // Both buffers are cut out of both copies and answer both with the same
  // values, which is sound as long as both copies push the same entries.
  logic        gold_word_push;
  logic        gate_word_push;
  logic [93:0] gold_word_data;
  logic [93:0] gate_word_data;
  logic        gold_burst_push;
  logic        gate_burst_push;
  logic [56:0] gold_burst_data;
  logic [56:0] gate_burst_data;

  gold u_gold (
    .clk                 (clk),
    .rst_n               (started),
    .clear               (clear),
    .in_valid            (in_valid),
    .in_item             (in_item),
    .in_mark             (in_mark),
    .in_ctx              (in_ctx),
    .in_row_end          (in_row_end),
    .in_hold_row_end     (in_hold_row_end),
    .cfg_base            (cfg_base),
    .cfg_stride          (cfg_stride),
    .burst_valid         (),
    .burst               (),
    .burst_ready         (burst_ready),
    .word_valid          (),
    .word                (),
    .word_status         (),
    .word_ready          (word_ready),
    .\u_words.clk        (),
    .\u_words.rst_n      (),
    .\u_words.clear      (),
    .\u_words.in_valid   (gold_word_push),
    .\u_words.in_ready   (words_in_ready),
    .\u_words.in_data    (gold_word_data),
    .\u_words.out_valid  (words_out_valid),
    .\u_words.out_ready  (),
    .\u_words.out_data   (words_out_data),
    .\u_words.count      (words_count),
    .\u_bursts.clk       (),
    .\u_bursts.rst_n     (),
    .\u_bursts.clear     (),
    .\u_bursts.in_valid  (gold_burst_push),
    .\u_bursts.in_ready  (bursts_in_ready),
    .\u_bursts.in_data   (gold_burst_data),
    .\u_bursts.out_valid (bursts_out_valid),
    .\u_bursts.out_ready (),
    .\u_bursts.out_data  (bursts_out_data),
    .\u_bursts.count     (bursts_count)
  );

  gate u_gate (
    .clk                 (clk),
    .rst_n               (started),
    .clear               (clear),
    .in_valid            (in_valid),
    .in_item             (in_item),
    .in_mark             (in_mark),
    .in_ctx              (in_ctx),
    .in_row_end          (in_row_end),
    .in_hold_row_end     (in_hold_row_end),
    .cfg_base            (cfg_base),
    .cfg_stride          (cfg_stride),
    .burst_valid         (),
    .burst               (),
    .burst_ready         (burst_ready),
    .word_valid          (),
    .word                (),
    .word_status         (),
    .word_ready          (word_ready),
    .\u_words.clk        (),
    .\u_words.rst_n      (),
    .\u_words.clear      (),
    .\u_words.in_valid   (gate_word_push),
    .\u_words.in_ready   (words_in_ready),
    .\u_words.in_data    (gate_word_data),
    .\u_words.out_valid  (words_out_valid),
    .\u_words.out_ready  (),
    .\u_words.out_data   (words_out_data),
    .\u_words.count      (words_count),
    .\u_bursts.clk       (),
    .\u_bursts.rst_n     (),
    .\u_bursts.clear     (),
    .\u_bursts.in_valid  (gate_burst_push),
    .\u_bursts.in_ready  (bursts_in_ready),
    .\u_bursts.in_data   (gate_burst_data),
    .\u_bursts.out_valid (bursts_out_valid),
    .\u_bursts.out_ready (),
    .\u_bursts.out_data  (bursts_out_data),
    .\u_bursts.count     (bursts_count)
  );

  always_comb begin
    if (started) begin
      assert (gold_word_push == gate_word_push);
      assert (gold_burst_push == gate_burst_push);
      assert (!gold_word_push || gold_word_data == gate_word_data);
      assert (!gold_burst_push || gold_burst_data == gate_burst_data);
    end
  end

endmodule
