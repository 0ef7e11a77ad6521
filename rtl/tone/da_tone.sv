// Local zone gain and global tone curve from linear RGB to 12-bit display RGB, and the IR curve.
module da_tone
  import da_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic ctrl_all_abort,
    output logic tone_ctrl_idle,

    // SETTINGS
    input tone_cfg_t [1:0] regs_tone_cfg,
    input tone_lut_t [TABLE_BANKS-1:0] regs_tone_lut,
    input tone_lut_t [TABLE_BANKS-1:0] regs_tone_ir_lut,
    input frame_cfg_t [1:0] regs_all_frame,

    // BEATS
    input  logic       ccm_tone_valid,
    input  rgb_beat_t  ccm_tone_beat,
    output logic       tone_ccm_ready,
    output logic       tone_out_valid,
    output disp_beat_t tone_out_beat,
    input  logic       out_tone_ready,

    // STATISTICS
    output logic      tone_stats_valid,
    output rgb_beat_t tone_stats_beat,
    input  logic      stats_tone_ready,
    input  logic      stats_tone_gain_valid,
    input  zone_t     stats_tone_gain_zone,
    input  gain_t     stats_tone_gain,
    input  logic      stats_tone_built,
    input  logic      stats_tone_camera,

    output ecc_status_t tone_regs_buffer
);

  localparam int unsigned GAIN_STAGES = 7;  // take to zone gain
  localparam int unsigned APPLY_STAGES = 2;
  localparam int unsigned CURVE_STAGES = 6;
  localparam int unsigned LOCAL_STAGES = GAIN_STAGES + APPLY_STAGES;
  localparam int unsigned STAGES = LOCAL_STAGES + CURVE_STAGES;
  localparam int unsigned CHANNELS = 3;
  localparam int unsigned BUFFER_DEPTH = 32;
  localparam int unsigned IR_STAGES = CURVE_STAGES + 1;  // take to the 10-bit IR sample
  localparam int unsigned IR_ROUND_SHIFT = DISP_W - OUT_SAMPLE_W;
  localparam int unsigned IR_ROUND_HALF = 1 << (IR_ROUND_SHIFT - 1);

  typedef struct packed {
    mark_t       mark;
    stamp_t      stamp;
    logic        enable;
    table_bank_t bank;
    table_bank_t ir_bank;
    logic        ir_valid;
  } side_t;

  typedef struct packed {
    logic [1:0] width_code;
    logic [1:0] height_code;
    logic [3:0] last_x;
    logic [3:0] last_y;
  } grid_t;

  logic skid_valid;
  rgb_beat_t skid_beat;
  logic accept;
  logic take_sof;
  logic take_eol;
  logic buffer_room;
  logic buffer_idle;

  logic frame_enable;
  table_bank_t frame_bank;
  table_bank_t frame_ir_bank;
  logic beat_enable;
  table_bank_t beat_bank;
  table_bank_t beat_ir_bank;
  /* verilator lint_off UNUSEDSIGNAL */
  tone_cfg_t beat_tone;  // target, limits and AWB level belong to the statistics unit
  frame_cfg_t beat_frame;  // the CFA order plays no part here
  /* verilator lint_on UNUSEDSIGNAL */
  grid_t beat_grid;
  grid_t frame_grid;

  col_t column_q;
  col_t beat_column;
  row_t row_q;
  logic [3:0] row_first_q;
  logic [3:0] row_second_q;
  logic [7:0] row_fraction_q;
  logic [3:0] next_row_first;
  logic [3:0] next_row_second;
  logic [7:0] next_row_fraction;

  gain_t [ZONES-1:0] active_gain;
  gain_t [LANES-1:0][CHANNELS-1:0] zone_gain;
  /* verilator lint_off UNUSEDSIGNAL */
  logic gain_valid;  // in step with valid_q
  logic [LANES-1:0][CHANNELS-1:0] curve_valid;  // in step with valid_q
  logic ir_curve_valid;  // in step with valid_q
  /* verilator lint_on UNUSEDSIGNAL */

  logic [STAGES-1:0] valid_q;
  side_t [STAGES-1:0] side_q;
  rgb_lin_t [GAIN_STAGES-1:0][LANES-1:0] pixel_q;

  logic [LANES-1:0][CHANNELS-1:0][DISP_W-1:0] curve_value;
  disp_beat_t out_beat;

  lin_t ir_value_q;
  logic [DISP_W-1:0] ir_curve_value;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DISP_W:0] ir_sum;  // the bits below the rounding point drop
  /* verilator lint_on UNUSEDSIGNAL */
  logic [OUT_SAMPLE_W:0] ir_rounded;
  logic [OUT_SAMPLE_W-1:0] ir_display;
  ir_out_t ir_sample;
  ir_out_t [STAGES-1:IR_STAGES] ir_q;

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
  // A beat is taken only when the buffer can hold it and every beat ahead of it, and while
  // the statistics unit can watch it.
  assign accept = skid_valid && !ctrl_all_abort && buffer_room && stats_tone_ready;
  assign take_sof = accept && skid_beat.mark.sof;
  assign take_eol = accept && skid_beat.mark.eol;

  assign tone_stats_valid = accept;
  assign tone_stats_beat = skid_beat;

  // FRAME SETTINGS
  assign beat_enable = skid_beat.mark.sof ? regs_tone_cfg[skid_beat.stamp.ctx].enable : frame_enable;
  assign beat_bank = skid_beat.mark.sof ? table_bank(skid_beat.stamp, TBL_TONE) : frame_bank;
  assign beat_ir_bank = skid_beat.mark.sof ? table_bank(skid_beat.stamp, TBL_IR) : frame_ir_bank;

  assign beat_tone = regs_tone_cfg[skid_beat.stamp.ctx];
  assign beat_frame = regs_all_frame[skid_beat.stamp.ctx];

  always_comb begin
    zone_grid_t columns;
    zone_grid_t rows;
    columns = zone_grid(beat_frame.width, beat_tone.zone_width_code, zone_grid_t'(ZONES_X));
    rows = zone_grid(beat_frame.height, beat_tone.zone_height_code, zone_grid_t'(ZONES_Y));
    beat_grid.width_code = beat_tone.zone_width_code;
    beat_grid.height_code = beat_tone.zone_height_code;
    beat_grid.last_x = (columns == '0) ? 4'd0 : 4'(columns - 1'b1);
    beat_grid.last_y = (rows == '0) ? 4'd0 : 4'(rows - 1'b1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_enable  <= 1'b0;
      frame_bank    <= '0;
      frame_ir_bank <= '0;
      frame_grid    <= '0;
    end else if (take_sof) begin
      frame_enable  <= beat_enable;
      frame_bank    <= beat_bank;
      frame_ir_bank <= beat_ir_bank;
      frame_grid    <= beat_grid;
    end
  end

  // PIXEL POSITION
  // The start-of-frame beat never ends a row, because a frame is at least 64 pixels wide.
  assign beat_column = skid_beat.mark.sof ? '0 : column_q;

  da_tone_locate #(
      .POSITION_W(ROW_W + 1)
  ) u_row (
      .position   ({1'b0, row_q} + 1'b1),
      .zone_code  (frame_grid.height_code),
      .zone_last  (frame_grid.last_y),
      .zone_first (next_row_first),
      .zone_second(next_row_second),
      .fraction   (next_row_fraction)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_q       <= '0;
      row_q          <= '0;
      row_first_q    <= '0;
      row_second_q   <= '0;
      row_fraction_q <= '0;
    end else if (take_sof) begin
      column_q       <= col_t'(LANES);
      row_q          <= '0;
      row_first_q    <= '0;
      row_second_q   <= '0;
      row_fraction_q <= '0;
    end else if (take_eol) begin
      column_q       <= '0;
      row_q          <= row_q + 1'b1;
      row_first_q    <= next_row_first;
      row_second_q   <= next_row_second;
      row_fraction_q <= next_row_fraction;
    end else if (accept) begin
      column_q <= column_q + col_t'(LANES);
    end
  end

  // ZONE GAINS
  da_tone_grid u_grid (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctrl_all_abort       (ctrl_all_abort),
      .take_sof             (take_sof),
      .frame_camera         (skid_beat.stamp.camera),
      .frame_local          (beat_tone.local_enable),
      .frame_width          (beat_frame.width),
      .frame_height         (beat_frame.height),
      .zone_width_code      (beat_tone.zone_width_code),
      .zone_height_code     (beat_tone.zone_height_code),
      .stats_tone_gain_valid(stats_tone_gain_valid),
      .stats_tone_gain_zone (stats_tone_gain_zone),
      .stats_tone_gain      (stats_tone_gain),
      .stats_tone_built     (stats_tone_built),
      .stats_tone_camera    (stats_tone_camera),
      .active_gain          (active_gain)
  );

  // The first stage reads the frame registers and the active grid, which change at the edge
  // that moves the start-of-frame beat into it, so every beat sees its own frame's values.
  da_tone_interp #(
      .COPIES(CHANNELS)
  ) u_interp (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (ctrl_all_abort),
      .zone_width_code (frame_grid.width_code),
      .zone_height_code(frame_grid.height_code),
      .zone_last_x     (frame_grid.last_x),
      .active_gain     (active_gain),
      .in_valid        (accept),
      .in_column       (beat_column),
      .in_row_first    (skid_beat.mark.sof ? 4'd0 : row_first_q),
      .in_row_second   (skid_beat.mark.sof ? 4'd0 : row_second_q),
      .in_row_fraction (skid_beat.mark.sof ? 8'd0 : row_fraction_q),
      .out_valid       (gain_valid),
      .out_gain        (zone_gain)
  );

  // VALID CHAIN
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (ctrl_all_abort) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], accept};
    end
  end

  // MARKS AND SETTINGS ALONGSIDE
  always_ff @(posedge clk) begin
    if (accept) begin
      side_q[0] <= '{
          mark: skid_beat.mark,
          stamp: skid_beat.stamp,
          enable: beat_enable,
          bank: beat_bank,
          ir_bank: beat_ir_bank,
          ir_valid: skid_beat.ir.valid
      };
    end
    for (int unsigned stage = 1; stage < STAGES; stage++) begin
      if (valid_q[stage-1]) side_q[stage] <= side_q[stage-1];
    end
  end

  // PIXELS WAITING FOR THEIR GAIN
  always_ff @(posedge clk) begin
    if (accept) pixel_q[0] <= skid_beat.px;
    for (int unsigned stage = 1; stage < GAIN_STAGES; stage++) begin
      if (valid_q[stage-1]) pixel_q[stage] <= pixel_q[stage-1];
    end
  end

  // GAIN AND CURVE PER CHANNEL
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    lin_t [CHANNELS-1:0] channel_value;
    lin_t [CHANNELS-1:0] scaled_value;

    assign channel_value = {
      pixel_q[GAIN_STAGES-1][lane].r, pixel_q[GAIN_STAGES-1][lane].g, pixel_q[GAIN_STAGES-1][lane].b
    };

    for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
      da_tone_apply u_apply (
          .clk      (clk),
          .in_valid (valid_q[GAIN_STAGES-1]),
          .in_value (channel_value[channel]),
          .in_gain  (zone_gain[lane][channel]),
          .mid_valid(valid_q[GAIN_STAGES]),
          .out_value(scaled_value[channel])
      );

      da_tone_curve u_curve (
          .clk          (clk),
          .rst_n        (rst_n),
          .clear        (ctrl_all_abort),
          .in_valid     (valid_q[LOCAL_STAGES-1]),
          .in_value     (scaled_value[channel]),
          .in_enable    (side_q[LOCAL_STAGES-1].enable),
          .in_bank      (side_q[LOCAL_STAGES-1].bank),
          .regs_tone_lut(regs_tone_lut),
          .out_valid    (curve_valid[lane][channel]),
          .out_value    (curve_value[lane][channel])
      );
    end

    assign out_beat.px[lane] = {curve_value[lane][2], curve_value[lane][1], curve_value[lane][0]};
  end

  // IR CURVE
  // The IR sample takes no local gain, so its curve starts in the stage after the take and
  // the 10-bit sample waits for the pixels.
  always_ff @(posedge clk) begin
    if (accept) ir_value_q <= skid_beat.ir.value;
  end

  da_tone_curve u_ir_curve (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (ctrl_all_abort),
      .in_valid     (valid_q[0]),
      .in_value     (ir_value_q),
      .in_enable    (side_q[0].enable),
      .in_bank      (side_q[0].ir_bank),
      .regs_tone_lut(regs_tone_ir_lut),
      .out_valid    (ir_curve_valid),
      .out_value    (ir_curve_value)
  );

  assign ir_sum = {1'b0, ir_curve_value} + (DISP_W + 1)'(IR_ROUND_HALF);
  assign ir_rounded = ir_sum[DISP_W:IR_ROUND_SHIFT];
  assign ir_display = ir_rounded[OUT_SAMPLE_W] ? '1 : ir_rounded[OUT_SAMPLE_W-1:0];

  // A beat without an IR sample leaves with a zero value, so Bayer beats keep their bits.
  assign ir_sample.valid = side_q[IR_STAGES-1].ir_valid;
  assign ir_sample.value = side_q[IR_STAGES-1].ir_valid ? ir_display : '0;

  always_ff @(posedge clk) begin
    if (valid_q[IR_STAGES-1]) ir_q[IR_STAGES] <= ir_sample;
    for (int unsigned stage = IR_STAGES + 1; stage < STAGES; stage++) begin
      if (valid_q[stage-1]) ir_q[stage] <= ir_q[stage-1];
    end
  end

  assign out_beat.mark  = side_q[STAGES-1].mark;
  assign out_beat.stamp = side_q[STAGES-1].stamp;
  assign out_beat.ir    = ir_q[STAGES-1];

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
      .in_valid     (valid_q[STAGES-1]),
      .in_data      (out_beat),
      .out_valid    (tone_out_valid),
      .out_ready    (out_tone_ready),
      .out_data     (tone_out_beat),
      .corrected    (tone_regs_buffer.corrected),
      .uncorrectable(tone_regs_buffer.uncorrectable)
  );

  assign tone_ctrl_idle = !skid_valid && buffer_idle;

endmodule
