// Demosaic to linear RGB and IR: gradient-corrected bilinear for Bayer, ring means for RGB-IR.
module da_demosaic
  import da_pkg::*;
  import da_window_pkg::*;
#(
    parameter int unsigned BUFFER_DEPTH = 28
) (
    input  logic clk,
    input  logic rst_n,
    input  logic ctrl_all_abort,
    output logic dms_ctrl_idle,

    // SETTINGS
    input frame_cfg_t [1:0] regs_all_frame,

    // BEATS
    input  logic       sdn_dms_valid,
    input  hdr_beat_t  sdn_dms_beat,
    output logic       dms_sdn_ready,
    output logic       dms_ccm_valid,
    output rgbi_beat_t dms_ccm_beat,
    input  logic       ccm_dms_ready,

    output store_events_t dms_regs_store,
    output ecc_status_t   dms_regs_buffer
);

  localparam int unsigned STAGES = 11;
  localparam int unsigned CREDIT_LOOP = LINE_STORE_LAT + STAGES + 5;  // issue to credit return
  localparam int unsigned ACC_W = LIN_W + 8;  // filter sums in sixteenths, signed
  localparam int unsigned FRAC_W = 4;

  typedef logic signed [ACC_W-1:0] acc_t;

  typedef enum logic [1:0] {
    COLOUR_R = 2'd0,
    COLOUR_G = 2'd1,
    COLOUR_B = 2'd2
  } cfa_colour_e;

  typedef enum logic [1:0] {
    CENTRE_R  = 2'd0,
    CENTRE_GR = 2'd1,  // green in a row of red
    CENTRE_GB = 2'd2,  // green in a row of blue
    CENTRE_B  = 2'd3
  } centre_e;

  // Colours of the four CFA phases, 2 * (y mod 2) + (x mod 2), per CFA order.
  localparam cfa_colour_e CFA_COLOURS[4][4] = '{
      '{COLOUR_R, COLOUR_G, COLOUR_G, COLOUR_B},
      '{COLOUR_G, COLOUR_R, COLOUR_B, COLOUR_G},
      '{COLOUR_G, COLOUR_B, COLOUR_R, COLOUR_G},
      '{COLOUR_B, COLOUR_G, COLOUR_G, COLOUR_R}
  };

  function automatic centre_e centre_kind(input cfa_e cfa, input logic odd_row,
                                          input logic odd_col);
    cfa_colour_e own;
    cfa_colour_e beside;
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
  logic                 win_valid;
  tap_t      [4:0][5:0] win_tap;
  /* verilator lint_off UNUSEDSIGNAL */  // the filters read L only, and no column goes with the beats
  logic      [4:0][5:0] win_payload;
  logic                 col_ready;
  logic                 col_early_valid;
  logic                 col_early;
  /* verilator lint_on UNUSEDSIGNAL */
  win_info_t            win_info;
  logic                 buffer_room;
  logic                 buffer_reserve;
  logic                 buffer_idle;
  logic                 window_idle;

  da_window #(
      .ROWS(5)
  ) u_window (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (ctrl_all_abort),
      .frame_cfg      (regs_all_frame),
      .in_valid       (sdn_dms_valid),
      .in_ready       (dms_sdn_ready),
      .in_beat        (sdn_dms_beat),
      .col_valid      (1'b0),
      .col_ready      (col_ready),
      .col_in         (1'b0),
      .col_early_valid(col_early_valid),
      .col_early      (col_early),
      .col_decoded    ('0),
      .out_room       (buffer_room),
      .out_reserve    (buffer_reserve),
      .out_valid      (win_valid),
      .out_tap        (win_tap),
      .out_payload    (win_payload),
      .out_info       (win_info),
      .out_events     (dms_regs_store),
      .idle           (window_idle)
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
    $error(
        "da_demosaic: output buffer of %0d beats under a credit loop of %0d cycles",
        BUFFER_DEPTH,
        CREDIT_LOOP
    );
  end

  frame_cfg_t frame_cfg;
  cfa_e       frame_cfa;

  assign frame_cfg = regs_all_frame[win_info.stamp.ctx];
  assign frame_cfa = frame_cfg.cfa;

  // FILTERS PER LANE
  rgbi_lin_t [LANES-1:0] lane_out;
  logic      [LANES-1:0] lane_rgbir;
  logic      [LANES-1:0] lane_ir_site;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int unsigned COL = lane + 2;

    centre_e              kind_s1;
    lin_t                 centre_s1;
    logic     [  LIN_W:0] h1_s1;
    logic     [  LIN_W:0] v1_s1;
    logic     [  LIN_W:0] h2_s1;
    logic     [  LIN_W:0] v2_s1;
    logic     [  LIN_W:0] diag_a_s1;
    logic     [  LIN_W:0] diag_b_s1;

    centre_e              kind_s2;
    lin_t                 centre_s2;
    logic     [  LIN_W:0] h1_s2;
    logic     [  LIN_W:0] v1_s2;
    logic     [  LIN_W:0] h2_s2;
    logic     [  LIN_W:0] v2_s2;
    logic     [LIN_W+1:0] d1_s2;
    logic     [LIN_W+1:0] hv1_s2;
    logic     [LIN_W+1:0] hv2_s2;

    centre_e              kind_s3;
    lin_t                 centre_s3;
    acc_t                 green_a_s3;
    acc_t                 green_b_s3;
    acc_t                 centre10_s3;
    acc_t                 centre12_s3;
    acc_t                 row_a_s3;
    acc_t                 row_b_s3;
    acc_t                 col_a_s3;
    acc_t                 col_b_s3;
    acc_t                 diag_a_s3;
    acc_t                 diag_b_s3;

    centre_e              kind_s4;
    lin_t                 centre_s4;
    acc_t                 green_s4;
    acc_t                 centre10_s4;
    acc_t                 centre12_s4;
    acc_t                 row_s4;
    acc_t                 col_s4;
    acc_t                 diag_s4;

    centre_e              kind_s5;
    lin_t                 centre_s5;
    acc_t                 green_s5;
    acc_t                 row_s5;
    acc_t                 col_s5;
    acc_t                 diag_s5;

    acc_t                 red_s6;
    acc_t                 green_s6;
    acc_t                 blue_s6;

    rgb_lin_t             out_s7;

    // CFA PHASE
    centre_e              kind_s0;

    assign kind_s0 = centre_kind(frame_cfa, win_info.odd_row, lane == 1);

    lin_t centre_s0;
    lin_t left1_s0;
    lin_t right1_s0;
    lin_t up1_s0;
    lin_t down1_s0;
    lin_t left2_s0;
    lin_t right2_s0;
    lin_t up2_s0;
    lin_t down2_s0;
    lin_t up_left_s0;
    lin_t up_right_s0;
    lin_t down_left_s0;
    lin_t down_right_s0;

    assign centre_s0     = win_tap[2][COL].lin;
    assign left1_s0      = win_tap[2][COL-1].lin;
    assign right1_s0     = win_tap[2][COL+1].lin;
    assign up1_s0        = win_tap[1][COL].lin;
    assign down1_s0      = win_tap[3][COL].lin;
    assign left2_s0      = win_tap[2][COL-2].lin;
    assign right2_s0     = win_tap[2][COL+2].lin;
    assign up2_s0        = win_tap[0][COL].lin;
    assign down2_s0      = win_tap[4][COL].lin;
    assign up_left_s0    = win_tap[1][COL-1].lin;
    assign up_right_s0   = win_tap[1][COL+1].lin;
    assign down_left_s0  = win_tap[3][COL-1].lin;
    assign down_right_s0 = win_tap[3][COL+1].lin;

    // S1: PAIR SUMS
    always_ff @(posedge clk) begin
      if (stage_valid[0]) begin
        kind_s1   <= kind_s0;
        centre_s1 <= centre_s0;
        h1_s1     <= left1_s0 + right1_s0;
        v1_s1     <= up1_s0 + down1_s0;
        h2_s1     <= left2_s0 + right2_s0;
        v2_s1     <= up2_s0 + down2_s0;
        diag_a_s1 <= up_left_s0 + down_right_s0;
        diag_b_s1 <= up_right_s0 + down_left_s0;
      end
    end

    // S2: GROUP SUMS
    always_ff @(posedge clk) begin
      if (stage_valid[1]) begin
        kind_s2   <= kind_s1;
        centre_s2 <= centre_s1;
        h1_s2     <= h1_s1;
        v1_s2     <= v1_s1;
        h2_s2     <= h2_s1;
        v2_s2     <= v2_s1;
        d1_s2     <= diag_a_s1 + diag_b_s1;
        hv1_s2    <= h1_s1 + v1_s1;
        hv2_s2    <= h2_s1 + v2_s1;
      end
    end

    // S3: WEIGHTED TERMS
    acc_t centre_acc;
    acc_t h1_acc;
    acc_t v1_acc;
    acc_t h2_acc;
    acc_t v2_acc;
    acc_t d1_acc;
    acc_t hv1_acc;
    acc_t hv2_acc;

    assign centre_acc = widen({2'b00, centre_s2});
    assign h1_acc     = widen({1'b0, h1_s2});
    assign v1_acc     = widen({1'b0, v1_s2});
    assign h2_acc     = widen({1'b0, h2_s2});
    assign v2_acc     = widen({1'b0, v2_s2});
    assign d1_acc     = widen(d1_s2);
    assign hv1_acc    = widen(hv1_s2);
    assign hv2_acc    = widen(hv2_s2);

    always_ff @(posedge clk) begin
      if (stage_valid[2]) begin
        kind_s3     <= kind_s2;
        centre_s3   <= centre_s2;
        green_a_s3  <= (centre_acc <<< 3) + (hv1_acc <<< 2);
        green_b_s3  <= hv2_acc <<< 1;
        centre10_s3 <= (centre_acc <<< 3) + (centre_acc <<< 1);
        centre12_s3 <= (centre_acc <<< 3) + (centre_acc <<< 2);
        row_a_s3    <= (h1_acc <<< 3) - (h2_acc <<< 1);
        row_b_s3    <= v2_acc - (d1_acc <<< 1);
        col_a_s3    <= (v1_acc <<< 3) - (v2_acc <<< 1);
        col_b_s3    <= h2_acc - (d1_acc <<< 1);
        diag_a_s3   <= d1_acc <<< 2;
        diag_b_s3   <= (hv2_acc <<< 1) + hv2_acc;
      end
    end

    // S4: PARTIAL FILTERS
    always_ff @(posedge clk) begin
      if (stage_valid[3]) begin
        kind_s4     <= kind_s3;
        centre_s4   <= centre_s3;
        green_s4    <= green_a_s3 - green_b_s3;
        centre10_s4 <= centre10_s3;
        centre12_s4 <= centre12_s3;
        row_s4      <= row_a_s3 + row_b_s3;
        col_s4      <= col_a_s3 + col_b_s3;
        diag_s4     <= diag_a_s3 - diag_b_s3;
      end
    end

    // S5: FILTERS
    always_ff @(posedge clk) begin
      if (stage_valid[4]) begin
        kind_s5   <= kind_s4;
        centre_s5 <= centre_s4;
        green_s5  <= green_s4;
        row_s5    <= centre10_s4 + row_s4;
        col_s5    <= centre10_s4 + col_s4;
        diag_s5   <= centre12_s4 + diag_s4;
      end
    end

    // S6: CHANNEL SELECT AND ROUNDING BIAS
    acc_t own;
    acc_t bias;

    assign own  = widen({2'b00, centre_s5}) <<< FRAC_W;
    assign bias = acc_t'(1) <<< (FRAC_W - 1);

    always_ff @(posedge clk) begin
      if (stage_valid[5]) begin
        red_s6   <= ((kind_s5 == CENTRE_R) ? own
                   : (kind_s5 == CENTRE_B) ? diag_s5
                   : (kind_s5 == CENTRE_GR) ? row_s5 : col_s5) + bias;
        green_s6 <= ((kind_s5 == CENTRE_GR || kind_s5 == CENTRE_GB) ? own : green_s5) + bias;
        blue_s6  <= ((kind_s5 == CENTRE_B) ? own
                   : (kind_s5 == CENTRE_R) ? diag_s5
                   : (kind_s5 == CENTRE_GB) ? row_s5 : col_s5) + bias;
      end
    end

    // S7: SCALE AND CLAMP
    function automatic lin_t clamp(input acc_t sum);
      acc_t scaled;
      scaled = sum >>> FRAC_W;
      if (scaled < 0) return '0;
      if (scaled > acc_t'(LIN_MAX)) return LIN_MAX;
      return lin_t'(scaled);
    endfunction

    always_ff @(posedge clk) begin
      if (stage_valid[6]) begin
        out_s7.r <= clamp(red_s6);
        out_s7.g <= clamp(green_s6);
        out_s7.b <= clamp(blue_s6);
      end
    end

    // S8 TO S10: BAYER RESULT WAITS FOR THE RGB-IR PATH
    rgb_lin_t  out_s8;
    rgb_lin_t  out_s9;
    rgb_lin_t  out_s10;
    rgbi_lin_t rgbir_s10;
    logic      rgbir_frame_s10;
    logic      ir_site_s10;
    rgbi_lin_t out_s11;
    logic      rgbir_frame_s11;
    logic      ir_site_s11;

    always_ff @(posedge clk) begin
      if (stage_valid[7]) out_s8 <= out_s7;
      if (stage_valid[8]) out_s9 <= out_s8;
      if (stage_valid[9]) out_s10 <= out_s9;
    end

    // RGB-IR PATH
    tap_t [4:0][4:0] lane_tap;

    for (genvar row = 0; row < 5; row++) begin : g_row
      assign lane_tap[row] = win_tap[row][COL+2:COL-2];
    end

    da_demosaic_rgbir u_rgbir (
        .clk        (clk),
        .stage_valid(stage_valid[9:0]),
        .frame      (frame_cfg),
        .tap        (lane_tap),
        .row_phase  (win_info.row_phase),
        .col_phase  (win_info.col_phase + 2'(lane)),
        .row_outside(win_info.row_outside),
        .col_outside(win_info.col_outside[lane]),
        .out_px     (rgbir_s10),
        .out_rgbir  (rgbir_frame_s10),
        .out_ir_site(ir_site_s10)
    );

    // S11: FRAME KIND
    always_ff @(posedge clk) begin
      if (stage_valid[10]) begin
        if (rgbir_frame_s10) begin
          out_s11 <= rgbir_s10;
        end else begin
          out_s11 <= '{r: out_s10.r, g: out_s10.g, b: out_s10.b, ir: '0, ir_saturated: 1'b0};
        end
        rgbir_frame_s11 <= rgbir_frame_s10;
        ir_site_s11     <= ir_site_s10;
      end
    end

    assign lane_out[lane]     = out_s11;
    assign lane_rgbir[lane]   = rgbir_frame_s11;
    assign lane_ir_site[lane] = ir_site_s11;
  end

  // OUTPUT BUFFER
  // Rows with IR sites hold one per beat, in lane 0 or lane 1.
  rgbi_beat_t buffer_in_beat;

  assign buffer_in_beat.mark     = stage_info[STAGES].mark;
  assign buffer_in_beat.stamp    = stage_info[STAGES].stamp;
  assign buffer_in_beat.px       = lane_out;
  assign buffer_in_beat.ir.valid = |(lane_rgbir & lane_ir_site);
  assign buffer_in_beat.ir.value = lane_ir_site[0] ? lane_out[0].ir : lane_out[1].ir;

  da_elastic #(
      .WIDTH($bits(rgbi_beat_t)),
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
