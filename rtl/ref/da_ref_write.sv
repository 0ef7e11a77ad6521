// Write side: packs reference beats into bursts for the write arbiter and counts their responses.
module da_ref_write
  import da_pkg::*;
  import da_ref_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_abort,

    // SETTINGS PER CONTEXT
    input frame_cfg_t [1:0] regs_all_frame,
    input tnr_cfg_t   [1:0] regs_tnr_cfg,
    input logic       [1:0] write_buffer,    // per context, from its frame start

    // REFERENCE BEATS
    input  logic      tnr_ref_valid,
    input  ref_beat_t tnr_ref_beat,
    output logic      ref_tnr_ready,

    // BURSTS
    output logic   write_aw_valid,
    output burst_t write_aw,
    input  logic   write_aw_grant,
    output logic   write_w_valid,
    output data_t  write_w_data,
    input  logic   write_w_take,

    // WRITE RESPONSE
    input logic [1:0] m_ref_bresp,
    input logic       write_response,

    // FRAMES AND EVENTS
    output logic write_frame_done,
    output logic write_frame_error,  // with write_frame_done: a response of the frame failed
    output logic write_error,
    output logic write_idle
);

  localparam int unsigned WORD_DEPTH = 32;
  localparam int unsigned BURST_DEPTH = 8;
  localparam int unsigned FRAME_DEPTH = 2;
  localparam int unsigned SEQ_W = 8;  // bursts in flight stay far below 2^SEQ_W
  localparam int unsigned WORDS_W = $clog2(MAX_WIDTH / WORDS_PER_BEAT + 1);
  localparam int unsigned BOUNDARY_LSB = $clog2(BEAT_BYTES);
  localparam int unsigned OUT_W = $clog2(WRITES_MAX + 1);

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [WORDS_W-1:0] words_t;
  typedef logic [OUT_W-1:0] out_count_t;

  // INPUT REGISTER
  logic input_ready;
  logic beat_in_valid;
  ref_beat_t beat_in;
  logic packer_ready;

  // INPUT POSITION
  logic take;
  logic frame_open;
  logic frame_enable;
  logic frame_ctx;
  logic high_half;
  ref_word_t [LANES-1:0] low_words;
  addr_t word_addr;
  addr_t row_addr;
  words_t words_left;
  words_t row_words;
  logic [15:0] stride;

  logic item_open;
  logic item_enable;
  logic item_ctx;
  logic item_high;
  addr_t item_base;
  addr_t item_word_addr;
  addr_t item_row_addr;
  addr_t item_next_row;
  words_t item_words_left;
  words_t item_row_words;
  logic [15:0] item_stride;

  logic word_push;
  logic burst_push;
  logic frame_push;
  burst_t burst_next;
  seq_t created;
  seq_t created_next;

  // QUEUES
  logic word_in_ready;
  logic burst_in_ready;
  logic frame_in_ready;
  logic word_valid;
  data_t word;
  logic burst_valid;
  burst_t burst;
  logic frame_valid;
  seq_t frame_end;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(WORD_DEPTH+1)-1:0] word_count;
  logic [$clog2(BURST_DEPTH+1)-1:0] burst_count;
  logic [$clog2(FRAME_DEPTH+1)-1:0] frame_count;
  logic okay_bit_unused;  // SLVERR and DECERR both have bit 1 set
  /* verilator lint_on UNUSEDSIGNAL */

  // ISSUE AND DATA
  logic issue;
  seq_t issued;
  seq_t responded;
  out_count_t outstanding;
  logic response;
  logic frame_done;
  logic frame_error;

  assign okay_bit_unused = m_ref_bresp[0];

  // INPUT REGISTER
  // The sof beat selects its context's settings and feeds the address adders
  // in one cycle, so the beat comes from a register and not from the port.
  da_skid #(
      .WIDTH($bits(ref_beat_t))
  ) u_input (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctrl_all_abort),
      .in_valid (tnr_ref_valid),
      .in_ready (input_ready),
      .in_data  (tnr_ref_beat),
      .out_valid(beat_in_valid),
      .out_ready(packer_ready),
      .out_data (beat_in)
  );

  assign ref_tnr_ready = input_ready || ctrl_all_abort;

  // INPUT POSITION
  // The sof beat takes its context's settings and write buffer in the same cycle.
  assign item_open = beat_in.mark.sof || frame_open;
  assign item_ctx = beat_in.mark.sof ? beat_in.stamp.ctx : frame_ctx;
  assign item_enable = beat_in.mark.sof ? regs_tnr_cfg[item_ctx].enable : frame_enable;
  assign item_high = beat_in.mark.sof ? 1'b0 : high_half;
  assign item_base = regs_tnr_cfg[item_ctx].ref_base[write_buffer[item_ctx]];
  assign item_word_addr = beat_in.mark.sof ? item_base : word_addr;
  assign item_row_addr = beat_in.mark.sof ? item_base : row_addr;
  assign item_stride = beat_in.mark.sof ? regs_tnr_cfg[item_ctx].ref_stride : stride;
  assign item_row_words = beat_in.mark.sof ? words_t'(regs_all_frame[item_ctx].width >> $clog2(
      WORDS_PER_BEAT
  )) : row_words;
  assign item_words_left = beat_in.mark.sof ? item_row_words : words_left;
  assign item_next_row = item_row_addr + addr_t'(item_stride);

  assign packer_ready = word_in_ready && burst_in_ready && frame_in_ready;
  assign take = beat_in_valid && packer_ready && !ctrl_all_abort && item_open;

  // A word is whole on every second beat, and a burst starts with the word
  // at a 256-byte boundary.
  assign word_push = take && item_enable && item_high;
  assign burst_push = word_push && (item_word_addr[BOUNDARY_LSB+:BURST_LEN_W] == '0);
  assign frame_push = take && beat_in.mark.eof;

  assign burst_next.addr = item_word_addr;
  assign burst_next.len  = (item_words_left >= words_t'(REF_BURST_BEATS)) ?
      burst_len_t'(REF_BURST_BEATS - 1) : burst_len_t'(item_words_left - 1'b1);

  assign created_next = created + seq_t'(burst_push);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open   <= 1'b0;
      frame_enable <= 1'b0;
      frame_ctx    <= 1'b0;
      high_half    <= 1'b0;
    end else if (ctrl_all_abort) begin
      frame_open <= 1'b0;
      high_half  <= 1'b0;
    end else if (take) begin
      frame_open   <= !beat_in.mark.eof;
      frame_enable <= item_enable;
      frame_ctx    <= item_ctx;
      high_half    <= !item_high;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      stride    <= item_stride;
      row_words <= item_row_words;
      if (!item_high) low_words <= beat_in.word;
      if (item_high && beat_in.mark.eol) begin
        word_addr  <= item_next_row;
        row_addr   <= item_next_row;
        words_left <= item_row_words;
      end else if (item_high) begin
        word_addr  <= item_word_addr + addr_t'(BEAT_BYTES);
        row_addr   <= item_row_addr;
        words_left <= item_words_left - 1'b1;
      end else begin
        word_addr  <= item_word_addr;
        row_addr   <= item_row_addr;
        words_left <= item_words_left;
      end
    end
  end

  // QUEUES
  da_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(WORD_DEPTH)
  ) u_words (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctrl_all_abort),
      .in_valid (word_push),
      .in_ready (word_in_ready),
      .in_data  ({beat_in.word, low_words}),
      .out_valid(word_valid),
      .out_ready(write_w_take),
      .out_data (word),
      .count    (word_count)
  );

  da_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(BURST_DEPTH)
  ) u_bursts (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctrl_all_abort),
      .in_valid (burst_push),
      .in_ready (burst_in_ready),
      .in_data  (burst_next),
      .out_valid(burst_valid),
      .out_ready(issue),
      .out_data (burst),
      .count    (burst_count)
  );

  // Each entry is the burst count that the frame's last response reaches.
  da_fifo #(
      .WIDTH(SEQ_W),
      .DEPTH(FRAME_DEPTH)
  ) u_frames (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctrl_all_abort),
      .in_valid (frame_push),
      .in_ready (frame_in_ready),
      .in_data  (created_next),
      .out_valid(frame_valid),
      .out_ready(frame_done),
      .out_data (frame_end),
      .count    (frame_count)
  );

  // ADDRESS ISSUE
  assign write_aw_valid = !ctrl_all_abort && burst_valid &&
                          (outstanding != out_count_t'(WRITES_MAX));
  assign write_aw = burst;
  assign issue = write_aw_grant;

  // Bursts not yet issued are dropped by an abort, so the count of created
  // bursts falls back to the issued ones.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      created <= '0;
      issued  <= '0;
    end else begin
      issued  <= issued + seq_t'(issue);
      created <= ctrl_all_abort ? issued : created_next;
    end
  end

  assign write_w_valid = word_valid;
  assign write_w_data = word;

  // RESPONSES
  assign response = write_response;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      responded   <= '0;
      outstanding <= '0;
      write_error <= 1'b0;
    end else begin
      responded   <= responded + seq_t'(response);
      write_error <= response && m_ref_bresp[1];
      if (issue && !response) begin
        outstanding <= outstanding + 1'b1;
      end else if (response && !issue) begin
        outstanding <= outstanding - 1'b1;
      end
    end
  end

  // FRAME COMPLETION
  // Responses come in issue order, so every response before the head frame's
  // end count belongs to that frame.
  assign frame_done = frame_valid && (responded == frame_end) && !ctrl_all_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_error       <= 1'b0;
      write_frame_done  <= 1'b0;
      write_frame_error <= 1'b0;
    end else if (ctrl_all_abort) begin
      frame_error       <= 1'b0;
      write_frame_done  <= 1'b0;
      write_frame_error <= 1'b0;
    end else begin
      write_frame_done  <= frame_done;
      write_frame_error <= frame_done && frame_error;
      if (frame_done) begin
        frame_error <= response && m_ref_bresp[1];
      end else if (response && m_ref_bresp[1]) begin
        frame_error <= 1'b1;
      end
    end
  end

  assign write_idle = !beat_in_valid && (outstanding == '0) && !frame_open && !frame_valid &&
                      !word_valid && !burst_valid;

endmodule
