// One output writer with short buffers, fed rows of whole words.
module out_writer_proof
  import da_pkg::*;
  import da_out_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              clear,
    input logic              in_valid,
    input item_t             in_item,
    input mark_t             in_mark,
    input logic              in_ctx,
    input addr_t [1:0]       cfg_base,
    input logic  [1:0][15:0] cfg_stride,
    input logic              burst_ready,
    input logic              word_ready
);

  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned PAGE_BYTES = 4096;

  logic              burst_valid;
  burst_t            burst;
  logic              word_valid;
  word_t             word;
  ecc_status_t [1:0] word_status;

  da_out_writer #(
      .WORD_DEPTH (2),
      .BURST_DEPTH(2)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .in_valid   (in_valid),
      .in_item    (in_item),
      .in_mark    (in_mark),
      .in_ctx     (in_ctx),
      .cfg_base   (cfg_base),
      .cfg_stride (cfg_stride),
      .burst_valid(burst_valid),
      .burst      (burst),
      .burst_ready(burst_ready),
      .word_valid (word_valid),
      .word       (word),
      .word_status(word_status),
      .word_ready (word_ready)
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
  // clear starts a frame.
  logic [1:0] lane;
  logic       framed;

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
    if (in_valid && in_mark.eol) assume (lane == 2'd3);
    if (in_valid && in_mark.sof) assume (lane == 2'd0);
    if (in_valid && !framed) assume (in_mark.sof);
    if (clear) assume (!in_valid);
  end

  // PROPERTIES
  always_comb begin
    if (started && rst_n && burst_valid) begin
      assert (burst.addr[3:0] == '0);
      assert (32'(burst.addr[11:0]) + (32'(burst.len) + 1) * BEAT_BYTES <= PAGE_BYTES);
    end
  end
`endif

endmodule
