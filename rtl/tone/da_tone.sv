// Global tone curve from linear RGB to 12-bit display RGB.
module da_tone
  import da_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic ctrl_all_abort,
    output logic tone_ctrl_idle,

    // SETTINGS
    input tone_cfg_t [1:0] regs_tone_cfg,
    input tone_lut_t [1:0] regs_tone_lut,

    // BEATS
    input  logic       ccm_tone_valid,
    input  rgb_beat_t  ccm_tone_beat,
    output logic       tone_ccm_ready,
    output logic       tone_out_valid,
    output disp_beat_t tone_out_beat,
    input  logic       out_tone_ready,

    output ecc_status_t tone_regs_buffer
);

  localparam int unsigned CURVE_STAGES = 6;
  localparam int unsigned CHANNELS = 3;
  localparam int unsigned BUFFER_DEPTH = 16;

  typedef struct packed {
    mark_t  mark;
    stamp_t stamp;
  } side_t;

  logic skid_valid;
  rgb_beat_t skid_beat;
  logic accept;
  logic buffer_room;
  logic buffer_idle;

  logic frame_enable;
  logic frame_bank;
  logic beat_enable;
  logic beat_bank;

  logic valid_s1;
  rgb_beat_t beat_s1;
  logic enable_s1;
  logic bank_s1;
  side_t [CURVE_STAGES-1:0] side_q;
  logic [CURVE_STAGES-1:0] side_valid_q;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0][CHANNELS-1:0] curve_valid;  // in step with side_valid_q
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LANES-1:0][CHANNELS-1:0][DISP_W-1:0] curve_value;
  disp_beat_t out_beat;

  // INPUT SKID
  da_skid #(
      .WIDTH($bits(rgb_beat_t))
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctrl_all_abort),
      .in_valid (ccm_tone_valid),
      .in_ready (tone_ccm_ready),
      .in_data  (ccm_tone_beat),
      .out_valid(skid_valid),
      .out_ready(accept),
      .out_data (skid_beat)
  );

  // CREDITS
  // A beat is taken only when the buffer can hold it and every beat ahead of it.
  assign accept = skid_valid && !ctrl_all_abort && buffer_room;

  // FRAME SETTINGS
  assign beat_enable = skid_beat.mark.sof ? regs_tone_cfg[skid_beat.stamp.ctx].enable : frame_enable;
  assign beat_bank = skid_beat.mark.sof ? skid_beat.stamp.bank[TBL_TONE] : frame_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_enable <= 1'b0;
      frame_bank   <= 1'b0;
    end else if (accept && skid_beat.mark.sof) begin
      frame_enable <= beat_enable;
      frame_bank   <= beat_bank;
    end
  end

  // INPUT STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      beat_s1   <= skid_beat;
      enable_s1 <= beat_enable;
      bank_s1   <= beat_bank;
    end
  end

  // CURVES
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    lin_t [CHANNELS-1:0] channel_value;

    assign channel_value = {beat_s1.px[lane].r, beat_s1.px[lane].g, beat_s1.px[lane].b};

    for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
      da_tone_curve u_curve (
          .clk          (clk),
          .rst_n        (rst_n),
          .clear        (ctrl_all_abort),
          .in_valid     (valid_s1),
          .in_value     (channel_value[channel]),
          .in_enable    (enable_s1),
          .in_bank      (bank_s1),
          .regs_tone_lut(regs_tone_lut),
          .out_valid    (curve_valid[lane][channel]),
          .out_value    (curve_value[lane][channel])
      );
    end

    assign out_beat.px[lane] = {curve_value[lane][2], curve_value[lane][1], curve_value[lane][0]};
  end

  // MARKS ALONGSIDE THE CURVES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_valid_q <= '0;
    end else if (ctrl_all_abort) begin
      side_valid_q <= '0;
    end else begin
      side_valid_q <= {side_valid_q[CURVE_STAGES-2:0], valid_s1};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) side_q[0] <= '{mark: beat_s1.mark, stamp: beat_s1.stamp};
    for (int unsigned stage = 1; stage < CURVE_STAGES; stage++) begin
      if (side_valid_q[stage-1]) side_q[stage] <= side_q[stage-1];
    end
  end

  assign out_beat.mark  = side_q[CURVE_STAGES-1].mark;
  assign out_beat.stamp = side_q[CURVE_STAGES-1].stamp;

  // OUTPUT BUFFER
  da_elastic #(
      .WIDTH($bits(disp_beat_t)),
      .DEPTH(BUFFER_DEPTH)
  ) u_buffer (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (ctrl_all_abort),
      .reserve      (accept),
      .room         (buffer_room),
      .idle         (buffer_idle),
      .in_valid     (side_valid_q[CURVE_STAGES-1]),
      .in_data      (out_beat),
      .out_valid    (tone_out_valid),
      .out_ready    (out_tone_ready),
      .out_data     (tone_out_beat),
      .corrected    (tone_regs_buffer.corrected),
      .uncorrectable(tone_regs_buffer.uncorrectable)
  );

  assign tone_ctrl_idle = !skid_valid && buffer_idle;

endmodule
