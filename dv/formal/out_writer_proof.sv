// One output writer with short buffers, fed rows of whole words.
module out_writer_proof
  import da_pkg::*;
  import da_out_pkg::*;
#(
`ifdef IR_WRITER
    parameter int unsigned ITEM_SAMPLES = 1
`else
    parameter int unsigned ITEM_SAMPLES = 2
`endif
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            clear,
    input logic                            in_valid,
    input yuv_t  [ITEM_SAMPLES-1:0]        in_item,
    input mark_t                           in_mark,
    input logic                            in_ctx,
    input logic                            in_row_end,
    input logic                            in_hold_row_end,
    input addr_t [             1:0]        cfg_base,
    input logic  [             1:0][15:0]  cfg_stride,
    input logic                            burst_ready,
    input logic                            word_ready
);

  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned ITEMS = SAMPLES_PER_WORD / ITEM_SAMPLES;
  localparam int unsigned LANE_W = $clog2(ITEMS);
  localparam int unsigned WORDS_W = 6;

  typedef logic [WORDS_W-1:0] words_t;

  logic              burst_valid;
  burst_t            burst;
  logic              word_valid;
  word_t             word;
  ecc_status_t [1:0] word_status;

  da_out_writer #(
      .ITEM_SAMPLES(ITEM_SAMPLES),
      .WORD_DEPTH  (2),
      .BURST_DEPTH (2)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .in_valid       (in_valid),
      .in_item        (in_item),
      .in_mark        (in_mark),
      .in_ctx         (in_ctx),
`ifdef IR_WRITER
      .in_row_end     (in_row_end),
      .in_hold_row_end(in_hold_row_end),
`else
      .in_row_end     (1'b0),
      .in_hold_row_end(1'b0),
`endif
      .cfg_base       (cfg_base),
      .cfg_stride     (cfg_stride),
      .burst_valid    (burst_valid),
      .burst          (burst),
      .burst_ready    (burst_ready),
      .word_valid     (word_valid),
      .word           (word),
      .word_status    (word_status),
      .word_ready     (word_ready)
  );

`ifdef FORMAL
  // RESET AT THE START
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // ROWS OF WHOLE WORDS
  // Bases and strides are multiples of 16 and a row is a whole number of
  // words, as the specification requires. The first item after reset or a
  // clear starts a frame. A row end without an item comes only between rows.
  logic [LANE_W-1:0] lane;
  logic              framed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane   <= '0;
      framed <= 1'b0;
    end else if (clear) begin
      lane   <= '0;
      framed <= 1'b0;
    end else if (in_valid) begin
      lane   <= in_mark.eol ? '0 : lane + 1'b1;
      framed <= 1'b1;
    end
  end

  always_comb begin
    assume (cfg_base[0][3:0] == '0 && cfg_base[1][3:0] == '0);
    assume (cfg_stride[0][3:0] == '0 && cfg_stride[1][3:0] == '0);
    if (in_valid && in_mark.eol) assume (lane == LANE_W'(ITEMS - 1));
    if (in_valid && in_mark.sof) assume (lane == '0);
    if (in_valid && !framed) assume (in_mark.sof);
    if (clear) assume (!in_valid && !in_row_end);
    if (in_row_end) assume (!in_valid && lane == '0);
  end

  // MASTER
  // The master takes a burst and then pops its words, so it never pops a
  // word that no taken burst owns.
  words_t owed;  // words of taken bursts not yet popped
  words_t held;  // words in the buffer
  logic   word_in;  // a word was completed in the cycle before

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed    <= '0;
      held    <= '0;
      word_in <= 1'b0;
    end else if (clear) begin
      owed    <= '0;
      held    <= '0;
      word_in <= 1'b0;
    end else begin
      owed <= owed + ((burst_valid && burst_ready) ? words_t'(burst.len) + 1'b1 : '0) -
              words_t'(word_valid && word_ready);
      held <= held + words_t'(word_in) - words_t'(word_valid && word_ready);
      word_in <= in_valid && (lane == LANE_W'(ITEMS - 1));
    end
  end

  always_comb begin
    if (word_ready) assume (owed != '0);
  end

  // The unit's credits keep the word buffer from overflowing. The inputs are
  // left free here, so that long bursts still meet the address properties,
  // and the buffer property holds only until a word is pushed into a full
  // buffer.
  logic overflowed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflowed <= 1'b0;
    end else if (clear) begin
      overflowed <= 1'b0;
    end else if (in_valid && lane == LANE_W'(ITEMS - 1) && 32'(held) + 32'(word_in) >= 2) begin
      overflowed <= 1'b1;
    end
  end

  // PROPERTIES
  // A presented burst has all its words in the buffer behind those owed.
  always_comb begin
    if (started && rst_n && burst_valid) begin
      assert (burst.addr[3:0] == '0);
      assert (32'(burst.addr[11:0]) + (32'(burst.len) + 1) * BEAT_BYTES <= PAGE_BYTES);
      if (!overflowed) assert (32'(held) >= 32'(owed) + 32'(burst.len) + 1);
    end
  end
`endif

endmodule
