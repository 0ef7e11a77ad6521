// Temporal denoiser: blends each pixel with the reference frame by a motion-dependent weight.
module da_tnr
  import da_pkg::*;
  import da_window_pkg::*;
  import da_tnr_pkg::*;
#(
    parameter int unsigned BUFFER_DEPTH = 40
) (
    input  logic clk,
    input  logic rst_n,
    input  logic ctrl_all_abort,
    output logic tnr_ctrl_idle,

    // SETTINGS
    input frame_cfg_t [            1:0] regs_all_frame,
    input tnr_cfg_t   [            1:0] regs_tnr_cfg,
    input noise_lut_t [TABLE_BANKS-1:0] regs_tnr_noise,

    // CURRENT FRAME IN, FILTERED FRAME OUT
    input  logic      merge_tnr_valid,
    input  hdr_beat_t merge_tnr_beat,
    output logic      tnr_merge_ready,
    output logic      tnr_sdn_valid,
    output hdr_beat_t tnr_sdn_beat,
    input  logic      sdn_tnr_ready,

    // REFERENCE COLUMNS IN, REFERENCE WORDS OUT
    input  logic      ref_tnr_valid,
    input  ref_col_t  ref_tnr_col,
    output logic      tnr_ref_col_ready,
    output logic      tnr_ref_valid,
    output ref_beat_t tnr_ref_beat,
    input  logic      ref_tnr_ready,

    // EVENTS
    output store_events_t  tnr_regs_store,
    output ref_events_t    tnr_regs_ref,
    output buffer_events_t tnr_regs_buffer
);

  localparam int unsigned CREDIT_LOOP = LINE_STORE_LAT + BLEND_LAT + 5;  // issue to credit return

  if (BUFFER_DEPTH < CREDIT_LOOP) begin : gen_shallow_buffer
    $error(
        "da_tnr: output buffers of %0d beats under a credit loop of %0d cycles",
        BUFFER_DEPTH,
        CREDIT_LOOP
    );
  end

  // WINDOW
  logic                                    win_valid;
  tap_t         [TAP_ROWS-1:0][TAP_ROWS:0] win_tap;
  ref_decoded_t [TAP_ROWS-1:0][TAP_ROWS:0] win_ref;
  /* verilator lint_off UNUSEDSIGNAL */  // row parity and the column mark are not needed here
  win_info_t                               win_info;
  ref_col_t                                col_early;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    col_early_valid;
  ref_decoded_t [TAP_ROWS-1:0][ LANES-1:0] col_decoded;
  logic                                    px_room;
  logic                                    ref_room;
  logic                                    reserve;
  logic                                    window_idle;

  da_window #(
      .ROWS       (TAP_ROWS),
      .COLUMN     (1'b1),
      .COLUMN_W   ($bits(ref_col_t)),
      .COLUMN_LEAD(REF_DECODE_LAT),
      .PAYLOAD_W  ($bits(ref_decoded_t))
  ) u_window (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (ctrl_all_abort),
      .frame_cfg      (regs_all_frame),
      .in_valid       (merge_tnr_valid),
      .in_ready       (tnr_merge_ready),
      .in_beat        (merge_tnr_beat),
      .col_valid      (ref_tnr_valid),
      .col_ready      (tnr_ref_col_ready),
      .col_in         (ref_tnr_col),
      .col_early_valid(col_early_valid),
      .col_early      (col_early),
      .col_decoded    (col_decoded),
      .out_room       (px_room && ref_room),
      .out_reserve    (reserve),
      .out_valid      (win_valid),
      .out_tap        (win_tap),
      .out_payload    (win_ref),
      .out_info       (win_info),
      .out_events     (tnr_regs_store),
      .idle           (window_idle)
  );

  // REFERENCE WORDS
  // Each column is decoded once, on its way into the window. The decoder's correction ends at a
  // register, and the flags and event counts are formed from the registered word beside the
  // sample decoder's lookup.
  hdr_t        [TAP_ROWS-1:0][LANES-1:0]             word_sample;
  logic        [TAP_ROWS-1:0][LANES-1:0][HIST_W-1:0] word_history;
  ref_status_t [TAP_ROWS-1:0][LANES-1:0]             word_status;

  for (genvar row = 0; row < TAP_ROWS; row++) begin : g_word_row
    for (genvar lane = 0; lane < LANES; lane++) begin : g_word_lane
      da_ref_dec u_ref_dec (
          .word   (col_early.word[row][lane]),
          .sample (word_sample[row][lane]),
          .history(word_history[row][lane]),
          .status (word_status[row][lane])
      );
    end
  end

  // DECODED WORDS
  logic                                              check_valid;
  hdr_t        [TAP_ROWS-1:0][LANES-1:0]             check_sample;
  logic        [TAP_ROWS-1:0][LANES-1:0][HIST_W-1:0] check_history;
  ref_status_t [TAP_ROWS-1:0][LANES-1:0]             check_status;
  logic        [TAP_ROWS-1:0][LANES-1:0]             check_usable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
    end else if (ctrl_all_abort) begin
      check_valid <= 1'b0;
    end else begin
      check_valid <= col_early_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (col_early_valid) begin
      check_sample  <= word_sample;
      check_history <= word_history;
      check_status  <= word_status;
      check_usable  <= col_early.usable;
    end
  end

  // WORD FLAGS
  typedef struct packed {
    logic              good;
    logic              trusted;
    logic              saturated;
    logic [HIST_W-1:0] history;
  } word_flags_t;

  word_flags_t [TAP_ROWS-1:0][LANES-1:0] check_flags;

  always_comb begin
    for (int unsigned row = 0; row < TAP_ROWS; row++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        logic trusted;
        trusted = check_usable[row][lane] && !check_status[row][lane].broken
                  && !check_status[row][lane].flagged;
        check_flags[row][lane] = '{
            good: trusted && check_sample[row][lane].cls != CLS_INVALID,
            trusted: trusted,
            saturated: check_sample[row][lane].cls == CLS_SATURATED,
            history: check_history[row][lane]
        };
      end
    end
  end

  // REFERENCE EVENTS
  // Each reference word is counted once, as the centre tap of its own pixel. A beat that takes no
  // column carries one that is not usable.
  event_count_t check_corrected;
  event_count_t check_flagged;

  always_comb begin
    check_corrected = '0;
    check_flagged   = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (check_usable[1][lane]) begin
        if (!check_flags[1][lane].trusted) begin
          check_flagged += 1'b1;
        end else if (check_status[1][lane].corrected) begin
          check_corrected += 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tnr_regs_ref <= '0;
    end else if (ctrl_all_abort || !check_valid) begin
      tnr_regs_ref <= '0;
    end else begin
      tnr_regs_ref.corrected <= check_corrected;
      tnr_regs_ref.flagged   <= check_flagged;
    end
  end

  // Every stage holding a column moves, so a column leaves the decoders after a fixed number of
  // cycles whatever the gaps.
  /* verilator lint_off UNUSEDSIGNAL */  // the last stage feeds the window, which keeps its own valid
  logic        [SAMPLE_DEC_LAT:0]                          flags_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  word_flags_t [SAMPLE_DEC_LAT:0][TAP_ROWS-1:0][LANES-1:0] flags_pipe;
  logic                                                    decode_advance;

  assign flags_valid[0] = check_valid;
  assign flags_pipe[0]  = check_flags;
  assign decode_advance = |flags_valid[SAMPLE_DEC_LAT-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_valid[SAMPLE_DEC_LAT:1] <= '0;
    end else if (ctrl_all_abort) begin
      flags_valid[SAMPLE_DEC_LAT:1] <= '0;
    end else begin
      flags_valid[SAMPLE_DEC_LAT:1] <= flags_valid[SAMPLE_DEC_LAT-1:0];
    end
  end

  for (genvar stage = 1; stage <= SAMPLE_DEC_LAT; stage++) begin : g_flags
    always_ff @(posedge clk) begin
      if (flags_valid[stage-1]) flags_pipe[stage] <= flags_pipe[stage-1];
    end
  end

  for (genvar row = 0; row < TAP_ROWS; row++) begin : g_dec_row
    for (genvar lane = 0; lane < LANES; lane++) begin : g_dec_lane
      word_flags_t flags;

      assign flags = flags_pipe[SAMPLE_DEC_LAT][row][lane];

      da_sample_dec u_dec (
          .clk      (clk),
          .advance  (decode_advance),
          .in_sample(check_sample[row][lane]),
          .out_wide (col_decoded[row][lane].wide),
          .out_lin  (col_decoded[row][lane].lin)
      );

      assign col_decoded[row][lane].good      = flags.good;
      assign col_decoded[row][lane].trusted   = flags.trusted;
      assign col_decoded[row][lane].saturated = flags.saturated;
      assign col_decoded[row][lane].history   = flags.history;
    end
  end

  // TAPS OF EACH PIXEL
  // Window column j holds pixel x - 1 + j for x the pixel of lane 0.
  window_t    blend_window;
  beat_info_t blend_in_info;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned row = 0; row < TAP_ROWS; row++) begin
        for (int unsigned dx = 0; dx < TAP_COLS; dx++) begin
          blend_window[lane].cur[row][dx].lin      = win_tap[row][lane+dx].lin;
          blend_window[lane].cur[row][dx].invalid  = win_tap[row][lane+dx].cls == CLS_INVALID;
          blend_window[lane].ref_tap[row][dx].lin  = win_ref[row][lane+dx].lin;
          blend_window[lane].ref_tap[row][dx].good = win_ref[row][lane+dx].good;
        end
      end
      blend_window[lane].cur_centre.cls       = win_tap[1][lane+1].cls;
      blend_window[lane].cur_centre.wide      = win_tap[1][lane+1].wide;
      blend_window[lane].ref_centre.wide      = win_ref[1][lane+1].wide;
      blend_window[lane].ref_centre.saturated = win_ref[1][lane+1].saturated;
      blend_window[lane].ref_centre.trusted   = win_ref[1][lane+1].trusted;
      blend_window[lane].ref_centre.history   = win_ref[1][lane+1].history;
    end
    blend_in_info.mark  = win_info.mark;
    blend_in_info.stamp = win_info.stamp;
  end

  // BLEND
  logic                               blend_valid;
  beat_info_t                         blend_info;
  hdr_t       [LANES-1:0]             blend_px;
  logic       [LANES-1:0][HIST_W-1:0] blend_history;

  da_tnr_blend u_blend (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (ctrl_all_abort),
      .cfg        (regs_tnr_cfg),
      .noise      (regs_tnr_noise),
      .in_valid   (win_valid),
      .in_window  (blend_window),
      .in_info    (blend_in_info),
      .out_valid  (blend_valid),
      .out_info   (blend_info),
      .out_px     (blend_px),
      .out_history(blend_history)
  );

  // NEW REFERENCE WORDS
  hdr_beat_t px_beat;
  ref_beat_t ref_beat;

  assign px_beat.mark   = blend_info.mark;
  assign px_beat.stamp  = blend_info.stamp;
  assign px_beat.px     = blend_px;
  assign ref_beat.mark  = blend_info.mark;
  assign ref_beat.stamp = blend_info.stamp;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_ref_enc
    da_ref_enc u_ref_enc (
        .sample (blend_px[lane]),
        .history(blend_history[lane]),
        .word   (ref_beat.word[lane])
    );
  end

  // OUTPUT BUFFERS
  // The reference beat is split over two buffers that move in lockstep, because one buffer of the
  // whole beat would hold more than synthesis builds as one memory.
  typedef struct packed {
    mark_t     mark;
    stamp_t    stamp;
    ref_word_t word;
  } ref_head_t;

  logic              px_idle;
  ecc_status_t       px_status;
  ref_head_t         ref_head_in;
  ref_head_t         ref_head_out;
  ref_word_t         ref_tail_out;
  logic        [1:0] ref_part_idle;
  logic        [1:0] ref_part_room;
  logic        [1:0] ref_part_valid;
  logic        [1:0] ref_part_ready;
  ecc_status_t [1:0] ref_part_status;

  assign ref_room = &ref_part_room;
  assign ref_head_in = '{mark: ref_beat.mark, stamp: ref_beat.stamp, word: ref_beat.word[0]};

  da_elastic #(
      .WIDTH($bits(hdr_beat_t)),
      .DEPTH(BUFFER_DEPTH)
  ) u_px_buffer (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (ctrl_all_abort),
      .reserve      (reserve),
      .room         (px_room),
      .idle         (px_idle),
      .in_valid     (blend_valid),
      .in_data      (px_beat),
      .out_valid    (tnr_sdn_valid),
      .out_ready    (sdn_tnr_ready),
      .out_data     (tnr_sdn_beat),
      .corrected    (px_status.corrected),
      .uncorrectable(px_status.uncorrectable)
  );

  da_elastic #(
      .WIDTH($bits(ref_head_t)),
      .DEPTH(BUFFER_DEPTH)
  ) u_ref_head_buffer (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (ctrl_all_abort),
      .reserve      (reserve),
      .room         (ref_part_room[0]),
      .idle         (ref_part_idle[0]),
      .in_valid     (blend_valid),
      .in_data      (ref_head_in),
      .out_valid    (ref_part_valid[0]),
      .out_ready    (ref_part_ready[0]),
      .out_data     (ref_head_out),
      .corrected    (ref_part_status[0].corrected),
      .uncorrectable(ref_part_status[0].uncorrectable)
  );

  da_elastic #(
      .WIDTH(REF_W),
      .DEPTH(BUFFER_DEPTH)
  ) u_ref_tail_buffer (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (ctrl_all_abort),
      .reserve      (reserve),
      .room         (ref_part_room[1]),
      .idle         (ref_part_idle[1]),
      .in_valid     (blend_valid),
      .in_data      (ref_beat.word[1]),
      .out_valid    (ref_part_valid[1]),
      .out_ready    (ref_part_ready[1]),
      .out_data     (ref_tail_out),
      .corrected    (ref_part_status[1].corrected),
      .uncorrectable(ref_part_status[1].uncorrectable)
  );

  assign tnr_ref_valid = &ref_part_valid;
  assign ref_part_ready[0] = ref_tnr_ready && ref_part_valid[1];
  assign ref_part_ready[1] = ref_tnr_ready && ref_part_valid[0];

  assign tnr_ref_beat.mark = ref_head_out.mark;
  assign tnr_ref_beat.stamp = ref_head_out.stamp;
  assign tnr_ref_beat.word[0] = ref_head_out.word;
  assign tnr_ref_beat.word[1] = ref_tail_out;

  // The pixel beat and the reference beat count one each, and the two halves of a reference beat
  // count as that one beat.
  assign tnr_regs_buffer.corrected = event_count_t'(px_status.corrected)
      + event_count_t'(ref_part_status[0].corrected || ref_part_status[1].corrected);
  assign tnr_regs_buffer.uncorrectable = px_status.uncorrectable
                                         || ref_part_status[0].uncorrectable
                                         || ref_part_status[1].uncorrectable;

  assign tnr_ctrl_idle = window_idle && px_idle && (&ref_part_idle);

endmodule
