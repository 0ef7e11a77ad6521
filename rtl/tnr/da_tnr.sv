// Temporal denoiser: blends each pixel with the reference frame by a motion-dependent weight.
module da_tnr
  import da_pkg::*;
  import da_tnr_pkg::*;
#(
    parameter int unsigned BUFFER_DEPTH = 64
) (
    input  logic clk,
    input  logic rst_n,
    input  logic ctrl_all_abort,
    output logic tnr_ctrl_idle,

    // SETTINGS
    input frame_cfg_t [1:0] regs_all_frame,
    input tnr_cfg_t   [1:0] regs_tnr_cfg,
    input noise_lut_t [1:0] regs_tnr_noise,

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
    output store_events_t tnr_regs_store,
    output ref_events_t   tnr_regs_ref,
    output ecc_status_t   tnr_regs_buffer
);

  // WINDOW
  logic       win_valid;
  window_t    win_window;
  beat_info_t win_info;
  logic       px_room;
  logic       ref_room;
  logic       reserve;
  logic       window_idle;

  da_tnr_window u_window (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (ctrl_all_abort),
      .frame_cfg       (regs_all_frame),
      .in_valid        (merge_tnr_valid),
      .in_ready        (tnr_merge_ready),
      .in_beat         (merge_tnr_beat),
      .col_valid       (ref_tnr_valid),
      .col_ready       (tnr_ref_col_ready),
      .col_in          (ref_tnr_col),
      .out_room        (px_room && ref_room),
      .out_reserve     (reserve),
      .out_valid       (win_valid),
      .out_window      (win_window),
      .out_info        (win_info),
      .out_store_events(tnr_regs_store),
      .out_ref_events  (tnr_regs_ref),
      .idle            (window_idle)
  );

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
      .in_window  (win_window),
      .in_info    (win_info),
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

  assign tnr_regs_buffer.corrected = px_status.corrected || ref_part_status[0].corrected
                                     || ref_part_status[1].corrected;
  assign tnr_regs_buffer.uncorrectable = px_status.uncorrectable
                                         || ref_part_status[0].uncorrectable
                                         || ref_part_status[1].uncorrectable;

  assign tnr_ctrl_idle = window_idle && px_idle && (&ref_part_idle);

endmodule
