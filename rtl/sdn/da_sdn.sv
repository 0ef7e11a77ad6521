// Spatial denoiser: edge-preserving 5 x 5 filter over same-colour Bayer taps.
module da_sdn
  import da_pkg::*;
  import da_window_pkg::*;
#(
    parameter int unsigned BUFFER_DEPTH = 40
) (
    input  logic clk,
    input  logic rst_n,
    input  logic ctrl_all_abort,
    output logic sdn_ctrl_idle,

    // SETTINGS
    input frame_cfg_t [1:0] regs_all_frame,
    input sdn_cfg_t   [1:0] regs_sdn_cfg,
    input sdn_lut_t   [1:0] regs_sdn_lut,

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
  localparam int unsigned TAP_ROWS = 3;  // window rows 0, 2 and 4
  localparam int unsigned DECODED_STAGE = SAMPLE_DEC_LAT;
  localparam int unsigned BLEND_STAGE = DECODED_STAGE + 8;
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
  localparam logic [WEIGHT_W-1:0] WEIGHT_MAX = 8'd128;

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [GRAD_W-1:0] grad_t;
  typedef logic [PAIR_W-1:0] pair_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic [WEIGHT_W-1:0] weight_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [HIGH_W+WEIGHT_W:0] high_prod_t;
  typedef logic [SPLIT_W+WEIGHT_W-1:0] low_prod_t;

  // Tap pairs per direction: horizontal, vertical, down-right, up-right.
  localparam int unsigned TAP_A[DIRECTIONS] = '{3, 1, 0, 2};
  localparam int unsigned TAP_B[DIRECTIONS] = '{5, 7, 8, 6};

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
      .in_valid   (tnr_sdn_valid),
      .in_ready   (sdn_tnr_ready),
      .in_beat    (tnr_sdn_beat),
      .out_room   (buffer_room),
      .out_reserve(buffer_reserve),
      .out_valid  (win_valid),
      .out_window (win_window),
      .out_info   (win_info),
      .out_events (sdn_regs_store),
      .idle       (window_idle)
  );

  if (BUFFER_DEPTH < CREDIT_LOOP) begin : gen_shallow_buffer
    $error("da_sdn: output buffer of %0d beats under a credit loop of %0d cycles", BUFFER_DEPTH,
           CREDIT_LOOP);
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

  // The decoders and encoders move whenever a window is inside them, which keeps every window at
  // the fixed latency.
  logic decode_advance;
  logic encode_advance;

  assign decode_advance = |stage_valid[0+:SAMPLE_DEC_LAT];
  assign encode_advance = |stage_valid[BLEND_STAGE+:SAMPLE_ENC_LAT];

  // Settings of the frame that the beat belongs to.
  logic frame_enable;
  logic frame_bank;

  assign frame_enable = regs_sdn_cfg[win_info.stamp.ctx].enable;
  assign frame_bank   = win_info.stamp.bank[TBL_SDN];

  // LINEAR TAPS
  // Both lanes share the same-colour rows 0, 2 and 4 of the window, so every column is decoded
  // once.
  lin_t [TAP_ROWS-1:0][WIN_COLS-1:0] tap_level;

  for (genvar row = 0; row < TAP_ROWS; row++) begin : g_tap_row
    for (genvar column = 0; column < WIN_COLS; column++) begin : g_tap_column
      /* verilator lint_off UNUSEDSIGNAL */
      wide_t tap_wide;  // the filter works on L
      /* verilator lint_on UNUSEDSIGNAL */

      da_sample_dec u_dec (
          .clk      (clk),
          .advance  (decode_advance),
          .in_sample(win_window[2*row][column]),
          .out_wide (tap_wide),
          .out_lin  (tap_level[row][column])
      );
    end
  end

  // FILTER PER LANE
  hdr_t [LANES-1:0] lane_out;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // Per-pixel state beside the decoders
    typedef struct packed {
      hdr_t                centre;
      logic                bypass;
      weight_t             weight;
      logic [TAPS-1:0]     invalid;  // taps of class invalid
    } side_t;

    typedef struct packed {
      hdr_t centre;
      logic bypass;
    } kept_t;

    side_t      [DECODED_STAGE:1] side_pipe;

    hdr_t                        centre_s4;
    logic                        bypass_s4;
    weight_t                     weight_s4;
    lin_t                        level_s4;
    diff_t      [      TAPS-1:0] diff_s4;
    pair_t      [DIRECTIONS-1:0] pair_s4;

    hdr_t                        centre_s5;
    logic                        bypass_s5;
    weight_t                     weight_s5;
    lin_t                        level_s5;
    grad_t      [DIRECTIONS-1:0] grad_s5;
    pair_t      [DIRECTIONS-1:0] pair_s5;

    hdr_t                        centre_s6;
    logic                        bypass_s6;
    weight_t                     weight_s6;
    lin_t                        level_s6;
    grad_t      [           1:0] grad_s6;
    pair_t      [           1:0] pair_s6;

    hdr_t                        centre_s7;
    logic                        bypass_s7;
    weight_t                     weight_s7;
    lin_t                        level_s7;
    pair_t                       pair_s7;

    hdr_t                        centre_s8;
    logic                        bypass_s8;
    weight_t                     weight_s8;
    lin_t                        level_s8;
    delta_t                      delta_s8;

    hdr_t                        centre_s9;
    logic                        bypass_s9;
    lin_t                        level_s9;
    high_prod_t                  high_s9;
    low_prod_t                   low_s9;

    hdr_t                        centre_s10;
    logic                        bypass_s10;
    lin_t                        level_s10;
    prod_t                       prod_s10;

    kept_t      [STAGES:BLEND_STAGE] out_pipe;  // beside the encoder
    wide_t                       value_s11;
    hdr_t                        rounded;

    // STRENGTH AND BYPASS
    hdr_t       [      TAPS-1:0] taps;
    weight_t                     entry;
    side_t                       side_s0;

    always_comb begin
      for (int unsigned tap = 0; tap < TAPS; tap++) begin
        taps[tap] = win_window[2*(tap/3)][lane+2*(tap%3)];
      end
    end

    assign entry = regs_sdn_lut[frame_bank][taps[CENTRE].exponent];

    // A zero strength bypasses too, because the filter on L would move an exponent-0 centre by
    // the rounding of L although the blend leaves it where it is.
    always_comb begin
      side_s0.centre = taps[CENTRE];
      side_s0.bypass = !frame_enable || (entry == '0) || (taps[CENTRE].cls == CLS_SATURATED)
                       || (taps[CENTRE].cls == CLS_INVALID);
      side_s0.weight = (entry > WEIGHT_MAX) ? WEIGHT_MAX : entry;
      for (int unsigned tap = 0; tap < TAPS; tap++) begin
        side_s0.invalid[tap] = taps[tap].cls == CLS_INVALID;
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid[0]) side_pipe[1] <= side_s0;
      for (int unsigned stage = 2; stage <= DECODED_STAGE; stage++) begin
        if (stage_valid[stage-1]) side_pipe[stage] <= side_pipe[stage-1];
      end
    end

    // S4: DIFFERENCES AND PAIR SUMS
    lin_t [TAPS-1:0] tap_value;

    always_comb begin
      for (int unsigned tap = 0; tap < TAPS; tap++) begin
        tap_value[tap] = side_pipe[DECODED_STAGE].invalid[tap]
            ? tap_level[CENTRE/3][lane+2*(CENTRE%3)] : tap_level[tap/3][lane+2*(tap%3)];
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid[DECODED_STAGE]) begin
        centre_s4 <= side_pipe[DECODED_STAGE].centre;
        bypass_s4 <= side_pipe[DECODED_STAGE].bypass;
        weight_s4 <= side_pipe[DECODED_STAGE].weight;
        level_s4  <= tap_value[CENTRE];
        for (int unsigned tap = 0; tap < TAPS; tap++) begin
          diff_s4[tap] <= diff_t'(tap_value[tap]) - diff_t'(tap_value[CENTRE]);
        end
        for (int unsigned dir = 0; dir < DIRECTIONS; dir++) begin
          pair_s4[dir] <= pair_t'(tap_value[TAP_A[dir]]) + pair_t'(tap_value[TAP_B[dir]]);
        end
      end
    end

    // S5: GRADIENTS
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
      if (stage_valid[DECODED_STAGE+1]) begin
        centre_s5 <= centre_s4;
        bypass_s5 <= bypass_s4;
        weight_s5 <= weight_s4;
        level_s5  <= level_s4;
        pair_s5   <= pair_s4;
        for (int unsigned dir = 0; dir < DIRECTIONS; dir++) begin
          grad_s5[dir] <= gradient(diff_s4[TAP_A[dir]], diff_s4[TAP_B[dir]]);
        end
      end
    end

    // S6: LEAST GRADIENT OF EACH PAIR OF DIRECTIONS
    always_ff @(posedge clk) begin
      if (stage_valid[DECODED_STAGE+2]) begin
        centre_s6 <= centre_s5;
        bypass_s6 <= bypass_s5;
        weight_s6 <= weight_s5;
        level_s6  <= level_s5;
        for (int unsigned half = 0; half < 2; half++) begin
          if (grad_s5[2*half] <= grad_s5[2*half+1]) begin
            grad_s6[half] <= grad_s5[2*half];
            pair_s6[half] <= pair_s5[2*half];
          end else begin
            grad_s6[half] <= grad_s5[2*half+1];
            pair_s6[half] <= pair_s5[2*half+1];
          end
        end
      end
    end

    // S7: LEAST GRADIENT
    always_ff @(posedge clk) begin
      if (stage_valid[DECODED_STAGE+3]) begin
        centre_s7 <= centre_s6;
        bypass_s7 <= bypass_s6;
        weight_s7 <= weight_s6;
        level_s7  <= level_s6;
        pair_s7   <= (grad_s6[0] <= grad_s6[1]) ? pair_s6[0] : pair_s6[1];
      end
    end

    // S8: DISTANCE TO THE DIRECTIONAL MEAN
    always_ff @(posedge clk) begin
      if (stage_valid[DECODED_STAGE+4]) begin
        centre_s8 <= centre_s7;
        bypass_s8 <= bypass_s7;
        weight_s8 <= weight_s7;
        level_s8  <= level_s7;
        delta_s8  <= delta_t'(pair_s7) - (delta_t'(level_s7) <<< 1);
      end
    end

    // S9: PARTIAL PRODUCTS
    logic signed [ HIGH_W-1:0] delta_high;
    logic        [SPLIT_W-1:0] delta_low;
    logic signed [ WEIGHT_W:0] weight_signed;

    assign delta_high    = $signed(delta_s8[DELTA_W-1:SPLIT_W]);
    assign delta_low     = $unsigned(delta_s8[SPLIT_W-1:0]);
    assign weight_signed = $signed({1'b0, weight_s8});

    always_ff @(posedge clk) begin
      if (stage_valid[DECODED_STAGE+5]) begin
        centre_s9 <= centre_s8;
        bypass_s9 <= bypass_s8;
        level_s9  <= level_s8;
        high_s9   <= high_prod_t'(delta_high) * high_prod_t'(weight_signed);
        low_s9    <= low_prod_t'(delta_low) * low_prod_t'(weight_s8);
      end
    end

    // S10: PRODUCT
    always_ff @(posedge clk) begin
      if (stage_valid[DECODED_STAGE+6]) begin
        centre_s10 <= centre_s9;
        bypass_s10 <= bypass_s9;
        level_s10  <= level_s9;
        prod_s10   <= (prod_t'(high_s9) <<< SPLIT_W) + prod_t'({1'b0, low_s9});
      end
    end

    // S11: BLEND IN U20.14, THEN ROUND TO A SAMPLE
    always_ff @(posedge clk) begin
      if (stage_valid[DECODED_STAGE+7]) begin
        out_pipe[BLEND_STAGE] <= '{centre: centre_s10, bypass: bypass_s10};
        value_s11 <= wide_t'(prod_t'({level_s10, GUARD_W'(0)}) + prod_s10);
      end
      for (int unsigned stage = BLEND_STAGE + 1; stage <= STAGES; stage++) begin
        if (stage_valid[stage-1]) out_pipe[stage] <= out_pipe[stage-1];
      end
    end

    da_sample_enc u_enc (
        .clk       (clk),
        .advance   (encode_advance),
        .in_value  (value_s11),
        .in_cls    (out_pipe[BLEND_STAGE].centre.cls),
        .out_sample(rounded)
    );

    assign lane_out[lane] = out_pipe[STAGES].bypass ? out_pipe[STAGES].centre : rounded;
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
