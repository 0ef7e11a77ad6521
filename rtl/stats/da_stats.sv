// Luminance histogram, zone sums and zone gains of every frame, with result banks for software.
module da_stats
  import da_pkg::*;
  import da_stats_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic ctrl_all_abort,
    output logic stats_ctrl_idle,

    // SETTINGS
    input frame_cfg_t [1:0] regs_all_frame,
    input tone_cfg_t  [1:0] regs_tone_cfg,

    // BEATS FROM THE TONE UNIT
    input  logic      tone_stats_valid,
    input  rgb_beat_t tone_stats_beat,
    output logic      stats_tone_ready,

    // ZONE GAINS
    output logic  stats_tone_gain_valid,
    output zone_t stats_tone_gain_zone,
    output gain_t stats_tone_gain,
    output logic  stats_tone_built,
    output logic  stats_tone_camera,

    // FRAME EVENTS
    output logic stats_ctrl_frame_done,
    input  logic ctrl_stats_frame_done,

    // WINDOWS
    input  table_req_t     regs_stats_req,
    output result_rsp_t    stats_regs_rsp,
    output buffer_events_t stats_regs_buffer
);

  typedef enum logic [2:0] {
    ST_RUN,    // taking beats
    ST_DRAIN,  // last beat of a zone row on its way to the sums
    ST_ISSUE,  // zone sums into the gain pipeline
    ST_BUILD,  // gains and records on their way to the live RAM
    ST_WAIT,   // frame stored in the live RAM, an earlier frame not yet done
    ST_COPY    // live results into the hidden bank
  } state_e;

  state_e    state_q;
  state_e    state_d;

  // INPUT
  logic      take;
  logic      sof_in;
  logic      eol_in;
  logic      eof_in;
  beat_idx_t column_in;
  row_t      row_in;
  logic      row_last_in;
  logic      flush_in;
  beat_idx_t column_next_q;
  row_t      row_next_q;
  logic      row_last_q;  // row ends its zone row
  logic      in_frame_q;

  assign take = tone_stats_valid && stats_tone_ready && !ctrl_all_abort;
  assign sof_in = tone_stats_beat.mark.sof;
  assign eol_in = tone_stats_beat.mark.eol;
  assign eof_in = tone_stats_beat.mark.eof;
  assign column_in = sof_in ? '0 : column_next_q;
  assign row_in = sof_in ? '0 : row_next_q;
  assign row_last_in = !sof_in && row_last_q;
  assign flush_in = eof_in || (eol_in && row_last_in);

  // FRAME SETTINGS
  stats_cfg_t frame_cfg;
  grid_t      zones_x_q;
  grid_t      zones_y_q;
  logic       frame_ctx;
  logic       frame_camera_q;
  logic       settings_taken_q;

  assign frame_ctx = tone_stats_beat.stamp.ctx;

  always_ff @(posedge clk) begin
    if (take && sof_in) begin
      frame_cfg.width_code <= regs_tone_cfg[frame_ctx].zone_width_code;
      frame_cfg.height_code <= regs_tone_cfg[frame_ctx].zone_height_code;
      frame_cfg.awb_level <= regs_tone_cfg[frame_ctx].awb_level;
      frame_cfg.target <= regs_tone_cfg[frame_ctx].target;
      frame_cfg.gain_min <= regs_tone_cfg[frame_ctx].gain_min;
      frame_cfg.gain_max <= regs_tone_cfg[frame_ctx].gain_max;
      frame_cfg.width <= regs_all_frame[frame_ctx].width;
      frame_cfg.height <= regs_all_frame[frame_ctx].height;
    end
  end

  // Zone counts follow the settings a cycle later, long before the first zone row ends.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settings_taken_q <= 1'b0;
      frame_camera_q   <= 1'b0;
    end else begin
      settings_taken_q <= take && sof_in;
      if (take && sof_in) frame_camera_q <= tone_stats_beat.stamp.camera;
    end
  end

  always_ff @(posedge clk) begin
    if (settings_taken_q) begin
      zones_x_q <= zone_grid(frame_cfg.width, frame_cfg.width_code, zone_grid_t'(ZONES_X));
      zones_y_q <= zone_grid(frame_cfg.height, frame_cfg.height_code, zone_grid_t'(ZONES_Y));
    end
  end

  // POSITION
  function automatic logic ends_zone_row(input row_t row, input int unsigned shift);
    row_t mask;
    mask = row_t'((1 << shift) - 1);
    return ((row & mask) == mask) && ((row >> shift) < row_t'(ZONES_Y - 1));
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_next_q <= '0;
      row_next_q <= '0;
      row_last_q <= 1'b0;
      in_frame_q <= 1'b0;
    end else if (ctrl_all_abort) begin
      column_next_q <= '0;
      row_next_q <= '0;
      row_last_q <= 1'b0;
      in_frame_q <= 1'b0;
    end else if (take) begin
      if (eol_in) begin
        column_next_q <= '0;
        row_next_q <= row_in + 1'b1;
        row_last_q <= ends_zone_row(row_in + 1'b1, ZONE_LOG_MIN + 32'(frame_cfg.height_code));
      end else begin
        column_next_q <= column_in + 1'b1;
        row_next_q <= row_in;
        row_last_q <= row_last_in;
      end
      in_frame_q <= !eof_in;
    end
  end

  // STAGE 1
  logic                  valid_s1;
  rgb_lin_t  [LANES-1:0] px_s1;
  beat_idx_t             column_s1;
  row_t                  row_s1;
  logic                  flush_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      px_s1 <= tone_stats_beat.px;
      column_s1 <= column_in;
      row_s1 <= row_in;
      flush_s1 <= flush_in;
    end
  end

  // PIXELS
  logic                   valid_s3;
  bin_t       [LANES-1:0] bin_s3;
  beat_sums_t             sums_s3;
  zone_axis_t             zone_x_s3;
  zone_axis_t             zone_y_s3;
  logic                   flush_s3;
  logic                   pixel_busy;
  logic                   pipe_busy;

  da_stats_pixel u_pixel (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctrl_all_abort       (ctrl_all_abort),
      .frame_width_code     (frame_cfg.width_code),
      .frame_height_code    (frame_cfg.height_code),
      .frame_awb_level      (frame_cfg.awb_level),
      .input_pixel_valid_s1 (valid_s1),
      .input_pixel_px_s1    (px_s1),
      .input_pixel_column_s1(column_s1),
      .input_pixel_row_s1   (row_s1),
      .input_pixel_flush_s1 (flush_s1),
      .pixel_valid_s3       (valid_s3),
      .pixel_bin_s3         (bin_s3),
      .pixel_sums_s3        (sums_s3),
      .pixel_zone_x_s3      (zone_x_s3),
      .pixel_zone_y_s3      (zone_y_s3),
      .pixel_flush_s3       (flush_s3),
      .pixel_ctrl_busy      (pixel_busy)
  );

  assign pipe_busy = valid_s1 || pixel_busy;

  // HISTOGRAM
  logic                    hist_clear;
  logic                    copy_hist_read_c0;
  bin_t                    copy_hist_index_c0;
  logic [HIST_COUNT_W-1:0] hist_copy_count_c1;
  logic                    copy_done;

  assign hist_clear = ctrl_all_abort || copy_done;

  da_stats_hist u_hist (
      .clk                (clk),
      .rst_n              (rst_n),
      .pixel_hist_valid_s3(valid_s3),
      .pixel_hist_bin_s3  (bin_s3),
      .ctrl_hist_clear    (hist_clear),
      .copy_hist_read_c0  (copy_hist_read_c0),
      .copy_hist_index_c0 (copy_hist_index_c0),
      .hist_copy_count_c1 (hist_copy_count_c1)
  );

  // ZONE ROW
  logic                           row_stored;
  logic                           row_clear;
  zone_axis_t                     issue_x_q;
  zone_axis_t                     flush_y_q;
  logic                           flush_eof_q;
  logic       [  STATS_SUM_W-1:0] row_issue_ysum;
  logic       [STATS_COUNT_W-1:0] row_issue_pixels;
  zone_axis_t                     write_row_zone_x;
  zone_sums_t                     row_write_sums;

  assign row_clear = ctrl_all_abort || row_stored;

  da_stats_zone_row u_zone_row (
      .clk                (clk),
      .rst_n              (rst_n),
      .pixel_row_valid_s3 (valid_s3),
      .pixel_row_sums_s3  (sums_s3),
      .pixel_row_zone_x_s3(zone_x_s3),
      .ctrl_row_clear     (row_clear),
      .issue_row_zone_x   (issue_x_q),
      .row_issue_ysum     (row_issue_ysum),
      .row_issue_pixels   (row_issue_pixels),
      .write_row_zone_x   (write_row_zone_x),
      .row_write_sums     (row_write_sums)
  );

  // GAIN BUILD
  logic  issue_valid;
  logic  gain_valid_g8;
  zone_t gain_zone_g8;
  logic  gain_in_grid_g8;
  logic  gain_last_g8;
  gain_t gain_g8;

  assign issue_valid = state_q == ST_ISSUE;

  da_stats_gain u_gain (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctrl_all_abort       (ctrl_all_abort),
      .frame_target         (frame_cfg.target),
      .frame_gain_min       (frame_cfg.gain_min),
      .frame_gain_max       (frame_cfg.gain_max),
      .issue_gain_valid     (issue_valid),
      .issue_gain_zone      ({flush_y_q, issue_x_q}),
      .issue_gain_in_grid   (GRID_W'(issue_x_q) < zones_x_q),
      .issue_gain_last      (issue_x_q == zone_axis_t'(ZONES_X - 1)),
      .issue_gain_ysum      (row_issue_ysum),
      .issue_gain_pixels    (row_issue_pixels),
      .gain_write_valid_g8  (gain_valid_g8),
      .gain_write_zone_g8   (gain_zone_g8),
      .gain_write_in_grid_g8(gain_in_grid_g8),
      .gain_write_last_g8   (gain_last_g8),
      .gain_write_gain_g8   (gain_g8)
  );

  assign stats_tone_gain_valid = gain_valid_g8 && gain_in_grid_g8;
  assign stats_tone_gain_zone = gain_zone_g8;
  assign stats_tone_gain = gain_g8;
  assign stats_tone_camera = frame_camera_q;

  // RESULT BANKS AND WINDOWS
  logic                           copy_start;
  table_bank_t                    copy_bank;
  logic                           pending_camera_q;  // camera of the frame awaiting its done
  logic         [    CAMERAS-1:0] visible_bank_q;
  logic         [    CAMERAS-1:0] visible_bank_prev_q;
  logic         [    CAMERAS-1:0] results_valid_q;
  logic         [    CAMERAS-1:0] results_valid_prev_q;
  logic         [  PENDING_W-1:0] pending_q;  // frames stored, not yet done
  logic                           frame_done_taken;
  event_count_t                   store_corrected;
  logic         [TABLE_BANKS-1:0] check_copy_write;
  logic         [TABLE_BANKS-1:0] check_read;

  assign copy_start = state_q == ST_WAIT && pending_q == '0 && !ctrl_all_abort;
  assign frame_done_taken = ctrl_stats_frame_done && pending_q != '0;
  assign copy_bank = {frame_camera_q, !visible_bank_q[frame_camera_q]};

  da_stats_store u_store (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .ctrl_all_abort               (ctrl_all_abort),
      .frame_zones_x                (zones_x_q),
      .frame_zones_y                (zones_y_q),
      .gain_write_valid_g8          (gain_valid_g8),
      .gain_write_zone_g8           (gain_zone_g8),
      .gain_write_last_g8           (gain_last_g8),
      .gain_write_gain_g8           (gain_in_grid_g8 ? gain_g8 : '0),
      .write_row_zone_x             (write_row_zone_x),
      .row_write_sums               (row_write_sums),
      .store_ctrl_row_stored        (row_stored),
      .ctrl_store_copy_start        (copy_start),
      .ctrl_store_copy_bank         (copy_bank),
      .copy_hist_read_c0            (copy_hist_read_c0),
      .copy_hist_index_c0           (copy_hist_index_c0),
      .hist_copy_count_c1           (hist_copy_count_c1),
      .store_ctrl_copy_done         (copy_done),
      .ctrl_store_visible_bank_prev (visible_bank_prev_q),
      .ctrl_store_results_valid_prev(results_valid_prev_q),
      .regs_stats_req               (regs_stats_req),
      .stats_regs_rsp               (stats_regs_rsp),
      .store_regs_corrected         (store_corrected),
      .store_check_copy_write       (check_copy_write),
      .store_check_read             (check_read)
  );

  assign stats_regs_buffer.corrected = store_corrected;
  assign stats_regs_buffer.uncorrectable = 1'b0;

  // At most one frame waits for its frame-done, because a copy starts only when none does.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visible_bank_q <= '0;
      visible_bank_prev_q <= '0;
      results_valid_q <= '0;
      results_valid_prev_q <= '0;
      pending_camera_q <= 1'b0;
      pending_q <= '0;
    end else begin
      visible_bank_prev_q  <= visible_bank_q;
      results_valid_prev_q <= results_valid_q;
      if (copy_start) pending_camera_q <= frame_camera_q;
      if (frame_done_taken) begin
        visible_bank_q[pending_camera_q]  <= !visible_bank_q[pending_camera_q];
        results_valid_q[pending_camera_q] <= 1'b1;
      end
      if (ctrl_all_abort) begin
        pending_q <= '0;
      end else begin
        pending_q <= pending_q + PENDING_W'(copy_done) - PENDING_W'(frame_done_taken);
      end
    end
  end

  // SEQUENCE
  logic built_q;
  logic frame_done_q;

  always_comb begin
    state_d = state_q;
    case (state_q)
      ST_RUN:   if (take && flush_in) state_d = ST_DRAIN;
      ST_DRAIN: if (!pipe_busy) state_d = ST_ISSUE;
      ST_ISSUE: if (issue_x_q == zone_axis_t'(ZONES_X - 1)) state_d = ST_BUILD;
      ST_BUILD: if (row_stored) state_d = flush_eof_q ? ST_WAIT : ST_RUN;
      ST_WAIT:  if (copy_start) state_d = ST_COPY;
      ST_COPY:  if (copy_done) state_d = ST_RUN;
      default:  state_d = ST_RUN;
    endcase
    if (ctrl_all_abort) state_d = ST_RUN;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_RUN;
      stats_tone_ready <= 1'b0;
      issue_x_q <= '0;
      flush_y_q <= '0;
      flush_eof_q <= 1'b0;
      built_q <= 1'b0;
      frame_done_q <= 1'b0;
    end else begin
      state_q <= state_d;
      stats_tone_ready <= state_d == ST_RUN && !ctrl_all_abort;
      if (take && flush_in) flush_eof_q <= eof_in;
      if (valid_s3 && flush_s3) flush_y_q <= zone_y_s3;
      issue_x_q <= (state_q == ST_ISSUE) ? issue_x_q + 1'b1 : '0;
      built_q <= gain_valid_g8 && gain_last_g8 && flush_eof_q && !ctrl_all_abort;
      frame_done_q <= copy_done && !ctrl_all_abort;
    end
  end

  // An abort that begins in the cycle of the pulse drops it, as the frame is aborted.
  assign stats_tone_built = built_q && !ctrl_all_abort;
  assign stats_ctrl_frame_done = frame_done_q;

  assign stats_ctrl_idle = state_q == ST_RUN && !in_frame_q && !pipe_busy;

  // Statistics see the corrected colours only, and the IR sample goes to the IR curve alone.
  /* verilator lint_off UNUSEDSIGNAL */
  ir_lin_t ir_in;
  /* verilator lint_on UNUSEDSIGNAL */
  assign ir_in = tone_stats_beat.ir;

  // Seen only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   check_building;
  logic [2*TABLE_BANKS:0] check_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign check_building = state_q == ST_ISSUE || state_q == ST_BUILD;
  assign check_unused   = {check_copy_write, check_read, check_building};

endmodule
