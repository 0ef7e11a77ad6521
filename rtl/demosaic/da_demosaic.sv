// Gradient-corrected bilinear demosaic from Bayer samples to linear RGB.
module da_demosaic
  import da_pkg::*;
  import da_window_pkg::*;
#(
    parameter int unsigned BUFFER_DEPTH = 32
) (
    input  logic clk,
    input  logic rst_n,
    input  logic ctrl_all_abort,
    output logic dms_ctrl_idle,

    // SETTINGS
    input frame_cfg_t [1:0] regs_all_frame,

    // BEATS
    input  logic      sdn_dms_valid,
    input  hdr_beat_t sdn_dms_beat,
    output logic      dms_sdn_ready,
    output logic      dms_ccm_valid,
    output rgb_beat_t dms_ccm_beat,
    input  logic      ccm_dms_ready,

    output store_events_t dms_regs_store,
    output ecc_status_t   dms_regs_buffer
);

  localparam int unsigned DECODED_STAGE = SAMPLE_DEC_LAT;
  localparam int unsigned STAGES = DECODED_STAGE + 7;
  localparam int unsigned CREDIT_LOOP = LINE_STORE_LAT + STAGES + 5;  // issue to credit return
  localparam int unsigned ACC_W = LIN_W + 8;  // filter sums in sixteenths, signed
  localparam int unsigned FRAC_W = 4;

  typedef logic signed [ACC_W-1:0] acc_t;

  typedef enum logic [1:0] {
    COLOUR_R = 2'd0,
    COLOUR_G = 2'd1,
    COLOUR_B = 2'd2
  } colour_e;

  typedef enum logic [1:0] {
    CENTRE_R  = 2'd0,
    CENTRE_GR = 2'd1,  // green in a row of red
    CENTRE_GB = 2'd2,  // green in a row of blue
    CENTRE_B  = 2'd3
  } centre_e;

  // Colours of the four CFA phases, 2 * (y mod 2) + (x mod 2), per CFA order.
  localparam colour_e CFA_COLOURS[4][4] = '{
      '{COLOUR_R, COLOUR_G, COLOUR_G, COLOUR_B},
      '{COLOUR_G, COLOUR_R, COLOUR_B, COLOUR_G},
      '{COLOUR_G, COLOUR_B, COLOUR_R, COLOUR_G},
      '{COLOUR_B, COLOUR_G, COLOUR_G, COLOUR_R}
  };

  function automatic centre_e centre_kind(input cfa_e cfa, input logic odd_row,
                                          input logic odd_col);
    colour_e own;
    colour_e beside;
    own    = CFA_COLOURS[cfa][{odd_row, odd_col}];
    beside = CFA_COLOURS[cfa][{odd_row, !odd_col}];
    if (own == COLOUR_R) return CENTRE_R;
    if (own == COLOUR_B) return CENTRE_B;
    return (beside == COLOUR_R) ? CENTRE_GR : CENTRE_GB;
  endfunction

  function automatic acc_t widen(input logic [LIN_W+1:0] value);
    return acc_t'(value);
  endfunction

  // WINDOW
  logic      win_valid;
  window_t   win_window;
  win_info_t win_info;
  logic      buffer_room;
  logic      buffer_reserve;
  logic      buffer_idle;
  logic      window_idle;

  da_window5 u_window (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (ctrl_all_abort),
      .frame_cfg  (regs_all_frame),
      .in_valid   (sdn_dms_valid),
      .in_ready   (dms_sdn_ready),
      .in_beat    (sdn_dms_beat),
      .out_room   (buffer_room),
      .out_reserve(buffer_reserve),
      .out_valid  (win_valid),
      .out_window (win_window),
      .out_info   (win_info),
      .out_events (dms_regs_store),
      .idle       (window_idle)
  );

  // PIPELINE CONTROL
  logic      [STAGES:0] stage_valid;
  win_info_t [STAGES:0] stage_info;

  assign stage_valid[0] = win_valid;
  assign stage_info[0]  = win_info;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid[STAGES:1] <= '0;
    end else if (ctrl_all_abort) begin
      stage_valid[STAGES:1] <= '0;
    end else begin
      stage_valid[STAGES:1] <= stage_valid[STAGES-1:0];
    end
  end

  for (genvar stage = 1; stage <= STAGES; stage++) begin : g_info
    always_ff @(posedge clk) begin
      if (stage_valid[stage-1]) stage_info[stage] <= stage_info[stage-1];
    end
  end

  if (BUFFER_DEPTH < CREDIT_LOOP) begin : gen_shallow_buffer
    $error("da_demosaic: output buffer of %0d beats under a credit loop of %0d cycles",
           BUFFER_DEPTH, CREDIT_LOOP);
  end

  cfa_e frame_cfa;

  assign frame_cfa = regs_all_frame[win_info.stamp.ctx].cfa;

  // LINEAR TAPS
  // The two lanes share most of the window, so every position that either reads is decoded once.
  logic decode_advance;

  assign decode_advance = |stage_valid[0+:SAMPLE_DEC_LAT];

  function automatic bit tap_used(input int unsigned row, input int unsigned column);
    case (row)
      0, 4:    return column == 2 || column == 3;
      1, 3:    return column >= 1 && column <= 4;
      default: return 1'b1;
    endcase
  endfunction

  lin_t [WIN_ROWS-1:0][WIN_COLS-1:0] tap_level;

  for (genvar row = 0; row < WIN_ROWS; row++) begin : g_tap_row
    for (genvar column = 0; column < WIN_COLS; column++) begin : g_tap_column
      if (tap_used(row, column)) begin : g_decode
        /* verilator lint_off UNUSEDSIGNAL */
        wide_t tap_wide;  // the filters work on L
        /* verilator lint_on UNUSEDSIGNAL */

        da_sample_dec u_dec (
            .clk      (clk),
            .advance  (decode_advance),
            .in_sample(win_window[row][column]),
            .out_wide (tap_wide),
            .out_lin  (tap_level[row][column])
        );
      end else begin : g_unused
        assign tap_level[row][column] = '0;
      end
    end
  end

  // FILTERS PER LANE
  rgb_lin_t [LANES-1:0] lane_out;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int unsigned COL = lane + 2;

    centre_e              kind_s4;
    lin_t                 centre_s4;
    logic     [  LIN_W:0] h1_s4;
    logic     [  LIN_W:0] v1_s4;
    logic     [  LIN_W:0] h2_s4;
    logic     [  LIN_W:0] v2_s4;
    logic     [  LIN_W:0] diag_a_s4;
    logic     [  LIN_W:0] diag_b_s4;

    centre_e              kind_s5;
    lin_t                 centre_s5;
    logic     [  LIN_W:0] h1_s5;
    logic     [  LIN_W:0] v1_s5;
    logic     [  LIN_W:0] h2_s5;
    logic     [  LIN_W:0] v2_s5;
    logic     [LIN_W+1:0] d1_s5;
    logic     [LIN_W+1:0] hv1_s5;
    logic     [LIN_W+1:0] hv2_s5;

    centre_e              kind_s6;
    lin_t                 centre_s6;
    acc_t                 green_a_s6;
    acc_t                 green_b_s6;
    acc_t                 centre10_s6;
    acc_t                 centre12_s6;
    acc_t                 row_a_s6;
    acc_t                 row_b_s6;
    acc_t                 col_a_s6;
    acc_t                 col_b_s6;
    acc_t                 diag_a_s6;
    acc_t                 diag_b_s6;

    centre_e              kind_s7;
    lin_t                 centre_s7;
    acc_t                 green_s7;
    acc_t                 centre10_s7;
    acc_t                 centre12_s7;
    acc_t                 row_s7;
    acc_t                 col_s7;
    acc_t                 diag_s7;

    centre_e              kind_s8;
    lin_t                 centre_s8;
    acc_t                 green_s8;
    acc_t                 row_s8;
    acc_t                 col_s8;
    acc_t                 diag_s8;

    acc_t                 red_s9;
    acc_t                 green_s9;
    acc_t                 blue_s9;

    rgb_lin_t             out_s10;

    // CFA PHASE BESIDE THE DECODERS
    centre_e [DECODED_STAGE:1] kind_pipe;

    always_ff @(posedge clk) begin
      if (stage_valid[0]) kind_pipe[1] <= centre_kind(frame_cfa, win_info.odd_row, lane == 1);
      for (int unsigned stage = 2; stage <= DECODED_STAGE; stage++) begin
        if (stage_valid[stage-1]) kind_pipe[stage] <= kind_pipe[stage-1];
      end
    end

    lin_t centre_s3;
    lin_t left1_s3;
    lin_t right1_s3;
    lin_t up1_s3;
    lin_t down1_s3;
    lin_t left2_s3;
    lin_t right2_s3;
    lin_t up2_s3;
    lin_t down2_s3;
    lin_t up_left_s3;
    lin_t up_right_s3;
    lin_t down_left_s3;
    lin_t down_right_s3;

    assign centre_s3     = tap_level[2][COL];
    assign left1_s3      = tap_level[2][COL-1];
    assign right1_s3     = tap_level[2][COL+1];
    assign up1_s3        = tap_level[1][COL];
    assign down1_s3      = tap_level[3][COL];
    assign left2_s3      = tap_level[2][COL-2];
    assign right2_s3     = tap_level[2][COL+2];
    assign up2_s3        = tap_level[0][COL];
    assign down2_s3      = tap_level[4][COL];
    assign up_left_s3    = tap_level[1][COL-1];
    assign up_right_s3   = tap_level[1][COL+1];
    assign down_left_s3  = tap_level[3][COL-1];
    assign down_right_s3 = tap_level[3][COL+1];

    // S4: PAIR SUMS
    always_ff @(posedge clk) begin
      if (stage_valid[DECODED_STAGE]) begin
        kind_s4   <= kind_pipe[DECODED_STAGE];
        centre_s4 <= centre_s3;
        h1_s4     <= left1_s3 + right1_s3;
        v1_s4     <= up1_s3 + down1_s3;
        h2_s4     <= left2_s3 + right2_s3;
        v2_s4     <= up2_s3 + down2_s3;
        diag_a_s4 <= up_left_s3 + down_right_s3;
        diag_b_s4 <= up_right_s3 + down_left_s3;
      end
    end

    // S5: GROUP SUMS
    always_ff @(posedge clk) begin
      if (stage_valid[DECODED_STAGE+1]) begin
        kind_s5   <= kind_s4;
        centre_s5 <= centre_s4;
        h1_s5     <= h1_s4;
        v1_s5     <= v1_s4;
        h2_s5     <= h2_s4;
        v2_s5     <= v2_s4;
        d1_s5     <= diag_a_s4 + diag_b_s4;
        hv1_s5    <= h1_s4 + v1_s4;
        hv2_s5    <= h2_s4 + v2_s4;
      end
    end

    // S6: WEIGHTED TERMS
    acc_t centre_acc;
    acc_t h1_acc;
    acc_t v1_acc;
    acc_t h2_acc;
    acc_t v2_acc;
    acc_t d1_acc;
    acc_t hv1_acc;
    acc_t hv2_acc;

    assign centre_acc = widen({2'b00, centre_s5});
    assign h1_acc     = widen({1'b0, h1_s5});
    assign v1_acc     = widen({1'b0, v1_s5});
    assign h2_acc     = widen({1'b0, h2_s5});
    assign v2_acc     = widen({1'b0, v2_s5});
    assign d1_acc     = widen(d1_s5);
    assign hv1_acc    = widen(hv1_s5);
    assign hv2_acc    = widen(hv2_s5);

    always_ff @(posedge clk) begin
      if (stage_valid[DECODED_STAGE+2]) begin
        kind_s6     <= kind_s5;
        centre_s6   <= centre_s5;
        green_a_s6  <= (centre_acc <<< 3) + (hv1_acc <<< 2);
        green_b_s6  <= hv2_acc <<< 1;
        centre10_s6 <= (centre_acc <<< 3) + (centre_acc <<< 1);
        centre12_s6 <= (centre_acc <<< 3) + (centre_acc <<< 2);
        row_a_s6    <= (h1_acc <<< 3) - (h2_acc <<< 1);
        row_b_s6    <= v2_acc - (d1_acc <<< 1);
        col_a_s6    <= (v1_acc <<< 3) - (v2_acc <<< 1);
        col_b_s6    <= h2_acc - (d1_acc <<< 1);
        diag_a_s6   <= d1_acc <<< 2;
        diag_b_s6   <= (hv2_acc <<< 1) + hv2_acc;
      end
    end

    // S7: PARTIAL FILTERS
    always_ff @(posedge clk) begin
      if (stage_valid[DECODED_STAGE+3]) begin
        kind_s7     <= kind_s6;
        centre_s7   <= centre_s6;
        green_s7    <= green_a_s6 - green_b_s6;
        centre10_s7 <= centre10_s6;
        centre12_s7 <= centre12_s6;
        row_s7      <= row_a_s6 + row_b_s6;
        col_s7      <= col_a_s6 + col_b_s6;
        diag_s7     <= diag_a_s6 - diag_b_s6;
      end
    end

    // S8: FILTERS
    always_ff @(posedge clk) begin
      if (stage_valid[DECODED_STAGE+4]) begin
        kind_s8   <= kind_s7;
        centre_s8 <= centre_s7;
        green_s8  <= green_s7;
        row_s8    <= centre10_s7 + row_s7;
        col_s8    <= centre10_s7 + col_s7;
        diag_s8   <= centre12_s7 + diag_s7;
      end
    end

    // S9: CHANNEL SELECT AND ROUNDING BIAS
    acc_t own;
    acc_t bias;

    assign own  = widen({2'b00, centre_s8}) <<< FRAC_W;
    assign bias = acc_t'(1) <<< (FRAC_W - 1);

    always_ff @(posedge clk) begin
      if (stage_valid[DECODED_STAGE+5]) begin
        red_s9   <= ((kind_s8 == CENTRE_R) ? own
                   : (kind_s8 == CENTRE_B) ? diag_s8
                   : (kind_s8 == CENTRE_GR) ? row_s8 : col_s8) + bias;
        green_s9 <= ((kind_s8 == CENTRE_GR || kind_s8 == CENTRE_GB) ? own : green_s8) + bias;
        blue_s9  <= ((kind_s8 == CENTRE_B) ? own
                   : (kind_s8 == CENTRE_R) ? diag_s8
                   : (kind_s8 == CENTRE_GB) ? row_s8 : col_s8) + bias;
      end
    end

    // S10: SCALE AND CLAMP
    function automatic lin_t clamp(input acc_t sum);
      acc_t scaled;
      scaled = sum >>> FRAC_W;
      if (scaled < 0) return '0;
      if (scaled > acc_t'(LIN_MAX)) return LIN_MAX;
      return lin_t'(scaled);
    endfunction

    always_ff @(posedge clk) begin
      if (stage_valid[DECODED_STAGE+6]) begin
        out_s10.r <= clamp(red_s9);
        out_s10.g <= clamp(green_s9);
        out_s10.b <= clamp(blue_s9);
      end
    end

    assign lane_out[lane] = out_s10;
  end

  // OUTPUT BUFFER
  rgb_beat_t buffer_in_beat;

  assign buffer_in_beat.mark  = stage_info[STAGES].mark;
  assign buffer_in_beat.stamp = stage_info[STAGES].stamp;
  assign buffer_in_beat.px    = lane_out;

  da_elastic #(
      .WIDTH($bits(rgb_beat_t)),
      .DEPTH(BUFFER_DEPTH)
  ) u_buffer (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (ctrl_all_abort),
      .reserve      (buffer_reserve),
      .room         (buffer_room),
      .idle         (buffer_idle),
      .in_valid     (stage_valid[STAGES]),
      .in_data      (buffer_in_beat),
      .out_valid    (dms_ccm_valid),
      .out_ready    (ccm_dms_ready),
      .out_data     (dms_ccm_beat),
      .corrected    (dms_regs_buffer.corrected),
      .uncorrectable(dms_regs_buffer.uncorrectable)
  );

  assign dms_ctrl_idle = window_idle && buffer_idle;

endmodule
