// Spatial denoiser: edge-preserving 5 x 5 filter over same-colour Bayer taps.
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
    input frame_cfg_t [1:0] regs_all_frame,
    input sdn_cfg_t   [1:0] regs_sdn_cfg,
    input sdn_lut_t   [1:0] regs_sdn_lut,

    // BEATS
    input  logic      merge_sdn_valid,
    input  hdr_beat_t merge_sdn_beat,
    output logic      sdn_merge_ready,
    output logic      sdn_dms_valid,
    output hdr_beat_t sdn_dms_beat,
    input  logic      dms_sdn_ready,

    output store_events_t sdn_regs_store,
    output ecc_status_t   sdn_regs_buffer
);

  localparam int unsigned TAPS = 9;  // same-colour taps, row-major, centre at 4
  localparam int unsigned CENTRE = 4;
  localparam int unsigned DIRECTIONS = 4;
  localparam int unsigned STAGES = 11;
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
      .in_valid   (merge_sdn_valid),
      .in_ready   (sdn_merge_ready),
      .in_beat    (merge_sdn_beat),
      .out_room   (buffer_room),
      .out_reserve(buffer_reserve),
      .out_valid  (win_valid),
      .out_window (win_window),
      .out_info   (win_info),
      .out_events (sdn_regs_store),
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

  // Settings of the frame that the beat belongs to.
  logic frame_enable;
  logic frame_bank;

  assign frame_enable = regs_sdn_cfg[win_info.stamp.ctx].enable;
  assign frame_bank   = win_info.stamp.bank[TBL_SDN];

  // FILTER PER LANE
  hdr_t [LANES-1:0] lane_out;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    hdr_t                        centre_s1;
    logic                        bypass_s1;
    weight_t                     weight_s1;
    lin_t       [      TAPS-1:0] tap_s1;

    hdr_t                        centre_s2;
    logic                        bypass_s2;
    weight_t                     weight_s2;
    lin_t                        level_s2;
    diff_t      [      TAPS-1:0] diff_s2;
    pair_t      [DIRECTIONS-1:0] pair_s2;

    hdr_t                        centre_s3;
    logic                        bypass_s3;
    weight_t                     weight_s3;
    lin_t                        level_s3;
    grad_t      [DIRECTIONS-1:0] grad_s3;
    pair_t      [DIRECTIONS-1:0] pair_s3;

    hdr_t                        centre_s4;
    logic                        bypass_s4;
    weight_t                     weight_s4;
    lin_t                        level_s4;
    grad_t      [           1:0] grad_s4;
    pair_t      [           1:0] pair_s4;

    hdr_t                        centre_s5;
    logic                        bypass_s5;
    weight_t                     weight_s5;
    lin_t                        level_s5;
    pair_t                       pair_s5;

    hdr_t                        centre_s6;
    logic                        bypass_s6;
    weight_t                     weight_s6;
    lin_t                        level_s6;
    delta_t                      delta_s6;

    hdr_t                        centre_s7;
    logic                        bypass_s7;
    lin_t                        level_s7;
    high_prod_t                  high_s7;
    low_prod_t                   low_s7;

    hdr_t                        centre_s8;
    logic                        bypass_s8;
    lin_t                        level_s8;
    prod_t                       prod_s8;

    hdr_t                        centre_s9;
    logic                        bypass_s9;
    wide_t                       value_s9;

    hdr_t                        centre_s10;
    logic                        bypass_s10;
    wide_t                       value_s10;
    lead_t                       lead_s10;

    hdr_t                        out_s11;

    // S1: LINEAR TAPS, STRENGTH
    hdr_t       [      TAPS-1:0] taps;
    lin_t                        centre_level;
    weight_t                     entry;

    always_comb begin
      for (int unsigned tap = 0; tap < TAPS; tap++) begin
        taps[tap] = win_window[2*(tap/3)][lane+2*(tap%3)];
      end
    end

    assign centre_level = hdr_to_lin(taps[CENTRE]);
    assign entry = regs_sdn_lut[frame_bank][taps[CENTRE].exponent];

    always_ff @(posedge clk) begin
      if (stage_valid[0]) begin
        centre_s1 <= taps[CENTRE];
        bypass_s1 <= !frame_enable || (taps[CENTRE].cls == CLS_SATURATED)
                     || (taps[CENTRE].cls == CLS_INVALID);
        weight_s1 <= (entry > WEIGHT_MAX) ? WEIGHT_MAX : entry;
        for (int unsigned tap = 0; tap < TAPS; tap++) begin
          tap_s1[tap] <= (taps[tap].cls == CLS_INVALID) ? centre_level : hdr_to_lin(taps[tap]);
        end
      end
    end

    // S2: DIFFERENCES AND PAIR SUMS
    always_ff @(posedge clk) begin
      if (stage_valid[1]) begin
        centre_s2 <= centre_s1;
        bypass_s2 <= bypass_s1;
        weight_s2 <= weight_s1;
        level_s2  <= tap_s1[CENTRE];
        for (int unsigned tap = 0; tap < TAPS; tap++) begin
          diff_s2[tap] <= diff_t'(tap_s1[tap]) - diff_t'(tap_s1[CENTRE]);
        end
        for (int unsigned dir = 0; dir < DIRECTIONS; dir++) begin
          pair_s2[dir] <= pair_t'(tap_s1[TAP_A[dir]]) + pair_t'(tap_s1[TAP_B[dir]]);
        end
      end
    end

    // S3: GRADIENTS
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
      if (stage_valid[2]) begin
        centre_s3 <= centre_s2;
        bypass_s3 <= bypass_s2;
        weight_s3 <= weight_s2;
        level_s3  <= level_s2;
        pair_s3   <= pair_s2;
        for (int unsigned dir = 0; dir < DIRECTIONS; dir++) begin
          grad_s3[dir] <= gradient(diff_s2[TAP_A[dir]], diff_s2[TAP_B[dir]]);
        end
      end
    end

    // S4: LEAST GRADIENT OF EACH PAIR OF DIRECTIONS
    always_ff @(posedge clk) begin
      if (stage_valid[3]) begin
        centre_s4 <= centre_s3;
        bypass_s4 <= bypass_s3;
        weight_s4 <= weight_s3;
        level_s4  <= level_s3;
        for (int unsigned half = 0; half < 2; half++) begin
          if (grad_s3[2*half] <= grad_s3[2*half+1]) begin
            grad_s4[half] <= grad_s3[2*half];
            pair_s4[half] <= pair_s3[2*half];
          end else begin
            grad_s4[half] <= grad_s3[2*half+1];
            pair_s4[half] <= pair_s3[2*half+1];
          end
        end
      end
    end

    // S5: LEAST GRADIENT
    always_ff @(posedge clk) begin
      if (stage_valid[4]) begin
        centre_s5 <= centre_s4;
        bypass_s5 <= bypass_s4;
        weight_s5 <= weight_s4;
        level_s5  <= level_s4;
        pair_s5   <= (grad_s4[0] <= grad_s4[1]) ? pair_s4[0] : pair_s4[1];
      end
    end

    // S6: DISTANCE TO THE DIRECTIONAL MEAN
    always_ff @(posedge clk) begin
      if (stage_valid[5]) begin
        centre_s6 <= centre_s5;
        bypass_s6 <= bypass_s5;
        weight_s6 <= weight_s5;
        level_s6  <= level_s5;
        delta_s6  <= delta_t'(pair_s5) - (delta_t'(level_s5) <<< 1);
      end
    end

    // S7: PARTIAL PRODUCTS
    logic signed [ HIGH_W-1:0] delta_high;
    logic        [SPLIT_W-1:0] delta_low;
    logic signed [ WEIGHT_W:0] weight_signed;

    assign delta_high    = $signed(delta_s6[DELTA_W-1:SPLIT_W]);
    assign delta_low     = $unsigned(delta_s6[SPLIT_W-1:0]);
    assign weight_signed = $signed({1'b0, weight_s6});

    always_ff @(posedge clk) begin
      if (stage_valid[6]) begin
        centre_s7 <= centre_s6;
        bypass_s7 <= bypass_s6;
        level_s7  <= level_s6;
        high_s7   <= high_prod_t'(delta_high) * high_prod_t'(weight_signed);
        low_s7    <= low_prod_t'(delta_low) * low_prod_t'(weight_s6);
      end
    end

    // S8: PRODUCT
    always_ff @(posedge clk) begin
      if (stage_valid[7]) begin
        centre_s8 <= centre_s7;
        bypass_s8 <= bypass_s7;
        level_s8  <= level_s7;
        prod_s8   <= (prod_t'(high_s7) <<< SPLIT_W) + prod_t'({1'b0, low_s7});
      end
    end

    // S9: BLEND IN U20.14
    always_ff @(posedge clk) begin
      if (stage_valid[8]) begin
        centre_s9 <= centre_s8;
        bypass_s9 <= bypass_s8;
        value_s9  <= wide_t'(prod_t'(lin_to_wide(level_s8)) + prod_s8);
      end
    end

    // S10: LEADING ONE
    always_ff @(posedge clk) begin
      if (stage_valid[9]) begin
        centre_s10 <= centre_s9;
        bypass_s10 <= bypass_s9;
        value_s10  <= value_s9;
        lead_s10   <= wide_lead(value_s9);
      end
    end

    // S11: ROUND TO A SAMPLE
    always_ff @(posedge clk) begin
      if (stage_valid[10]) begin
        out_s11 <= bypass_s10 ? centre_s10 : wide_round(value_s10, lead_s10, centre_s10.cls);
      end
    end

    assign lane_out[lane] = out_s11;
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
