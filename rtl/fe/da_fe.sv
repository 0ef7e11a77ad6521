// RAW front end: defective pixels, black and white level, lens shading.
module da_fe
  import da_pkg::*;
  import da_fe_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic ctrl_all_abort,
    output logic fe_ctrl_idle,

    input frame_cfg_t [1:0] regs_all_frame,
    input fe_cfg_t    [1:0] regs_fe_cfg,

    // LENS-SHADING TABLE
    input  table_req_t                   regs_lsc_req,
    output table_rsp_t                   lsc_regs_rsp,
    output logic                         lsc_regs_init_done,
    input  logic       [TABLE_BANKS-1:0] ctrl_lsc_bank_in_use,

    // BEATS
    input  logic      align_fe_valid,
    input  raw_beat_t align_fe_beat,
    output logic      fe_align_ready,
    output logic      fe_merge_valid,
    output fe_beat_t  fe_merge_beat,
    input  logic      merge_fe_ready,

    // EVENTS AND FAULTS
    output event_count_t fe_regs_corrected,
    output event_count_t fe_regs_uncorrectable,
    output event_count_t fe_regs_dpc_replaced,
    output event_count_t lsc_regs_table_corrected,
    output fault_t       fe_ctrl_fault,
    output ecc_status_t  fe_regs_buffer
);

  localparam int unsigned BUFFER_DEPTH = 12;  // covers the beats in flight at full rate
  localparam int unsigned GAIN_HALF_W = SHADING_GAIN_W / 2;
  localparam int unsigned PART_W = LEVEL_W + GAIN_HALF_W;
  localparam int unsigned SHORTEST = EXPOSURES - 1;  // idle in three-exposure frames

  typedef logic [EXPOSURES-1:0] exposure_mask_t;

  typedef enum logic [1:0] {
    STEP_INPUT,  // beats of the frame
    STEP_TAIL,   // emit the last beat of a row
    STEP_FLUSH   // rows H - 2 and H - 1 after the end of frame
  } step_state_e;

  typedef enum logic [1:0] {
    UP_FROM_RAM,
    UP_FROM_DOWN,   // centre row 0 reads row 2
    UP_FROM_CENTRE  // centre row 1 reads row 1
  } up_source_e;

  typedef enum logic [1:0] {
    DOWN_FROM_INPUT,
    DOWN_FROM_CENTRE,  // centre row H - 2 reads row H - 2
    DOWN_FROM_UP       // centre row H - 1 reads row H - 3
  } down_source_e;

  // Step attributes carried down to the window.
  typedef struct packed {
    logic         emit;         // a beat of an output row leaves here
    logic         tail;
    logic         first;        // emitted beat is the first of its row
    mark_t        mark;
    stamp_t       stamp;
    logic         ctx;
    logic         four;         // four-exposure frame
    logic         rgbir4;       // 4x4 RGB-IR frame
    logic [3:0]   phase;        // pattern phase
    logic [1:0]   row_phase;    // centre row mod 4
    beat_idx_t    beat;         // emitted beat
    up_source_e   up_source;
    down_source_e down_source;
  } step_t;

  typedef struct packed {
    raw_t [EXPOSURES-1:0][LANES-1:0] up;
    raw_t [EXPOSURES-1:0][LANES-1:0] centre;
    raw_t [EXPOSURES-1:0][LANES-1:0] down;
  } rows_t;

  typedef struct packed {
    rows_t rows;
    ecc_status_t [EXPOSURES-1:0][LANES-1:0] status;
  } column_t;

  typedef struct packed {
    mark_t                 mark;
    stamp_t                stamp;
    logic                  ctx;
    logic                  four;
    logic [LANES-1:0][1:0] black_slot;
  } beat_info_t;

  // WINDOW PIXELS, [exposure][lane]
  typedef raw_t [EXPOSURES-1:0][LANES-1:0] plane_t;

  // FRAME AND STEP STATE
  step_state_e step_state;
  logic frame_open;
  logic frame_end_seen;
  logic flushing;
  logic flush_second;
  logic frame_ctx;
  logic frame_four;
  logic frame_rgbir4;
  logic [3:0] frame_phase;
  stamp_t frame_stamp;
  row_t step_row;  // input row of the step, H and H + 1 when flushing
  beat_idx_t step_beat;
  beat_idx_t row_beats;

  logic credit_ok;
  logic row_gate;
  logic take_beat;
  logic step_input;
  logic step_flush;
  logic step_tail;
  logic step_any;
  logic step_window;  // step reads or writes the row store
  logic step_reserve;
  logic step_output_row;
  logic step_new_frame;
  row_t step_row_now;
  beat_idx_t step_beat_now;
  logic step_beat_odd;
  row_t step_centre_row;
  logic step_four_now;
  exposure_mask_t step_used;
  step_t step_s0;
  raw_px_t [EXPOSURES-1:0][LANES-1:0] even_beat;

  logic lsc_row_ready;
  logic buffer_idle;

  // PIPELINE
  logic valid_s1;
  step_t step_s1;
  plane_t input_s1;
  logic valid_s2;
  step_t step_s2;
  plane_t input_s2;
  plane_t store_up_s2;
  plane_t store_centre_s2;
  ecc_status_t [EXPOSURES-1:0][LANES-1:0] store_status_s2;
  column_t column_s2;
  colour_e [LANES-1:0] channel_s2;
  logic [LANES-1:0] blue_s2;
  logic valid_s3;
  /* verilator lint_off UNUSEDSIGNAL */
  step_t step_s3;  // beat and phase are spent by s2
  /* verilator lint_on UNUSEDSIGNAL */
  column_t column_s3;
  colour_e [LANES-1:0] channel_s3;
  column_t centre_column;
  rows_t left_column;
  logic emit_s3;
  logic valid_s4;
  beat_info_t info_s4;
  plane_t centre_s4;
  plane_t up_s4;
  plane_t down_s4;
  plane_t left_s4;
  plane_t right_s4;
  plane_t up_left_s4;
  plane_t up_right_s4;
  plane_t down_left_s4;
  plane_t down_right_s4;
  logic [EXPOSURES-1:0][LANES-1:0] lost_s3;
  logic [EXPOSURES-1:0][LANES-1:0] lost_s4;
  logic valid_s5;
  beat_info_t info_s5;
  logic valid_s6;
  beat_info_t info_s6;
  logic valid_s7;
  beat_info_t info_s7;
  logic valid_s8;
  /* verilator lint_off UNUSEDSIGNAL */
  beat_info_t info_s8;  // context and black slots are spent by s7
  /* verilator lint_on UNUSEDSIGNAL */
  logic valid_s9;
  fe_beat_t beat_s9;

  logic [EXPOSURES-1:0][LANES-1:0] replaced_s6;
  level_t [EXPOSURES-1:0][LANES-1:0] level_s7;
  logic [EXPOSURES-1:0][LANES-1:0] sat_s7;
  shading_gain_t [LANES-1:0][EXPOSURES-1:0] gain_s7;
  logic [EXPOSURES-1:0][LANES-1:0][PART_W-1:0] gained_high_s8;
  logic [EXPOSURES-1:0][LANES-1:0][PART_W-1:0] gained_low_s8;
  level_t [EXPOSURES-1:0][LANES-1:0] level_s8;
  logic [EXPOSURES-1:0][LANES-1:0] sat_s8;

  fault_t lsc_fault;

  // ACCEPTANCE
  assign row_gate = !frame_open || step_beat != '0 || step_row < row_t'(2) || lsc_row_ready;
  assign fe_align_ready = lsc_regs_init_done && !ctrl_all_abort && step_state == STEP_INPUT &&
      credit_ok && row_gate;
  assign take_beat = align_fe_valid && fe_align_ready;
  assign step_new_frame = take_beat && align_fe_beat.mark.sof;
  assign step_input = take_beat && (frame_open || align_fe_beat.mark.sof);
  assign step_flush = !ctrl_all_abort && step_state == STEP_FLUSH && credit_ok &&
      (step_beat != '0 || lsc_row_ready);
  assign step_tail = !ctrl_all_abort && step_state == STEP_TAIL && credit_ok;
  assign step_any = step_input || step_flush || step_tail;

  // STEP ATTRIBUTES
  // A frame-start beat restarts the row and beat count in its own cycle.
  assign step_row_now = step_new_frame ? '0 : step_row;
  assign step_beat_now = step_new_frame ? '0 : step_beat;
  assign step_beat_odd = step_beat_now[0];
  assign step_centre_row = step_row_now - row_t'(2);
  assign step_output_row = step_row_now >= row_t'(2);
  assign step_window = step_input || step_flush;
  assign step_reserve = step_output_row && (step_tail || (step_window && step_beat_now != '0));

  // The mode of a new frame is needed in its own start cycle to keep its first beat.
  assign step_four_now =
      step_new_frame ? regs_all_frame[align_fe_beat.stamp.ctx].four_exposures : frame_four;

  always_comb begin
    step_used = '1;
    step_used[SHORTEST] = step_four_now;
  end

  always_comb begin
    step_s0.emit = step_reserve;
    step_s0.tail = step_tail;
    step_s0.first = step_beat_now == beat_idx_t'(1);
    step_s0.mark.sof = step_centre_row == '0 && step_beat_now == beat_idx_t'(1);
    step_s0.mark.eol = step_tail;
    step_s0.mark.eof = step_tail && flush_second;
    step_s0.stamp = frame_stamp;
    step_s0.ctx = frame_ctx;
    step_s0.four = frame_four;
    step_s0.rgbir4 = frame_rgbir4;
    step_s0.phase = frame_phase;
    step_s0.row_phase = step_centre_row[1:0];
    step_s0.beat = step_beat_now - 1'b1;
    // A 4x4 frame takes the row through the centre for a row outside; the column swap that
    // completes the partner tap follows in s3.
    if (step_centre_row == row_t'(0)) begin
      step_s0.up_source = UP_FROM_DOWN;
    end else if (step_centre_row == row_t'(1)) begin
      step_s0.up_source = frame_rgbir4 ? UP_FROM_DOWN : UP_FROM_CENTRE;
    end else begin
      step_s0.up_source = UP_FROM_RAM;
    end
    if (step_state != STEP_FLUSH) begin
      step_s0.down_source = DOWN_FROM_INPUT;
    end else if (flush_second || frame_rgbir4) begin
      step_s0.down_source = DOWN_FROM_UP;
    end else begin
      step_s0.down_source = DOWN_FROM_CENTRE;
    end
  end

  // FRAME SEQUENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_state <= STEP_INPUT;
      frame_open <= 1'b0;
      frame_end_seen <= 1'b0;
      flushing <= 1'b0;
      flush_second <= 1'b0;
      frame_ctx <= 1'b0;
      frame_four <= 1'b0;
      frame_rgbir4 <= 1'b0;
      frame_phase <= '0;
      frame_stamp <= '0;
      step_row <= '0;
      step_beat <= '0;
      row_beats <= '0;
    end else if (ctrl_all_abort) begin
      step_state <= STEP_INPUT;
      frame_open <= 1'b0;
      frame_end_seen <= 1'b0;
      flushing <= 1'b0;
      flush_second <= 1'b0;
      step_row <= '0;
      step_beat <= '0;
    end else begin
      if (step_input) begin
        if (align_fe_beat.mark.sof) begin
          frame_open <= 1'b1;
          frame_end_seen <= 1'b0;
          frame_ctx <= align_fe_beat.stamp.ctx;
          frame_four <= step_four_now;
          frame_rgbir4 <= regs_all_frame[align_fe_beat.stamp.ctx].pattern == PATTERN_RGBIR_4;
          frame_phase <= regs_all_frame[align_fe_beat.stamp.ctx].phase;
          frame_stamp <= align_fe_beat.stamp;
          step_row <= '0;
        end
        step_beat <= (align_fe_beat.mark.sof ? '0 : step_beat) + 1'b1;
        if (align_fe_beat.mark.eol) begin
          row_beats  <= (align_fe_beat.mark.sof ? '0 : step_beat) + 1'b1;
          step_state <= STEP_TAIL;
        end
        if (align_fe_beat.mark.eof) frame_end_seen <= 1'b1;
      end

      if (step_flush) begin
        step_beat <= step_beat + 1'b1;
        if (step_beat == row_beats - 1'b1) step_state <= STEP_TAIL;
      end

      if (step_tail) begin
        step_row  <= step_row + 1'b1;
        step_beat <= '0;
        if (!frame_end_seen) begin
          step_state <= STEP_INPUT;
        end else if (!flushing) begin
          flushing   <= 1'b1;
          step_state <= STEP_FLUSH;
        end else if (!flush_second) begin
          flush_second <= 1'b1;
          step_state   <= STEP_FLUSH;
        end else begin
          frame_open <= 1'b0;
          frame_end_seen <= 1'b0;
          flushing <= 1'b0;
          flush_second <= 1'b0;
          step_state <= STEP_INPUT;
        end
      end
    end
  end

  // Beat 2k waits here until beat 2k + 1 completes the RAM word.
  always_ff @(posedge clk) begin
    for (int unsigned exposure = 0; exposure < EXPOSURES; exposure++) begin
      if (step_input && !step_beat_odd && step_used[exposure]) begin
        even_beat[exposure] <= align_fe_beat.px[exposure];
      end
    end
  end

  // ROW STORES
  for (genvar exposure = 0; exposure < EXPOSURES; exposure++) begin : g_store
    raw_px_t [LANES-1:0] odd_beat;

    assign odd_beat = align_fe_beat.px[exposure];

    da_fe_store u_store (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .step_read_s0          (step_window && step_output_row && !step_beat_odd),
        .step_write_s0         (step_input && step_beat_odd),
        .step_valid_s0         (step_window && step_used[exposure]),
        .step_odd_s0           (step_beat_odd),
        .step_up_ram_s0        (step_row_now[1:0]),
        .step_centre_ram_s0    (step_centre_row[1:0]),
        .step_write_ram_s0     (step_row_now[1:0]),
        .step_word_s0          (STORE_ADDR_W'(step_beat_now >> 1)),
        .step_even_beat_s0     (even_beat[exposure]),
        .step_odd_beat_s0      (odd_beat),
        .store_up_s2           (store_up_s2[exposure]),
        .store_centre_s2       (store_centre_s2[exposure]),
        .store_centre_status_s2(store_status_s2[exposure])
    );
  end

  // S1 AND S2: ROW STORE READ
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else if (ctrl_all_abort) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= step_any && step_output_row;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (step_any) step_s1 <= step_s0;
    for (int unsigned exposure = 0; exposure < EXPOSURES; exposure++) begin
      if (step_any && step_used[exposure]) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          input_s1[exposure][lane] <= align_fe_beat.px[exposure][lane].value;
        end
      end
    end
    if (valid_s1) begin
      step_s2  <= step_s1;
      input_s2 <= input_s1;
    end
  end

  // ROW SOURCES AT THE FRAME EDGES
  always_comb begin
    column_s2.rows.centre = store_centre_s2;
    column_s2.status = store_status_s2;
    case (step_s2.down_source)
      DOWN_FROM_INPUT: column_s2.rows.down = input_s2;
      DOWN_FROM_CENTRE: column_s2.rows.down = store_centre_s2;
      DOWN_FROM_UP: column_s2.rows.down = store_up_s2;
      default: column_s2.rows.down = input_s2;
    endcase
    case (step_s2.up_source)
      UP_FROM_RAM: column_s2.rows.up = store_up_s2;
      UP_FROM_DOWN: column_s2.rows.up = input_s2;
      UP_FROM_CENTRE: column_s2.rows.up = store_centre_s2;
      default: column_s2.rows.up = store_up_s2;
    endcase
  end

  // CHANNELS OF THE CENTRE PIXELS
  always_comb begin
    frame_cfg_t pattern;
    pattern = '0;
    pattern.pattern = PATTERN_RGBIR_4;
    pattern.phase = step_s2.phase;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      channel_s2[lane] = site_channel(pattern, step_s2.row_phase, {step_s2.beat[0], 1'(lane)});
      blue_s2[lane] = step_s2.rgbir4 && channel_s2[lane] == CH_B;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      step_s3    <= step_s2;
      column_s3  <= column_s2;
      channel_s3 <= channel_s2;
    end
  end

  // S3: COLUMNS OF THE WINDOW
  always_ff @(posedge clk) begin
    if (valid_s3 && !step_s3.tail) begin
      centre_column <= column_s3;
      left_column   <= centre_column.rows;
    end
  end

  assign emit_s3 = valid_s3 && step_s3.emit;

  always_ff @(posedge clk) begin
    if (emit_s3) begin
      info_s4.mark  <= step_s3.mark;
      info_s4.stamp <= step_s3.stamp;
      info_s4.ctx   <= step_s3.ctx;
      info_s4.four  <= step_s3.four;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        info_s4.black_slot[lane] <=
            step_s3.rgbir4 ? 2'(channel_s3[lane]) : {step_s3.row_phase[0], 1'(lane)};
      end
      lost_s4 <= lost_s3;
    end
  end

  // WINDOW TAPS
  for (genvar exposure = 0; exposure < EXPOSURES; exposure++) begin : g_taps
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      tap_column_t tap_left;
      tap_column_t tap_centre;
      tap_column_t tap_right;

      assign lost_s3[exposure][lane] = centre_column.status[exposure][lane].uncorrectable;
      assign tap_left = '{
              left_column.up[exposure][lane],
              left_column.centre[exposure][lane],
              left_column.down[exposure][lane]
          };
      assign tap_centre = '{
              centre_column.rows.up[exposure][lane],
              centre_column.rows.centre[exposure][lane],
              centre_column.rows.down[exposure][lane]
          };
      assign tap_right = '{
              column_s3.rows.up[exposure][lane],
              column_s3.rows.centre[exposure][lane],
              column_s3.rows.down[exposure][lane]
          };

      da_fe_taps #(
          .LANE(1'(lane))
      ) u_taps (
          .clk                (clk),
          .tap_enable_s3      (emit_s3),
          .tap_rgbir4_s3      (step_s3.rgbir4),
          .tap_diagonal_s3    (step_s3.rgbir4 && channel_s3[lane] inside {CH_R, CH_B}),
          .tap_up_out_s3      (step_s3.up_source != UP_FROM_RAM),
          .tap_down_out_s3    (step_s3.down_source != DOWN_FROM_INPUT),
          .tap_left_out_s3    (step_s3.first),
          .tap_right_out_s3   (step_s3.tail),
          .tap_left_s3        (tap_left),
          .tap_centre_s3      (tap_centre),
          .tap_right_s3       (tap_right),
          .pixel_centre_s4    (centre_s4[exposure][lane]),
          .pixel_up_s4        (up_s4[exposure][lane]),
          .pixel_down_s4      (down_s4[exposure][lane]),
          .pixel_left_s4      (left_s4[exposure][lane]),
          .pixel_right_s4     (right_s4[exposure][lane]),
          .pixel_up_left_s4   (up_left_s4[exposure][lane]),
          .pixel_up_right_s4  (up_right_s4[exposure][lane]),
          .pixel_down_left_s4 (down_left_s4[exposure][lane]),
          .pixel_down_right_s4(down_right_s4[exposure][lane])
      );
    end
  end

  // WINDOW EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_regs_corrected <= '0;
      fe_regs_uncorrectable <= '0;
      fe_regs_dpc_replaced <= '0;
    end else begin
      event_count_t corrected;
      event_count_t uncorrectable;
      event_count_t replaced;
      corrected = '0;
      uncorrectable = '0;
      replaced = '0;
      for (int unsigned exposure = 0; exposure < EXPOSURES; exposure++) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          if (exposure != SHORTEST || step_s3.four) begin
            corrected += event_count_t'(centre_column.status[exposure][lane].corrected);
            uncorrectable += event_count_t'(centre_column.status[exposure][lane].uncorrectable);
          end
          if (exposure != SHORTEST || info_s6.four) begin
            replaced += event_count_t'(replaced_s6[exposure][lane]);
          end
        end
      end
      fe_regs_corrected <= (emit_s3 && !ctrl_all_abort) ? corrected : '0;
      fe_regs_uncorrectable <= (emit_s3 && !ctrl_all_abort) ? uncorrectable : '0;
      fe_regs_dpc_replaced <= (valid_s6 && !ctrl_all_abort) ? replaced : '0;
    end
  end

  // S4 TO S7: DEFECTIVE PIXELS, BLACK AND WHITE LEVEL
  for (genvar exposure = 0; exposure < EXPOSURES; exposure++) begin : g_exposure
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      da_fe_dpc u_dpc (
          .clk(clk),
          .rst_n(rst_n),
          .pixel_valid_s4(valid_s4 && (exposure != SHORTEST || info_s4.four)),
          .pixel_centre_s4(centre_s4[exposure][lane]),
          .pixel_up_s4(up_s4[exposure][lane]),
          .pixel_down_s4(down_s4[exposure][lane]),
          .pixel_left_s4(left_s4[exposure][lane]),
          .pixel_right_s4(right_s4[exposure][lane]),
          .pixel_up_left_s4(up_left_s4[exposure][lane]),
          .pixel_up_right_s4(up_right_s4[exposure][lane]),
          .pixel_down_left_s4(down_left_s4[exposure][lane]),
          .pixel_down_right_s4(down_right_s4[exposure][lane]),
          .pixel_lost_s4(lost_s4[exposure][lane]),
          .cfg_dpc_enable_s5(regs_fe_cfg[info_s5.ctx].dpc_enable),
          .cfg_dpc_threshold_s5(regs_fe_cfg[info_s5.ctx].dpc_threshold),
          .cfg_black_s6(regs_fe_cfg[info_s6.ctx].black[exposure][info_s6.black_slot[lane]]),
          .cfg_white_s6(regs_fe_cfg[info_s6.ctx].white[exposure]),
          .dpc_replaced_s6(replaced_s6[exposure][lane]),
          .dpc_level_s7(level_s7[exposure][lane]),
          .dpc_sat_s7(sat_s7[exposure][lane])
      );
    end
  end

  // SHADING GAIN
  da_lsc #(
      .COPIES(EXPOSURES)
  ) u_lsc (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctrl_all_abort          (ctrl_all_abort),
      .regs_all_frame          (regs_all_frame),
      .regs_fe_cfg             (regs_fe_cfg),
      .regs_lsc_req            (regs_lsc_req),
      .lsc_regs_rsp            (lsc_regs_rsp),
      .lsc_regs_init_done      (lsc_regs_init_done),
      .ctrl_lsc_bank_in_use    (ctrl_lsc_bank_in_use),
      .lsc_regs_table_corrected(lsc_regs_table_corrected),
      .lsc_fe_fault            (lsc_fault),
      .fe_lsc_frame_start      (step_new_frame),
      .fe_lsc_frame_ctx        (align_fe_beat.stamp.ctx),
      .fe_lsc_frame_bank       (table_bank(align_fe_beat.stamp, TBL_LSC)),
      .fe_lsc_row_start        (step_window && step_output_row && step_beat_now == '0),
      .lsc_fe_row_ready        (lsc_row_ready),
      .fe_lsc_valid_s2         (valid_s2 && step_s2.emit),
      .fe_lsc_beat_s2          (step_s2.beat),
      .fe_lsc_row_s2           (step_s2.row_phase),
      .fe_lsc_ctx_s2           (step_s2.ctx),
      .fe_lsc_eol_s2           (step_s2.tail),
      .fe_lsc_blue_s2          (blue_s2),
      .lsc_fe_gain_s7          (gain_s7)
  );

  assign fe_ctrl_fault = lsc_fault;

  // BEAT INFO DOWN THE PIPELINE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
      valid_s7 <= 1'b0;
      valid_s8 <= 1'b0;
      valid_s9 <= 1'b0;
    end else if (ctrl_all_abort) begin
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
      valid_s7 <= 1'b0;
      valid_s8 <= 1'b0;
      valid_s9 <= 1'b0;
    end else begin
      valid_s4 <= emit_s3;
      valid_s5 <= valid_s4;
      valid_s6 <= valid_s5;
      valid_s7 <= valid_s6;
      valid_s8 <= valid_s7;
      valid_s9 <= valid_s8;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) info_s5 <= info_s4;
    if (valid_s5) info_s6 <= info_s5;
    if (valid_s6) info_s7 <= info_s6;
    if (valid_s7) info_s8 <= info_s7;
  end

  // S7 AND S8: GAIN
  // The gain is 18 bits, so each product is split into halves of 9.
  always_ff @(posedge clk) begin
    for (int unsigned exposure = 0; exposure < EXPOSURES; exposure++) begin
      if (valid_s7 && (exposure != SHORTEST || info_s7.four)) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          gained_high_s8[exposure][lane] <= PART_W'(level_s7[exposure][lane]) *
              PART_W'(gain_s7[lane][exposure][SHADING_GAIN_W-1:GAIN_HALF_W]);
          gained_low_s8[exposure][lane] <= PART_W'(level_s7[exposure][lane]) *
              PART_W'(gain_s7[lane][exposure][GAIN_HALF_W-1:0]);
          level_s8[exposure][lane] <= level_s7[exposure][lane];
          sat_s8[exposure][lane] <= sat_s7[exposure][lane];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s8) begin
      beat_s9.mark  <= info_s8.mark;
      beat_s9.stamp <= info_s8.stamp;
      for (int unsigned exposure = 0; exposure < EXPOSURES; exposure++) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          if (exposure != SHORTEST || info_s8.four) begin
            beat_s9.px[exposure][lane].sat <= sat_s8[exposure][lane];
            beat_s9.px[exposure][lane].level <= level_s8[exposure][lane];
            beat_s9.px[exposure][lane].gained <=
                (gained_t'(gained_high_s8[exposure][lane]) << GAIN_HALF_W) +
                gained_t'(gained_low_s8[exposure][lane]);
          end else begin
            beat_s9.px[exposure][lane] <= '0;
          end
        end
      end
    end
  end

  // OUTPUT
  da_elastic #(
      .WIDTH($bits(fe_beat_t)),
      .DEPTH(BUFFER_DEPTH)
  ) u_buffer (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (ctrl_all_abort),
      .reserve      (step_reserve),
      .room         (credit_ok),
      .idle         (buffer_idle),
      .in_valid     (valid_s9),
      .in_data      (beat_s9),
      .out_valid    (fe_merge_valid),
      .out_ready    (merge_fe_ready),
      .out_data     (fe_merge_beat),
      .corrected    (fe_regs_buffer.corrected),
      .uncorrectable(fe_regs_buffer.uncorrectable)
  );

  assign fe_ctrl_idle = !frame_open && buffer_idle;

endmodule
