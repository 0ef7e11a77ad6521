// Spatial denoiser: edge-preserving 5 x 5 filter over same-colour mosaic taps.
module da_sdn
  import da_pkg::*;
  import da_window_pkg::*;
#(
    parameter int unsigned BUFFER_DEPTH = 32
) (
    input  logic clk,
    input  logic rst_n,
    input  logic ctrl_all_abort,
    output logic sdn_ctrl_idle,

    // SETTINGS
    input frame_cfg_t [            1:0] regs_all_frame,
    input sdn_cfg_t   [            1:0] regs_sdn_cfg,
    input sdn_lut_t   [TABLE_BANKS-1:0] regs_sdn_lut,

    // BEATS
    input  logic      tnr_sdn_valid,
    input  hdr_beat_t tnr_sdn_beat,
    output logic      sdn_tnr_ready,
    output logic      sdn_dms_valid,
    output hdr_beat_t sdn_dms_beat,
    input  logic      dms_sdn_ready,

    output store_events_t sdn_regs_store,
    output ecc_status_t   sdn_regs_buffer
);

  localparam int unsigned TAPS = 9;  // same-colour taps, row-major, centre at 4
  localparam int unsigned CENTRE = 4;
  localparam int unsigned DIRECTIONS = 4;
  localparam int unsigned BLEND_STAGE = 8;
  localparam int unsigned STAGES = BLEND_STAGE + SAMPLE_ENC_LAT;
  localparam int unsigned CREDIT_LOOP = LINE_STORE_LAT + STAGES + 5;  // issue to credit return
  localparam int unsigned DIFF_W = LIN_W + 1;  // tap minus centre
  localparam int unsigned GRAD_W = LIN_W + 1;
  localparam int unsigned PAIR_W = LIN_W + 1;  // sum of two taps
  localparam int unsigned DELTA_W = LIN_W + 2;  // pair sum minus twice the centre
  localparam int unsigned SPLIT_W = 14;  // low part of the split multiply
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned HIGH_W = DELTA_W - SPLIT_W;
  localparam int unsigned PROD_W = DELTA_W + WEIGHT_W + 1;
  localparam int unsigned EXPONENTS = 16;
  localparam logic [WEIGHT_W-1:0] WEIGHT_MAX = 8'd128;

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [GRAD_W-1:0] grad_t;
  typedef logic [PAIR_W-1:0] pair_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic [WEIGHT_W-1:0] weight_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [HIGH_W+WEIGHT_W:0] high_prod_t;
  typedef logic [SPLIT_W+WEIGHT_W-1:0] low_prod_t;
  typedef logic [$clog2(EXPONENTS)-1:0] exponent_t;

  // Tap pairs per direction: horizontal, vertical, down-right, up-right.
  localparam int unsigned TAP_A[DIRECTIONS] = '{3, 1, 0, 2};
  localparam int unsigned TAP_B[DIRECTIONS] = '{5, 7, 8, 6};

  // Lowest W that rounds to exponent e, for e = 1 .. 15. The first lies halfway between the last
  // exponent-0 code and 2^19, the others halfway below 2^(e + 18).
  typedef wide_t [EXPONENTS-1:1] exponent_floor_t;

  function automatic exponent_floor_t exponent_floors();
    exponent_floor_t floors;
    wide_t           last_small;
    last_small = wide_t'(da_sample_table_pkg::BASE[da_sample_table_pkg::SEGMENTS-1])
        + (wide_t'(da_sample_table_pkg::SEGMENT_CODES) - wide_t'(1))
        * wide_t'(da_sample_table_pkg::STEP[da_sample_table_pkg::SEGMENTS-1]);
    floors[1] = (last_small + (wide_t'(1) << 19) + 1'b1) >> 1;
    for (int exponent = 2; exponent < EXPONENTS; exponent++) begin
      floors[exponent] = (wide_t'(1) << (exponent + 18)) - (wide_t'(1) << (exponent + 5));
    end
    return floors;
  endfunction

  localparam exponent_floor_t EXPONENT_FLOOR = exponent_floors();

  function automatic exponent_t rounded_exponent(input wide_t value);
    exponent_t exponent;
    exponent = '0;
    for (int step = 1; step < EXPONENTS; step++) begin
      if (value >= EXPONENT_FLOOR[step]) exponent = exponent_t'(step);
    end
    return exponent;
  endfunction

  // WINDOW
  logic                 win_valid;
  tap_t      [4:0][5:0] win_tap;
  /* verilator lint_off UNUSEDSIGNAL */  // no column goes with the beats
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
      .in_valid       (tnr_sdn_valid),
      .in_ready       (sdn_tnr_ready),
      .in_beat        (tnr_sdn_beat),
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
      .out_events     (sdn_regs_store),
      .idle           (window_idle)
  );

  if (BUFFER_DEPTH < CREDIT_LOOP) begin : gen_shallow_buffer
    $error(
        "da_sdn: output buffer of %0d beats under a credit loop of %0d cycles",
        BUFFER_DEPTH,
        CREDIT_LOOP
    );
  end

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

  // The encoders move whenever a window is inside them, which keeps every window at the fixed
  // latency.
  logic encode_advance;

  assign encode_advance = |stage_valid[BLEND_STAGE+:SAMPLE_ENC_LAT];

  // Settings of the frame that the beat belongs to.
  logic              frame_enable;
  table_bank_t       frame_bank;
  frame_cfg_t        frame;
  logic        [1:0] tile_by_ctx;  // 4x4 RGB-IR
  logic              frame_tile;

  assign frame_enable = regs_sdn_cfg[win_info.stamp.ctx].enable;
  assign frame_bank   = table_bank(win_info.stamp, TBL_SDN);
  assign frame        = regs_all_frame[win_info.stamp.ctx];
  assign frame_tile   = tile_by_ctx[win_info.stamp.ctx];

  // The pattern is registered because it selects the taps ahead of the first adders, and the
  // settings arrive late at the ports. A context is filled long before its frame gets here.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_by_ctx <= '0;
    end else begin
      for (int ctx = 0; ctx < 2; ctx++) begin
        tile_by_ctx[ctx] <= regs_all_frame[ctx].pattern == PATTERN_RGBIR_4;
      end
    end
  end

  // FILTER PER LANE
  hdr_t [LANES-1:0] lane_out;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    px_class_e                   class_s1;
    logic                        diagonal_s1;
    weight_t                     weight_s1;
    wide_t                       base_s1;
    diff_t      [      TAPS-1:0] diff_s1;
    pair_t      [DIRECTIONS-1:0] pair_s1;

    px_class_e                   class_s2;
    logic                        diagonal_s2;
    weight_t                     weight_s2;
    wide_t                       base_s2;
    grad_t      [DIRECTIONS-1:0] grad_s2;
    pair_t      [DIRECTIONS-1:0] pair_s2;

    px_class_e                   class_s3;
    logic                        diagonal_s3;
    weight_t                     weight_s3;
    wide_t                       base_s3;
    grad_t      [           1:0] grad_s3;
    pair_t      [           1:0] pair_s3;

    px_class_e                   class_s4;
    weight_t                     weight_s4;
    wide_t                       base_s4;
    pair_t                       pair_s4;

    px_class_e                   class_s5;
    weight_t                     weight_s5;
    wide_t                       base_s5;
    delta_t                      delta_s5;

    px_class_e                   class_s6;
    wide_t                       base_s6;
    high_prod_t                  high_s6;
    low_prod_t                   low_s6;

    px_class_e                   class_s7;
    wide_t                       base_s7;
    prod_t                       prod_s7;

    px_class_e                   class_s8;
    wide_t                       value_s8;

    // STRENGTH AND BYPASS
    // A bypassed pixel blends with weight 0 from its own W, so the encoder gives back the centre
    // sample. A concealed centre has no code, so it counts as the sample its W rounds to.
    tap_t       [      TAPS-1:0] taps;
    tap_t                        centre;
    colour_e                     channel;
    logic                        diagonal;
    weight_t                     entry;
    logic                        bypass;
    lin_t       [      TAPS-1:0] tap_value;

    // In 4x4 frames the edge mirror can land on the other of R and B, so a tap outside the frame
    // takes its partner through the centre. Near a corner the partner of a diagonal tap can be
    // outside too, and then only the outside coordinate is mirrored about the centre.
    always_comb begin
      for (int unsigned tap = 0; tap < TAPS; tap++) begin
        logic row_out;
        logic col_out;
        logic partner_out;
        logic mirror_row;
        logic mirror_col;
        row_out = win_info.row_outside[2*(tap/3)];
        col_out = win_info.col_outside[lane][2*(tap%3)];
        partner_out = win_info.row_outside[2*(2-tap/3)] || win_info.col_outside[lane][2*(2-tap%3)];
        mirror_row = frame_tile && (row_out || (col_out && !partner_out));
        mirror_col = frame_tile && (col_out || (row_out && !partner_out));
        if (mirror_row && mirror_col) begin
          taps[tap] = win_tap[2*(2-tap/3)][lane+2*(2-tap%3)];
        end else if (mirror_row) begin
          taps[tap] = win_tap[2*(2-tap/3)][lane+2*(tap%3)];
        end else if (mirror_col) begin
          taps[tap] = win_tap[2*(tap/3)][lane+2*(2-tap%3)];
        end else begin
          taps[tap] = win_tap[2*(tap/3)][lane+2*(tap%3)];
        end
      end
    end

    // R and B centres of a 4x4 frame have same-channel taps on the diagonals only.
    assign channel = site_channel(frame, win_info.row_phase, win_info.col_phase + 2'(lane));
    assign diagonal = frame_tile && (channel == CH_R || channel == CH_B);

    assign centre = taps[CENTRE];
    assign entry = regs_sdn_lut[frame_bank][rounded_exponent(centre.wide)];

    // A zero strength bypasses too, because the filter on L would move an exponent-0 centre by
    // the rounding of L although the blend leaves it where it is.
    assign bypass = !frame_enable || (entry == '0) || (centre.cls == CLS_SATURATED)
                    || (centre.cls == CLS_INVALID);

    always_comb begin
      for (int unsigned tap = 0; tap < TAPS; tap++) begin
        tap_value[tap] = (taps[tap].cls == CLS_INVALID) ? centre.lin : taps[tap].lin;
      end
    end

    // S1: DIFFERENCES AND PAIR SUMS
    always_ff @(posedge clk) begin
      if (stage_valid[0]) begin
        class_s1    <= centre.cls;
        diagonal_s1 <= diagonal;
        weight_s1 <= bypass ? '0 : (entry > WEIGHT_MAX) ? WEIGHT_MAX : entry;
        base_s1   <= bypass ? centre.wide : {centre.lin, GUARD_W'(0)};
        for (int unsigned tap = 0; tap < TAPS; tap++) begin
          diff_s1[tap] <= diff_t'(tap_value[tap]) - diff_t'(tap_value[CENTRE]);
        end
        for (int unsigned dir = 0; dir < DIRECTIONS; dir++) begin
          pair_s1[dir] <= pair_t'(tap_value[TAP_A[dir]]) + pair_t'(tap_value[TAP_B[dir]]);
        end
      end
    end

    // S2: GRADIENTS
    // A negative difference is inverted here and its missing one is added in
    // the same sum, so that no stage holds two carry chains.
    function automatic grad_t gradient(input diff_t first, input diff_t second);
      grad_t first_bits;
      grad_t second_bits;
      first_bits  = $unsigned(first);
      second_bits = $unsigned(second);
      return (first_bits ^ {GRAD_W{first_bits[GRAD_W-1]}}) + (second_bits ^ {GRAD_W{second_bits[GRAD_W-1]}})
             + grad_t'(first_bits[GRAD_W-1]) + grad_t'(second_bits[GRAD_W-1]);
    endfunction

    always_ff @(posedge clk) begin
      if (stage_valid[1]) begin
        class_s2    <= class_s1;
        diagonal_s2 <= diagonal_s1;
        weight_s2 <= weight_s1;
        base_s2   <= base_s1;
        pair_s2   <= pair_s1;
        for (int unsigned dir = 0; dir < DIRECTIONS; dir++) begin
          grad_s2[dir] <= gradient(diff_s1[TAP_A[dir]], diff_s1[TAP_B[dir]]);
        end
      end
    end

    // S3: LEAST GRADIENT OF EACH PAIR OF DIRECTIONS
    always_ff @(posedge clk) begin
      if (stage_valid[2]) begin
        class_s3    <= class_s2;
        diagonal_s3 <= diagonal_s2;
        weight_s3 <= weight_s2;
        base_s3   <= base_s2;
        for (int unsigned half = 0; half < 2; half++) begin
          if (grad_s2[2*half] <= grad_s2[2*half+1]) begin
            grad_s3[half] <= grad_s2[2*half];
            pair_s3[half] <= pair_s2[2*half];
          end else begin
            grad_s3[half] <= grad_s2[2*half+1];
            pair_s3[half] <= pair_s2[2*half+1];
          end
        end
      end
    end

    // S4: LEAST GRADIENT
    always_ff @(posedge clk) begin
      if (stage_valid[3]) begin
        class_s4  <= class_s3;
        weight_s4 <= weight_s3;
        base_s4   <= base_s3;
        pair_s4   <= (!diagonal_s3 && grad_s3[0] <= grad_s3[1]) ? pair_s3[0] : pair_s3[1];
      end
    end

    // S5: DISTANCE TO THE DIRECTIONAL MEAN
    lin_t level_s4;

    assign level_s4 = base_s4[WIDE_W-1:GUARD_W];

    always_ff @(posedge clk) begin
      if (stage_valid[4]) begin
        class_s5  <= class_s4;
        weight_s5 <= weight_s4;
        base_s5   <= base_s4;
        delta_s5  <= delta_t'(pair_s4) - (delta_t'(level_s4) <<< 1);
      end
    end

    // S6: PARTIAL PRODUCTS
    logic signed [ HIGH_W-1:0] delta_high;
    logic        [SPLIT_W-1:0] delta_low;
    logic signed [ WEIGHT_W:0] weight_signed;

    assign delta_high    = $signed(delta_s5[DELTA_W-1:SPLIT_W]);
    assign delta_low     = $unsigned(delta_s5[SPLIT_W-1:0]);
    assign weight_signed = $signed({1'b0, weight_s5});

    always_ff @(posedge clk) begin
      if (stage_valid[5]) begin
        class_s6 <= class_s5;
        base_s6  <= base_s5;
        high_s6  <= high_prod_t'(delta_high) * high_prod_t'(weight_signed);
        low_s6   <= low_prod_t'(delta_low) * low_prod_t'(weight_s5);
      end
    end

    // S7: PRODUCT
    always_ff @(posedge clk) begin
      if (stage_valid[6]) begin
        class_s7 <= class_s6;
        base_s7  <= base_s6;
        prod_s7  <= (prod_t'(high_s6) <<< SPLIT_W) + prod_t'({1'b0, low_s6});
      end
    end

    // S8: BLEND IN U20.14, THEN ROUND TO A SAMPLE
    always_ff @(posedge clk) begin
      if (stage_valid[7]) begin
        class_s8 <= class_s7;
        value_s8 <= wide_t'(prod_t'({1'b0, base_s7}) + prod_s7);
      end
    end

    da_sample_enc u_enc (
        .clk       (clk),
        .advance   (encode_advance),
        .in_value  (value_s8),
        .in_cls    (class_s8),
        .out_sample(lane_out[lane])
    );
  end

  // OUTPUT BUFFER
  hdr_beat_t buffer_in_beat;

  assign buffer_in_beat.mark  = stage_info[STAGES].mark;
  assign buffer_in_beat.stamp = stage_info[STAGES].stamp;
  assign buffer_in_beat.px    = lane_out;

  da_elastic #(
      .WIDTH($bits(hdr_beat_t)),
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
      .out_valid    (sdn_dms_valid),
      .out_ready    (dms_sdn_ready),
      .out_data     (sdn_dms_beat),
      .corrected    (sdn_regs_buffer.corrected),
      .uncorrectable(sdn_regs_buffer.uncorrectable)
  );

  assign sdn_ctrl_idle = window_idle && buffer_idle;

endmodule
