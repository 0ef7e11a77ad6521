// Packs the samples of one plane into 16-byte words and bursts.
module da_out_writer
  import da_pkg::*;
  import da_out_pkg::*;
#(
    parameter int unsigned LINE_FIRST   = 0,   // fault line of the plane's first row
    parameter int unsigned LINE_STEP    = 1,   // fault lines per plane row
    parameter int unsigned ITEM_SAMPLES = 2,
    parameter int unsigned WORD_DEPTH   = 32,
    parameter int unsigned BURST_DEPTH  = 16
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // SAMPLES
    input logic in_valid,
    input yuv_t [ITEM_SAMPLES-1:0] in_item,
    input mark_t in_mark,
    input logic in_ctx,
    input logic in_row_end,  // a row without items ended, eof in in_mark
    input logic in_hold_row_end,  // the frame may end at the next row end
    input addr_t [1:0] cfg_base,
    input logic [1:0][15:0] cfg_stride,

    // BURSTS AND WORDS
    output logic              burst_valid,
    output burst_t            burst,
    input  logic              burst_ready,
    output logic              word_valid,
    output word_t             word,
    output ecc_status_t [1:0] word_status,  // codewords A and B of the word
    input  logic              word_ready
);

  localparam int unsigned WORD_BYTES = DATA_W / 8;
  localparam int unsigned ITEMS = SAMPLES_PER_WORD / ITEM_SAMPLES;
  localparam int unsigned LANE_W = $clog2(ITEMS);

  typedef logic [LANE_W-1:0] lane_t;
  typedef yuv_t [ITEM_SAMPLES-1:0] sample_group_t;

  // Bursts end at 256-byte boundaries, so they never reach 4 KB ones.
  localparam int unsigned BOUNDARY_LSB = $clog2(WORD_BYTES);
  localparam int unsigned BOUNDARY_W = BURST_LEN_W;

  // Each stored word is two interleaved codewords, samples 0 to 3 in A.
  localparam int unsigned HALF_W = $bits(word_t) / 2;
  localparam int unsigned STORED_W = 2 * secded_width(HALF_W);

  lane_t lane;
  lane_t item_lane;
  sample_group_t [ITEMS-2:0] packed_items;
  addr_t word_addr;
  addr_t item_word_addr;
  addr_t row_addr;
  addr_t item_row_addr;
  addr_t next_row_addr;
  addr_t burst_addr;
  addr_t burst_start;
  row_t line;
  row_t item_line;
  logic [BURST_LEN_W-1:0] burst_count;
  logic [BURST_LEN_W-1:0] item_count;
  logic ctx_q;
  logic item_ctx;
  logic word_done;
  logic burst_done;

  logic word_push;
  word_t word_next;
  logic burst_push;
  burst_t burst_next;
  logic hold;
  logic held;
  logic release_held;
  logic [STORED_W-1:0] stored_next;
  logic [STORED_W-1:0] stored_word;

  /* verilator lint_off UNUSEDSIGNAL */
  logic word_in_ready;  // the unit's credits keep both FIFOs from filling
  logic burst_in_ready;
  logic [$clog2(WORD_DEPTH+1)-1:0] word_count;
  logic [$clog2(BURST_DEPTH+1)-1:0] burst_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // FRAME AND ROW POSITION
  assign item_ctx       = in_mark.sof ? in_ctx : ctx_q;
  assign item_lane      = in_mark.sof ? '0 : lane;
  assign item_word_addr = in_mark.sof ? cfg_base[in_ctx] : word_addr;
  assign item_row_addr  = in_mark.sof ? cfg_base[in_ctx] : row_addr;
  assign item_line      = in_mark.sof ? row_t'(LINE_FIRST) : line;
  assign item_count     = in_mark.sof ? '0 : burst_count;
  assign burst_start    = (item_count == '0) ? item_word_addr : burst_addr;
  assign next_row_addr  = item_row_addr + addr_t'(cfg_stride[item_ctx]);

  assign word_done      = (item_lane == lane_t'(ITEMS - 1));
  assign burst_done     = word_done && (in_mark.eol || (&item_word_addr[BOUNDARY_LSB+:BOUNDARY_W]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane        <= '0;
      word_addr   <= '0;
      row_addr    <= '0;
      burst_addr  <= '0;
      line        <= '0;
      burst_count <= '0;
      ctx_q       <= 1'b0;
    end else if (clear) begin
      lane        <= '0;
      burst_count <= '0;
    end else if (in_valid) begin
      lane       <= in_mark.eol ? '0 : item_lane + 1'b1;
      ctx_q      <= item_ctx;
      burst_addr <= burst_start;
      row_addr   <= in_mark.eol ? next_row_addr : item_row_addr;
      line       <= in_mark.eol ? item_line + row_t'(LINE_STEP) : item_line;
      if (word_done) begin
        word_addr <= in_mark.eol ? next_row_addr : item_word_addr + addr_t'(WORD_BYTES);
      end else begin
        word_addr <= item_word_addr;
      end
      if (burst_done) begin
        burst_count <= '0;
      end else if (word_done) begin
        burst_count <= item_count + 1'b1;
      end else begin
        burst_count <= item_count;
      end
    end
  end

  // PACKING
  always_ff @(posedge clk) begin
    if (in_valid && !word_done) packed_items[item_lane] <= in_item;
  end

  // ROW END HOLD
  // When a row without items may end the frame, the last burst of the row
  // before waits until the next row end or item, which tells whether it ends
  // the frame. The first item of a row is never a burst end, so a release and
  // a new burst never meet.
  assign hold = in_valid && in_hold_row_end && burst_done && in_mark.eol && !in_mark.eof;
  assign release_held = held && (in_valid || in_row_end);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_push  <= 1'b0;
      burst_push <= 1'b0;
      held       <= 1'b0;
    end else if (clear) begin
      word_push  <= 1'b0;
      burst_push <= 1'b0;
      held       <= 1'b0;
    end else begin
      word_push  <= in_valid && word_done;
      burst_push <= (in_valid && burst_done && !hold) || release_held;
      held       <= hold || (held && !release_held);
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && word_done) begin
      for (int unsigned item = 0; item < ITEMS - 1; item++) begin
        word_next.sample[ITEM_SAMPLES*item+:ITEM_SAMPLES] <= packed_items[item];
      end
      word_next.sample[ITEM_SAMPLES*(ITEMS-1)+:ITEM_SAMPLES] <= in_item;
    end
    if (in_valid && burst_done) begin
      burst_next <= '{
          addr: burst_start,
          len: item_count,
          line: item_line,
          frame_last: in_mark.eof
      };
    end else if (release_held) begin
      burst_next.frame_last <= in_row_end && in_mark.eof;
    end
  end

  // BUFFERS
  da_ecc_pair_enc #(
      .DATA_W(HALF_W)
  ) u_encode (
      .data_a(word_next[HALF_W-1:0]),
      .data_b(word_next[2*HALF_W-1:HALF_W]),
      .word  (stored_next)
  );

  da_fifo #(
      .WIDTH(STORED_W),
      .DEPTH(WORD_DEPTH)
  ) u_words (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (word_push),
      .in_ready (word_in_ready),
      .in_data  (stored_next),
      .out_valid(word_valid),
      .out_ready(word_ready),
      .out_data (stored_word),
      .count    (word_count)
  );

  // The read mux and the decode share one cycle, which ends in the W register.
  da_ecc_pair_dec #(
      .DATA_W(HALF_W)
  ) u_decode (
      .word    (stored_word),
      .data_a  (word[HALF_W-1:0]),
      .data_b  (word[2*HALF_W-1:HALF_W]),
      .status_a(word_status[0]),
      .status_b(word_status[1])
  );

  da_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(BURST_DEPTH)
  ) u_bursts (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (burst_push),
      .in_ready (burst_in_ready),
      .in_data  (burst_next),
      .out_valid(burst_valid),
      .out_ready(burst_ready),
      .out_data (burst),
      .count    (burst_fifo_count)
  );

endmodule
