// HDR merge: ratio normalization, saturation-aware weights, ghost fallback.
module da_merge
  import da_pkg::*;
  import da_fe_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic ctrl_all_abort,
    output logic merge_ctrl_idle,

    input frame_cfg_t [1:0] regs_all_frame,
    input merge_cfg_t [1:0] regs_merge_cfg,
    input ghost_lut_t [TABLE_BANKS-1:0] regs_merge_ghost,

    // BEATS
    input  logic      fe_merge_valid,
    input  fe_beat_t  fe_merge_beat,
    output logic      merge_fe_ready,
    output logic      merge_tnr_valid,
    output hdr_beat_t merge_tnr_beat,
    input  logic      tnr_merge_ready,

    output event_count_t merge_regs_ghost,
    output ecc_status_t  merge_regs_buffer
);

  localparam int unsigned OUT_STAGE = 17 + SAMPLE_ENC_LAT;  // stage of the lane's sample register
  localparam int unsigned GHOST_STAGE = 12;
  localparam int unsigned BUFFER_DEPTH = 32;  // covers the 24 stages in flight at full rate

  typedef struct packed {
    mark_t  mark;
    stamp_t stamp;
  } beat_info_t;

  logic take_beat;
  logic frame_ctx;
  logic frame_four;
  table_bank_t frame_bank;
  logic beat_ctx;
  logic beat_four;
  table_bank_t sof_bank;
  table_bank_t beat_bank;
  logic buffer_room;
  logic buffer_idle;

  logic valid_m1;
  fe_beat_t beat_m1;
  logic ctx_m1;
  logic four_m1;
  table_bank_t bank_m1;
  merge_cfg_t [LANES-1:0] cfg_m1;  // settings of the beat's context, one copy per lane
  logic [OUT_STAGE:2] info_valid;
  beat_info_t info[OUT_STAGE:2];
  logic [LANES-1:0] lane_ghost;
  hdr_t [LANES-1:0] lane_sample;
  hdr_beat_t beat_out;

  // ACCEPTANCE
  assign merge_fe_ready = !ctrl_all_abort && buffer_room;
  assign take_beat = fe_merge_valid && merge_fe_ready;

  // The frame's context, exposure count and ghost bank come from its sof beat.
  assign beat_ctx = fe_merge_beat.mark.sof ? fe_merge_beat.stamp.ctx : frame_ctx;
  assign beat_four = fe_merge_beat.mark.sof ? regs_all_frame[fe_merge_beat.stamp.ctx].four_exposures :
      frame_four;
  assign sof_bank = table_bank(fe_merge_beat.stamp, TBL_GHOST);
  assign beat_bank = fe_merge_beat.mark.sof ? sof_bank : frame_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_ctx  <= 1'b0;
      frame_four <= 1'b0;
      frame_bank <= '0;
      valid_m1   <= 1'b0;
    end else if (ctrl_all_abort) begin
      valid_m1 <= 1'b0;
    end else begin
      if (take_beat) begin
        frame_ctx  <= beat_ctx;
        frame_four <= beat_four;
        frame_bank <= beat_bank;
      end
      valid_m1 <= take_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (take_beat) begin
      beat_m1 <= fe_merge_beat;
      ctx_m1  <= beat_ctx;
      four_m1 <= beat_four;
      bank_m1 <= beat_bank;
      // One copy per lane halves the fanout of the ratio bits into the multipliers.
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        cfg_m1[lane] <= regs_merge_cfg[beat_ctx];
      end
    end
  end

  // LANES
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    fe_px_t [EXPOSURES-1:0] lane_px;

    for (genvar exposure = 0; exposure < EXPOSURES; exposure++) begin : g_exposure
      assign lane_px[exposure] = beat_m1.px[exposure][lane];
    end

    da_merge_lane u_lane (
        .clk             (clk),
        .rst_n           (rst_n),
        .ctrl_all_abort  (ctrl_all_abort),
        .regs_merge_cfg  (regs_merge_cfg),
        .regs_merge_ghost(regs_merge_ghost),
        .lane_valid_m1   (valid_m1),
        .lane_px_m1      (lane_px),
        .lane_ctx_m1     (ctx_m1),
        .lane_four_m1    (four_m1),
        .lane_cfg_m1     (cfg_m1[lane]),
        .lane_bank_m1    (bank_m1),
        .lane_ghost_m12  (lane_ghost[lane]),
        .lane_sample_m23 (lane_sample[lane])
    );
  end

  // MARKS AND STAMP BESIDE THE LANES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_valid <= '0;
    end else if (ctrl_all_abort) begin
      info_valid <= '0;
    end else begin
      info_valid <= {info_valid[OUT_STAGE-1:2], valid_m1};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_m1) begin
      info[2].mark  <= beat_m1.mark;
      info[2].stamp <= beat_m1.stamp;
    end
    for (int unsigned stage = 3; stage <= OUT_STAGE; stage++) begin
      if (info_valid[stage-1]) info[stage] <= info[stage-1];
    end
  end

  assign beat_out.mark = info[OUT_STAGE].mark;
  assign beat_out.stamp = info[OUT_STAGE].stamp;
  assign beat_out.px = lane_sample;

  // GHOST EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_regs_ghost <= '0;
    end else begin
      merge_regs_ghost <= (info_valid[GHOST_STAGE] && !ctrl_all_abort) ?
          event_count_t'(lane_ghost[0]) + event_count_t'(lane_ghost[1]) : '0;
    end
  end

  // OUTPUT
  da_elastic #(
      .WIDTH($bits(hdr_beat_t)),
      .DEPTH(BUFFER_DEPTH)
  ) u_buffer (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (ctrl_all_abort),
      .reserve      (take_beat),
      .room         (buffer_room),
      .idle         (buffer_idle),
      .in_valid     (info_valid[OUT_STAGE]),
      .in_data      (beat_out),
      .out_valid    (merge_tnr_valid),
      .out_ready    (tnr_merge_ready),
      .out_data     (merge_tnr_beat),
      .corrected    (merge_regs_buffer.corrected),
      .uncorrectable(merge_regs_buffer.uncorrectable)
  );

  assign merge_ctrl_idle = buffer_idle;

endmodule
