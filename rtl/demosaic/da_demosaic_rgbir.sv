// RGB-IR interpolation of one lane from ring candidates of the 5 x 5 window.
module da_demosaic_rgbir
  import da_pkg::*;
  import da_window_pkg::*;
(
    input logic clk,

    input logic [9:0] stage_valid,  // beat in stage 0 to 9

    input frame_cfg_t            frame,
    input tap_t       [4:0][4:0] tap,          // [row][column], centre at [2][2]
    input logic       [1:0]      row_phase,
    input logic       [1:0]      col_phase,    // of this lane's centre
    input edge_taps_t            row_outside,
    input edge_taps_t            col_outside,

    output rgbi_lin_t out_px,      // stage 10
    output logic      out_rgbir,
    output logic      out_ir_site
);

  localparam int unsigned TAPS = 25;
  localparam int unsigned CENTRE = 12;
  localparam int unsigned RINGS = 5;
  localparam int unsigned ESTIMATORS = 3;  // one per channel other than the centre's
  localparam int unsigned SLOTS = 8;
  localparam int unsigned PAIR_W = LIN_W + 1;
  localparam int unsigned SUM_W = LIN_W + 3;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned Q_W = 30;
  localparam int unsigned HALF_W = 15;
  localparam int unsigned MEAN_SHIFT = 29;

  typedef logic [TAPS-1:0] tap_mask_t;
  typedef logic [RINGS-1:0] ring_mask_t;
  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [Q_W-1:0] q_t;
  typedef logic signed [PAIR_W:0] diff_t;

  typedef struct packed {
    logic saturated;
    lin_t lin;
  } value_t;

  // RINGS
  // Squared distances 1, 2, 4, 5 and 8, as masks over [row][column] taps.
  function automatic tap_mask_t ring_taps(input logic [2:0] ring);
    tap_mask_t mask;
    int distance;
    int rings[RINGS] = '{1, 2, 4, 5, 8};
    mask = '0;
    for (int p = 0; p < TAPS; p++) begin
      distance = (p / 5 - 2) * (p / 5 - 2) + (p % 5 - 2) * (p % 5 - 2);
      mask[p]  = distance == rings[ring];
    end
    return mask;
  endfunction

  localparam tap_mask_t RING_TAPS[RINGS] = '{
      ring_taps(3'd0),
      ring_taps(3'd1),
      ring_taps(3'd2),
      ring_taps(3'd3),
      ring_taps(3'd4)
  };

  // Ring 5 splits into the taps at |dy| = 1 (low) and at |dy| = 2 (high).
  localparam tap_mask_t RING5_LOW = tap_mask_t'((1 << 5) | (1 << 9) | (1 << 15) | (1 << 19));
  localparam tap_mask_t RING5_HIGH = tap_mask_t'((1 << 1) | (1 << 3) | (1 << 21) | (1 << 23));

  // Slots of a ring: pair A (wins a tie) in slots 0 and 1, pair B in 2 and 3.
  typedef int unsigned quad_t[4];
  localparam quad_t QUAD_RING1 = '{7, 17, 11, 13};
  localparam quad_t QUAD_RING2 = '{6, 18, 8, 16};
  localparam quad_t QUAD_RING4 = '{2, 22, 10, 14};
  localparam quad_t QUAD_LOW = '{5, 19, 9, 15};
  localparam quad_t QUAD_HIGH = '{1, 23, 3, 21};
  localparam quad_t QUAD_RING8 = '{0, 24, 4, 20};

  // Q[n] at 2^29, four times the Q[n] of the mean at 2^27 for n up to 4.
  function automatic q_t mean_factor(input logic [COUNT_W-1:0] count);
    case (count)
      COUNT_W'(1): return q_t'(1 << 29);
      COUNT_W'(2): return q_t'(1 << 28);
      COUNT_W'(3): return q_t'(178956972);
      COUNT_W'(4): return q_t'(1 << 27);
      COUNT_W'(5): return q_t'(107374183);
      COUNT_W'(6): return q_t'(89478486);
      COUNT_W'(7): return q_t'(76695845);
      COUNT_W'(8): return q_t'(1 << 26);
      default:     return '0;
    endcase
  endfunction

  function automatic colour_e estimator_channel(input colour_e own, input int unsigned estimator);
    return colour_e'(estimator + ((estimator >= int'(own)) ? 1 : 0));
  endfunction

  // S1: SITES AND POSITIONS
  logic      rgbir_s0;
  logic      tile_s0;
  colour_e   channel_s0  [TAPS];
  tap_mask_t outside_s0;
  tap_mask_t stranded_s0;

  assign rgbir_s0 = frame.pattern != PATTERN_BAYER;
  assign tile_s0  = frame.pattern == PATTERN_RGBIR_4;

  always_comb begin
    for (int p = 0; p < TAPS; p++) begin
      channel_s0[p] = site_channel(frame, row_phase + 2'(p / 5 + 2), col_phase + 2'(p % 5 + 2));
      outside_s0[p] = row_outside[p/5] || col_outside[p%5];
    end
    // 4x4 taps outside the frame whose partner is outside too
    for (int p = 0; p < TAPS; p++) begin
      stranded_s0[p] = tile_s0 && outside_s0[p] && outside_s0[TAPS-1-p];
    end
  end

  value_t     [      TAPS-1:0] tap_s1;
  value_t                      centre_s1;
  tap_mask_t                   valid_s1;
  colour_e                     own_s1;
  logic                        rgbir_s1;
  tap_mask_t  [ESTIMATORS-1:0] site_s1;
  tap_mask_t  [ESTIMATORS-1:0] placed_s1;  // sites left after the position rule
  ring_mask_t [ESTIMATORS-1:0] quad_s1;
  logic       [ESTIMATORS-1:0] high_first_s1;  // slots 0 to 3 take the high half of ring 5

  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      rgbir_s1  <= rgbir_s0;
      own_s1    <= channel_s0[CENTRE];
      centre_s1 <= '{saturated: tap[2][2].cls == CLS_SATURATED, lin: tap[2][2].lin};
      for (int p = 0; p < TAPS; p++) begin
        // A 4x4 tap outside the frame is read through the centre. It only counts when the
        // partner is a site of the same channel inside the frame, which the masks below decide.
        if (tile_s0 && outside_s0[p]) begin
          tap_s1[p] <= '{
              saturated: tap[4-p/5][4-p%5].cls == CLS_SATURATED,
              lin: tap[4-p/5][4-p%5].lin
          };
          valid_s1[p] <= tap[4-p/5][4-p%5].cls != CLS_INVALID;
        end else begin
          tap_s1[p]   <= '{saturated: tap[p/5][p%5].cls == CLS_SATURATED, lin: tap[p/5][p%5].lin};
          valid_s1[p] <= tap[p/5][p%5].cls != CLS_INVALID;
        end
      end
      for (int estimator = 0; estimator < ESTIMATORS; estimator++) begin
        for (int p = 0; p < TAPS; p++) begin
          site_s1[estimator][p] <= p != CENTRE && channel_s0[p] == estimator_channel(
              channel_s0[CENTRE], estimator
          );
          placed_s1[estimator][p] <= p != CENTRE && !stranded_s0[p]
              && channel_s0[p] == estimator_channel(
              channel_s0[CENTRE], estimator
          ) && !(tile_s0 && outside_s0[p] && channel_s0[TAPS-1-p] != estimator_channel(
              channel_s0[CENTRE], estimator
          ));
        end
      end
    end
  end

  // RINGS OF TWO FULL PAIRS
  always_comb begin
    for (int estimator = 0; estimator < ESTIMATORS; estimator++) begin
      for (int ring = 0; ring < RINGS; ring++) begin
        if (ring == 3) begin
          quad_s1[estimator][ring] = (site_s1[estimator] & RING_TAPS[3]) == RING5_LOW
              || (site_s1[estimator] & RING_TAPS[3]) == RING5_HIGH;
        end else begin
          quad_s1[estimator][ring] = (site_s1[estimator] & RING_TAPS[ring]) == RING_TAPS[ring];
        end
      end
      high_first_s1[estimator] = (site_s1[estimator] & RING5_LOW) == '0;
    end
  end

  // S2: CLASS RULE AND RING CHOICE
  value_t     [      TAPS-1:0] tap_s2;
  value_t                      centre_s2;
  colour_e                     own_s2;
  logic                        rgbir_s2;
  tap_mask_t  [ESTIMATORS-1:0] use_s2;
  ring_mask_t [ESTIMATORS-1:0] ring_s2;
  logic       [ESTIMATORS-1:0] full_s2;
  logic       [ESTIMATORS-1:0] high_first_s2;

  tap_mask_t  [ESTIMATORS-1:0] kept;
  ring_mask_t [ESTIMATORS-1:0] ring_left;
  ring_mask_t [ESTIMATORS-1:0] ring_pick;
  tap_mask_t  [ESTIMATORS-1:0] pick_taps;

  always_comb begin
    for (int estimator = 0; estimator < ESTIMATORS; estimator++) begin
      for (int p = 0; p < TAPS; p++) kept[estimator][p] = placed_s1[estimator][p] && valid_s1[p];
      for (int ring = 0; ring < RINGS; ring++) begin
        ring_left[estimator][ring] = |(kept[estimator] & RING_TAPS[ring]);
      end
      ring_pick[estimator] = ring_left[estimator] & ~(ring_left[estimator] - 1'b1);
      pick_taps[estimator] = '0;
      for (int ring = 0; ring < RINGS; ring++) begin
        if (ring_pick[estimator][ring]) pick_taps[estimator] = RING_TAPS[ring];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      tap_s2        <= tap_s1;
      centre_s2     <= centre_s1;
      own_s2        <= own_s1;
      rgbir_s2      <= rgbir_s1;
      high_first_s2 <= high_first_s1;
      for (int estimator = 0; estimator < ESTIMATORS; estimator++) begin
        use_s2[estimator] <= kept[estimator] & pick_taps[estimator];
        ring_s2[estimator] <= ring_pick[estimator];
        full_s2[estimator] <= |(quad_s1[estimator] & ring_pick[estimator])
            && ((kept[estimator] ^ site_s1[estimator]) & pick_taps[estimator]) == '0;
      end
    end
  end

  // S3: SLOTS OF THE CHOSEN RING
  value_t  [ESTIMATORS-1:0][SLOTS-1:0] slot_s3;
  logic    [ESTIMATORS-1:0][SLOTS-1:0] slot_used_s3;
  logic    [ESTIMATORS-1:0]            full_s3;
  value_t                              centre_s3;
  colour_e                             own_s3;
  logic                                rgbir_s3;

  value_t  [ESTIMATORS-1:0][SLOTS-1:0] slot_value;
  logic    [ESTIMATORS-1:0][SLOTS-1:0] slot_used;

  // Slots 4 to 7 only hold the high half of ring 5 when its low half comes first.
  always_comb begin
    for (int estimator = 0; estimator < ESTIMATORS; estimator++) begin
      for (int slot = 0; slot < 4; slot++) begin
        if (ring_s2[estimator][0]) begin
          slot_value[estimator][slot] = tap_s2[QUAD_RING1[slot]];
          slot_used[estimator][slot]  = use_s2[estimator][QUAD_RING1[slot]];
        end else if (ring_s2[estimator][1]) begin
          slot_value[estimator][slot] = tap_s2[QUAD_RING2[slot]];
          slot_used[estimator][slot]  = use_s2[estimator][QUAD_RING2[slot]];
        end else if (ring_s2[estimator][2]) begin
          slot_value[estimator][slot] = tap_s2[QUAD_RING4[slot]];
          slot_used[estimator][slot]  = use_s2[estimator][QUAD_RING4[slot]];
        end else if (ring_s2[estimator][3] && high_first_s2[estimator]) begin
          slot_value[estimator][slot] = tap_s2[QUAD_HIGH[slot]];
          slot_used[estimator][slot]  = use_s2[estimator][QUAD_HIGH[slot]];
        end else if (ring_s2[estimator][3]) begin
          slot_value[estimator][slot] = tap_s2[QUAD_LOW[slot]];
          slot_used[estimator][slot]  = use_s2[estimator][QUAD_LOW[slot]];
        end else begin
          slot_value[estimator][slot] = tap_s2[QUAD_RING8[slot]];
          slot_used[estimator][slot] = ring_s2[estimator][4] && use_s2[estimator][QUAD_RING8[slot]];
        end
        slot_value[estimator][slot+4] = tap_s2[QUAD_HIGH[slot]];
        slot_used[estimator][slot+4] = ring_s2[estimator][3] && !high_first_s2[estimator]
            && use_s2[estimator][QUAD_HIGH[slot]];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      centre_s3    <= centre_s2;
      own_s3       <= own_s2;
      rgbir_s3     <= rgbir_s2;
      full_s3      <= full_s2;
      slot_used_s3 <= slot_used;
      for (int estimator = 0; estimator < ESTIMATORS; estimator++) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          slot_s3[estimator][slot] <= slot_used[estimator][slot] ? slot_value[estimator][slot] : '0;
        end
      end
    end
  end

  // S4: PAIR SUMS AND DIFFERENCES
  logic    [ESTIMATORS-1:0][        3:0][PAIR_W-1:0] pair_s4;
  diff_t   [ESTIMATORS-1:0][        1:0]             forward_s4;
  diff_t   [ESTIMATORS-1:0][        1:0]             backward_s4;
  logic    [ESTIMATORS-1:0][  SLOTS-1:0]             saturated_s4;
  logic    [ESTIMATORS-1:0][COUNT_W-1:0]             count_s4;
  logic    [ESTIMATORS-1:0]                          full_s4;
  value_t                                            centre_s4;
  colour_e                                           own_s4;
  logic                                              rgbir_s4;

  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      centre_s4 <= centre_s3;
      own_s4    <= own_s3;
      rgbir_s4  <= rgbir_s3;
      full_s4   <= full_s3;
      for (int estimator = 0; estimator < ESTIMATORS; estimator++) begin
        for (int pair = 0; pair < 4; pair++) begin
          pair_s4[estimator][pair] <= PAIR_W'(slot_s3[estimator][2*pair].lin)
              + PAIR_W'(slot_s3[estimator][2*pair+1].lin);
        end
        for (int pair = 0; pair < 2; pair++) begin
          forward_s4[estimator][pair] <= $signed(
              {2'b00, slot_s3[estimator][2*pair].lin}
          ) - $signed(
              {2'b00, slot_s3[estimator][2*pair+1].lin}
          );
          backward_s4[estimator][pair] <= $signed(
              {2'b00, slot_s3[estimator][2*pair+1].lin}
          ) - $signed(
              {2'b00, slot_s3[estimator][2*pair].lin}
          );
        end
        for (int slot = 0; slot < SLOTS; slot++)
        saturated_s4[estimator][slot] <= slot_s3[estimator][slot].saturated;
        count_s4[estimator] <= COUNT_W'($countones(slot_used_s3[estimator]));
      end
    end
  end

  // S5: QUAD SUMS AND PAIR CHOICE
  logic    [ESTIMATORS-1:0][        1:0][PAIR_W-1:0] pair_s5;
  logic    [ESTIMATORS-1:0][        1:0][  PAIR_W:0] quad_s5;
  logic    [ESTIMATORS-1:0]                          first_pair_s5;
  logic    [ESTIMATORS-1:0][        2:0]             saturated_s5;  // pair A, pair B, every slot
  logic    [ESTIMATORS-1:0][COUNT_W-1:0]             count_s5;
  logic    [ESTIMATORS-1:0]                          full_s5;
  value_t                                            centre_s5;
  colour_e                                           own_s5;
  logic                                              rgbir_s5;

  diff_t   [ESTIMATORS-1:0][        1:0]             spread;

  always_comb begin
    for (int estimator = 0; estimator < ESTIMATORS; estimator++) begin
      for (int pair = 0; pair < 2; pair++) begin
        spread[estimator][pair] = forward_s4[estimator][pair][PAIR_W] ? backward_s4[estimator][pair]
            : forward_s4[estimator][pair];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[4]) begin
      centre_s5 <= centre_s4;
      own_s5    <= own_s4;
      rgbir_s5  <= rgbir_s4;
      full_s5   <= full_s4;
      count_s5  <= count_s4;
      for (int estimator = 0; estimator < ESTIMATORS; estimator++) begin
        pair_s5[estimator][0] <= pair_s4[estimator][0];
        pair_s5[estimator][1] <= pair_s4[estimator][1];
        for (int quad = 0; quad < 2; quad++) begin
          quad_s5[estimator][quad] <= (PAIR_W + 1)'(pair_s4[estimator][2*quad])
              + (PAIR_W + 1)'(pair_s4[estimator][2*quad+1]);
        end
        first_pair_s5[estimator]   <= spread[estimator][0] <= spread[estimator][1];
        saturated_s5[estimator][0] <= saturated_s4[estimator][0] || saturated_s4[estimator][1];
        saturated_s5[estimator][1] <= saturated_s4[estimator][2] || saturated_s4[estimator][3];
        saturated_s5[estimator][2] <= |saturated_s4[estimator];
      end
    end
  end

  // S6: SUM AND COUNT OF THE ESTIMATE
  sum_t    [ESTIMATORS-1:0] sum_s6;
  q_t      [ESTIMATORS-1:0] factor_s6;
  logic    [ESTIMATORS-1:0] saturated_s6;
  value_t                   centre_s6;
  colour_e                  own_s6;
  logic                     rgbir_s6;

  always_ff @(posedge clk) begin
    if (stage_valid[5]) begin
      centre_s6 <= centre_s5;
      own_s6    <= own_s5;
      rgbir_s6  <= rgbir_s5;
      for (int estimator = 0; estimator < ESTIMATORS; estimator++) begin
        if (full_s5[estimator]) begin
          sum_s6[estimator] <= sum_t'(pair_s5[estimator][first_pair_s5[estimator]?0 : 1]);
          factor_s6[estimator] <= mean_factor(COUNT_W'(2));
          saturated_s6[estimator] <= saturated_s5[estimator][first_pair_s5[estimator]?0 : 1];
        end else begin
          sum_s6[estimator] <= sum_t'(quad_s5[estimator][0]) + sum_t'(quad_s5[estimator][1]);
          factor_s6[estimator] <= mean_factor(count_s5[estimator]);
          saturated_s6[estimator] <= saturated_s5[estimator][2];
        end
      end
    end
  end

  // S7: PARTIAL PRODUCTS OF THE MEAN
  localparam int unsigned SUM_HIGH_W = SUM_W - HALF_W;
  localparam int unsigned Q_HIGH_W = Q_W - HALF_W;

  logic    [ESTIMATORS-1:0][           2*HALF_W-1:0] low_low_s7;
  logic    [ESTIMATORS-1:0][    HALF_W+Q_HIGH_W-1:0] low_high_s7;
  logic    [ESTIMATORS-1:0][  SUM_HIGH_W+HALF_W-1:0] high_low_s7;
  logic    [ESTIMATORS-1:0][SUM_HIGH_W+Q_HIGH_W-1:0] high_high_s7;
  logic    [ESTIMATORS-1:0]                          saturated_s7;
  value_t                                            centre_s7;
  colour_e                                           own_s7;
  logic                                              rgbir_s7;

  always_ff @(posedge clk) begin
    if (stage_valid[6]) begin
      centre_s7 <= centre_s6;
      own_s7    <= own_s6;
      rgbir_s7  <= rgbir_s6;
      saturated_s7    <= saturated_s6;
      for (int estimator = 0; estimator < ESTIMATORS; estimator++) begin
        low_low_s7[estimator] <= (2 * HALF_W)'(sum_s6[estimator][HALF_W-1:0])
            * (2 * HALF_W)'(factor_s6[estimator][HALF_W-1:0]);
        low_high_s7[estimator] <= (HALF_W + Q_HIGH_W)'(sum_s6[estimator][HALF_W-1:0])
            * (HALF_W + Q_HIGH_W)'(factor_s6[estimator][Q_W-1:HALF_W]);
        high_low_s7[estimator] <= (SUM_HIGH_W + HALF_W)'(sum_s6[estimator][SUM_W-1:HALF_W])
            * (SUM_HIGH_W + HALF_W)'(factor_s6[estimator][HALF_W-1:0]);
        high_high_s7[estimator] <= (SUM_HIGH_W + Q_HIGH_W)'(sum_s6[estimator][SUM_W-1:HALF_W])
            * (SUM_HIGH_W + Q_HIGH_W)'(factor_s6[estimator][Q_W-1:HALF_W]);
      end
    end
  end

  // S8: MIDDLE TERMS AND ROUNDING BIAS
  localparam int unsigned MID_W = 2 * HALF_W + 1;

  logic    [ESTIMATORS-1:0][              MID_W-1:0] middle_s8;
  logic    [ESTIMATORS-1:0][              MID_W-1:0] low_s8;
  logic    [ESTIMATORS-1:0][SUM_HIGH_W+Q_HIGH_W-1:0] high_s8;
  logic    [ESTIMATORS-1:0]                          saturated_s8;
  value_t                                            centre_s8;
  colour_e                                           own_s8;
  logic                                              rgbir_s8;

  always_ff @(posedge clk) begin
    if (stage_valid[7]) begin
      centre_s8 <= centre_s7;
      own_s8    <= own_s7;
      rgbir_s8  <= rgbir_s7;
      saturated_s8    <= saturated_s7;
      high_s8   <= high_high_s7;
      for (int estimator = 0; estimator < ESTIMATORS; estimator++) begin
        middle_s8[estimator] <= MID_W'(low_high_s7[estimator]) + MID_W'(high_low_s7[estimator]);
        low_s8[estimator]    <= MID_W'(low_low_s7[estimator]) + (MID_W'(1) << (MEAN_SHIFT - 1));
      end
    end
  end

  // S9: CARRY OF THE LOW HALF
  logic    [ESTIMATORS-1:0][                MID_W:0] upper_s9;
  logic    [ESTIMATORS-1:0][SUM_HIGH_W+Q_HIGH_W-1:0] high_s9;
  logic    [ESTIMATORS-1:0]                          saturated_s9;
  value_t                                            centre_s9;
  colour_e                                           own_s9;
  logic                                              rgbir_s9;

  always_ff @(posedge clk) begin
    if (stage_valid[8]) begin
      centre_s9 <= centre_s8;
      own_s9    <= own_s8;
      rgbir_s9  <= rgbir_s8;
      saturated_s9    <= saturated_s8;
      high_s9   <= high_s8;
      for (int estimator = 0; estimator < ESTIMATORS; estimator++) begin
        upper_s9[estimator] <= (MID_W + 1)'(middle_s8[estimator])
            + (MID_W + 1)'(low_s8[estimator][MID_W-1:HALF_W]);
      end
    end
  end

  // S10: MEANS AND CHANNEL ORDER
  lin_t [ESTIMATORS-1:0] mean;
  lin_t [           3:0] channel_value;
  logic                  ir_saturated;

  always_comb begin
    for (int estimator = 0; estimator < ESTIMATORS; estimator++) begin
      mean[estimator] = lin_t'({high_s9[estimator], 1'b0} + (SUM_HIGH_W + Q_HIGH_W + 1)'(
          upper_s9[estimator][MID_W:MEAN_SHIFT-HALF_W]));
    end
    channel_value = '0;
    ir_saturated  = centre_s9.saturated;
    for (int estimator = 0; estimator < ESTIMATORS; estimator++) begin
      channel_value[estimator_channel(own_s9, estimator)] = mean[estimator];
      if (estimator_channel(own_s9, estimator) == CH_IR) begin
        ir_saturated = saturated_s9[estimator];
      end
    end
    channel_value[own_s9] = centre_s9.lin;
  end

  always_ff @(posedge clk) begin
    if (stage_valid[9]) begin
      out_px.r            <= channel_value[CH_R];
      out_px.g            <= channel_value[CH_G];
      out_px.b            <= channel_value[CH_B];
      out_px.ir           <= channel_value[CH_IR];
      out_px.ir_saturated <= ir_saturated;
      out_rgbir           <= rgbir_s9;
      out_ir_site         <= own_s9 == CH_IR;
    end
  end

endmodule
