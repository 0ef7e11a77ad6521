// HDR merge of the three or four exposures of one pixel.
module da_merge_lane
  import da_pkg::*;
  import da_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_abort,

    input merge_cfg_t [            1:0] regs_merge_cfg,
    input ghost_lut_t [TABLE_BANKS-1:0] regs_merge_ghost,

    input logic                        lane_valid_m1,
    input fe_px_t      [EXPOSURES-1:0] lane_px_m1,
    input logic                        lane_ctx_m1,
    input logic                        lane_four_m1,
    /* verilator lint_off UNUSEDSIGNAL */  // ghost enable is taken at M11 by context
    input merge_cfg_t                  lane_cfg_m1,
    /* verilator lint_on UNUSEDSIGNAL */
    input table_bank_t                 lane_bank_m1,

    output logic lane_ghost_m12,
    output hdr_t lane_sample_m23
);

  localparam int unsigned WEIGHT_ONE = 4096;
  localparam int unsigned WEIGHT_W = 13;  // 0 .. 4096
  localparam int unsigned RATIO_W = 16;
  localparam int unsigned SLOPE_W = 16;
  localparam int unsigned NORM_W = WIDE_W;  // u20.14
  localparam int unsigned FINE_W = NORM_W + 2;  // u20.16, blended before the one rounding
  localparam int unsigned FINE_SHIFT = 8;
  localparam int unsigned KNEE_MIN = 64;  // exposure 0 keeps its full weight at least this far
  localparam int unsigned RAMPS = 3;  // exposures 0 to 2 fall off above a knee
  localparam int unsigned GAINED_PIECES = 3;
  localparam int unsigned GAINED_PIECE_W = GAINED_W / GAINED_PIECES;
  localparam int unsigned NORM_PART_W = GAINED_PIECE_W + RATIO_W;
  localparam int unsigned NORM_SUM_W = GAINED_W + RATIO_W;
  localparam int unsigned QUOTIENT_W = NORM_SUM_W - FINE_SHIFT;
  localparam int unsigned DROP_W = LEVEL_W + SLOPE_W;
  localparam int unsigned DROP_SHIFT = 8;
  localparam int unsigned BLEND_SHIFT = 12;
  localparam int unsigned PIECES = 4;
  localparam int unsigned PIECE_W = FINE_W / PIECES;  // the fine value is split as 4 x 9 bits
  localparam int unsigned PRODUCT_W = PIECE_W + WEIGHT_W;
  localparam int unsigned HALF_W = 2 * PIECE_W;
  localparam int unsigned HALF_SUM_W = HALF_W + WEIGHT_W;
  localparam int unsigned BLEND_W = FINE_W + BLEND_SHIFT;
  localparam int unsigned ROUND_SHIFT = BLEND_SHIFT + FINE_W - NORM_W;
  localparam int unsigned GHOST_INDEX_W = $clog2(GHOST_ENTRIES);
  localparam int unsigned GHOST_SHIFT = 12;  // quarter units into u20.14

  localparam logic [NORM_W-1:0] NORM_MAX = NORM_W'(4095) << 22;
  localparam logic [FINE_W-1:0] FINE_MAX = FINE_W'(NORM_MAX) << (FINE_W - NORM_W);
  localparam logic [BLEND_W-1:0] ROUND_HALF = BLEND_W'(1) << (ROUND_SHIFT - 1);
  localparam level_t LEVEL_KNEE_MIN = level_t'(KNEE_MIN);
  localparam logic [RATIO_W-1:0] RATIO_ONE = 16'h0100;

  typedef logic [WEIGHT_W-1:0] weight_t;
  typedef logic [NORM_W-1:0] norm_t;
  typedef logic [FINE_W-1:0] fine_t;
  typedef logic [NORM_PART_W-1:0] norm_part_t;
  typedef logic [QUOTIENT_W-1:0] quotient_t;
  typedef logic [DROP_W-1:0] drop_t;
  typedef logic [BLEND_W-1:0] blend_t;
  typedef logic [GHOST_INDEX_W-1:0] ghost_index_t;
  typedef logic [1:0] exposure_t;

  logic [16:2] valid;

  // NORMALIZATION
  fe_px_t [EXPOSURES-1:0] px_m1;
  logic [RATIO_W-1:0] ratio_m1[EXPOSURES];
  norm_part_t [EXPOSURES-1:0][GAINED_PIECES-1:0] norm_part_m2;
  quotient_t [EXPOSURES-1:0] quotient_m3;
  fine_t [EXPOSURES-1:0] fine_m4;
  logic [EXPOSURES-1:0] clip_m4;

  // WEIGHTS
  level_t [RAMPS-1:0] excess_m2;
  logic [RAMPS-1:0][SLOPE_W-1:0] slope_m2;
  drop_t [RAMPS-1:0] drop_m3;
  logic [EXPOSURES-1:0] sat_m2;
  logic [EXPOSURES-1:0] sat_m3;
  logic [EXPOSURES-1:0] sat_m4;
  logic four_m2;
  logic four_m3;
  weight_t weight0_m4;
  weight_t rest0_m4;
  weight_t factor1_m4;
  weight_t factor2_m4;
  logic [2*WEIGHT_W-1:0] weight1_full_m5;
  weight_t rest0_m5;
  weight_t factor2_m5;
  weight_t rest1_m6;
  weight_t factor2_m6;
  logic [2*WEIGHT_W-1:0] weight2_full_m7;
  weight_t rest1_m7;
  weight_t [EXPOSURES-1:0] weight_m8;
  logic all_sat_m5;

  // GHOST
  exposure_t reference_m9;
  norm_t [EXPOSURES-1:0] norm_m9;
  norm_t reference_value_m9;
  norm_t [EXPOSURES-1:0] difference_m10;
  ghost_index_t ghost_index_m10;
  logic [GHOST_W-1:0] ghost_threshold_m11;
  exposure_t reference_m10;
  exposure_t reference_m11;
  norm_t [EXPOSURES-1:0] difference_m11;

  // BLEND
  weight_t [EXPOSURES-1:0] weight_m12;
  logic [EXPOSURES-1:0][PIECES-1:0][PRODUCT_W-1:0] piece_m13;
  logic [EXPOSURES-1:0][1:0][HALF_SUM_W-1:0] half_m14;
  blend_t [EXPOSURES-1:0] term_m15;
  blend_t [1:0] partial_m16;
  wide_t value_m17;

  logic [11:2] ctx;
  table_bank_t [10:2] bank;
  px_class_e class_m12;
  px_class_e class_m13;
  px_class_e class_m14;
  px_class_e class_m15;
  px_class_e class_m16;
  px_class_e class_m17;

  // Fine values ride along to the blend.
  fine_t [EXPOSURES-1:0] fine_m5;
  fine_t [EXPOSURES-1:0] fine_m6;
  fine_t [EXPOSURES-1:0] fine_m7;
  fine_t [EXPOSURES-1:0] fine_m8;
  fine_t [EXPOSURES-1:0] fine_m9;
  fine_t [EXPOSURES-1:0] fine_m10;
  fine_t [EXPOSURES-1:0] fine_m11;
  fine_t [EXPOSURES-1:0] fine_m12;
  logic [EXPOSURES-1:0] clip_m5;
  logic [EXPOSURES-1:0] clip_m6;
  logic [EXPOSURES-1:0] clip_m7;
  logic [EXPOSURES-1:0] clip_m8;
  logic [EXPOSURES-1:0] clip_m9;
  logic [EXPOSURES-1:0] clip_m10;
  logic [EXPOSURES-1:0] clip_m11;
  logic all_sat_m6;
  logic all_sat_m7;
  logic all_sat_m8;
  logic all_sat_m9;
  logic all_sat_m10;
  logic all_sat_m11;
  weight_t weight0_m5;
  weight_t weight0_m6;
  weight_t weight0_m7;
  weight_t weight1_m6;
  weight_t weight1_m7;
  weight_t [EXPOSURES-1:0] weight_m9;
  weight_t [EXPOSURES-1:0] weight_m10;
  weight_t [EXPOSURES-1:0] weight_m11;

  // VALID CHAIN
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
    end else if (ctrl_all_abort) begin
      valid <= '0;
    end else begin
      valid <= {valid[15:2], lane_valid_m1};
    end
  end

  always_ff @(posedge clk) begin
    if (lane_valid_m1) begin
      ctx[2]  <= lane_ctx_m1;
      bank[2] <= lane_bank_m1;
    end
    for (int unsigned stage = 3; stage <= 11; stage++) begin
      if (valid[stage-1]) ctx[stage] <= ctx[stage-1];
    end
    for (int unsigned stage = 3; stage <= 10; stage++) begin
      if (valid[stage-1]) bank[stage] <= bank[stage-1];
    end
  end

  // M1: RATIO PRODUCTS AND KNEE EXCESS
  // A three-exposure frame sees exposure 3 as saturated with a zero value, so
  // it never takes weight and the stale lane does not toggle the multipliers.
  always_comb begin
    px_m1 = lane_px_m1;
    if (!lane_four_m1) px_m1[3] = '{sat: 1'b1, level: '0, gained: '0};
    ratio_m1[0] = RATIO_ONE;
    ratio_m1[1] = lane_cfg_m1.ratio1;
    ratio_m1[2] = lane_cfg_m1.ratio2;
    ratio_m1[3] = lane_cfg_m1.ratio3;
  end

  // The gained value is 30 bits, so the product is split in three pieces of 10.
  always_ff @(posedge clk) begin
    if (lane_valid_m1) begin
      for (int unsigned exposure = 0; exposure < EXPOSURES; exposure++) begin
        for (int unsigned piece = 0; piece < GAINED_PIECES; piece++) begin
          norm_part_m2[exposure][piece] <=
              norm_part_t'(px_m1[exposure].gained[piece*GAINED_PIECE_W+:GAINED_PIECE_W]) *
              norm_part_t'(ratio_m1[exposure]);
        end
        sat_m2[exposure] <= px_m1[exposure].sat;
      end
      four_m2  <= lane_four_m1;
      slope_m2 <= lane_cfg_m1.slope;
      for (int unsigned exposure = 0; exposure < RAMPS; exposure++) begin
        level_t knee;
        knee = lane_cfg_m1.knee[exposure];
        if (exposure == 0 && knee < LEVEL_KNEE_MIN) knee = LEVEL_KNEE_MIN;
        excess_m2[exposure] <= (px_m1[exposure].level > knee) ? px_m1[exposure].level - knee : '0;
      end
    end
  end

  // M2: NORMALIZED SUM AND SLOPE PRODUCT
  always_ff @(posedge clk) begin
    if (valid[2]) begin
      for (int unsigned exposure = 0; exposure < EXPOSURES; exposure++) begin
        logic [NORM_SUM_W-1:0] product;
        product = (NORM_SUM_W'(norm_part_m2[exposure][2]) << (2 * GAINED_PIECE_W)) +
            (NORM_SUM_W'(norm_part_m2[exposure][1]) << GAINED_PIECE_W) +
            NORM_SUM_W'(norm_part_m2[exposure][0]);
        quotient_m3[exposure] <= quotient_t'(product >> FINE_SHIFT);
      end
      for (int unsigned exposure = 0; exposure < RAMPS; exposure++) begin
        drop_m3[exposure] <= drop_t'(excess_m2[exposure]) * drop_t'(slope_m2[exposure]);
      end
      sat_m3  <= sat_m2;
      four_m3 <= four_m2;
    end
  end

  // M3: CLAMP AND RAMPS
  always_ff @(posedge clk) begin
    if (valid[3]) begin
      weight_t ramp[RAMPS];
      weight_t factor0;
      // The clip test is made on the u20.14 value, so a fine value just above
      // the top still counts as unclipped and is clamped.
      for (int unsigned exposure = 0; exposure < EXPOSURES; exposure++) begin
        logic clip;
        clip = (quotient_m3[exposure] >> (FINE_W - NORM_W)) > quotient_t'(NORM_MAX);
        clip_m4[exposure] <= clip;
        fine_m4[exposure] <= (clip || quotient_m3[exposure] > quotient_t'(FINE_MAX)) ?
            FINE_MAX : fine_t'(quotient_m3[exposure]);
      end
      for (int unsigned exposure = 0; exposure < RAMPS; exposure++) begin
        drop_t drop;
        drop = drop_m3[exposure] >> DROP_SHIFT;
        ramp[exposure] = (drop >= drop_t'(WEIGHT_ONE)) ? '0 : weight_t'(WEIGHT_ONE) - weight_t'(drop);
      end

      // The shortest unsaturated exposure takes what the longer ones leave.
      if (sat_m3[0]) begin
        factor0 = '0;
      end else if (sat_m3[1] && sat_m3[2] && sat_m3[3]) begin
        factor0 = weight_t'(WEIGHT_ONE);
      end else begin
        factor0 = ramp[0];
      end
      if (sat_m3[1]) begin
        factor1_m4 <= '0;
      end else if (sat_m3[2] && sat_m3[3]) begin
        factor1_m4 <= weight_t'(WEIGHT_ONE);
      end else begin
        factor1_m4 <= ramp[1];
      end
      // Three-exposure frames give exposure 2 the whole remainder.
      if (!four_m3) begin
        factor2_m4 <= weight_t'(WEIGHT_ONE);
      end else if (sat_m3[2]) begin
        factor2_m4 <= '0;
      end else if (sat_m3[3]) begin
        factor2_m4 <= weight_t'(WEIGHT_ONE);
      end else begin
        factor2_m4 <= ramp[2];
      end
      weight0_m4 <= factor0;
      rest0_m4 <= weight_t'(WEIGHT_ONE) - factor0;
      sat_m4 <= sat_m3;
    end
  end

  // M4 TO M7: CASCADE
  always_ff @(posedge clk) begin
    if (valid[4]) begin
      weight1_full_m5 <= (2 * WEIGHT_W)'(rest0_m4) * (2 * WEIGHT_W)'(factor1_m4);
      weight0_m5 <= weight0_m4;
      rest0_m5 <= rest0_m4;
      factor2_m5 <= factor2_m4;
      all_sat_m5 <= &sat_m4;
      fine_m5 <= fine_m4;
      clip_m5 <= clip_m4;
    end
    if (valid[5]) begin
      weight_t weight1;
      weight1 = weight_t'(weight1_full_m5 >> BLEND_SHIFT);
      weight0_m6 <= weight0_m5;
      weight1_m6 <= weight1;
      rest1_m6 <= rest0_m5 - weight1;
      factor2_m6 <= factor2_m5;
      all_sat_m6 <= all_sat_m5;
      fine_m6 <= fine_m5;
      clip_m6 <= clip_m5;
    end
    if (valid[6]) begin
      weight2_full_m7 <= (2 * WEIGHT_W)'(rest1_m6) * (2 * WEIGHT_W)'(factor2_m6);
      weight0_m7 <= weight0_m6;
      weight1_m7 <= weight1_m6;
      rest1_m7 <= rest1_m6;
      all_sat_m7 <= all_sat_m6;
      fine_m7 <= fine_m6;
      clip_m7 <= clip_m6;
    end
    if (valid[7]) begin
      weight_t weight2;
      weight2 = weight_t'(weight2_full_m7 >> BLEND_SHIFT);
      weight_m8[0] <= weight0_m7;
      weight_m8[1] <= weight1_m7;
      weight_m8[2] <= weight2;
      weight_m8[3] <= rest1_m7 - weight2;
      all_sat_m8 <= all_sat_m7;
      fine_m8 <= fine_m7;
      clip_m8 <= clip_m7;
    end
  end

  // M8: GHOST REFERENCE, LARGEST WEIGHT WITH THE LOWER INDEX ON A TIE
  always_ff @(posedge clk) begin
    if (valid[8]) begin
      exposure_t reference;
      fine_t     reference_fine;
      if (weight_m8[0] >= weight_m8[1] && weight_m8[0] >= weight_m8[2] &&
          weight_m8[0] >= weight_m8[3]) begin
        reference = 2'd0;
      end else if (weight_m8[1] >= weight_m8[2] && weight_m8[1] >= weight_m8[3]) begin
        reference = 2'd1;
      end else if (weight_m8[2] >= weight_m8[3]) begin
        reference = 2'd2;
      end else begin
        reference = 2'd3;
      end
      reference_fine = fine_m8[reference];
      reference_m9 <= reference;
      reference_value_m9 <= norm_t'(reference_fine >> (FINE_W - NORM_W));
      for (int unsigned exposure = 0; exposure < EXPOSURES; exposure++) begin
        norm_m9[exposure] <= norm_t'(fine_m8[exposure] >> (FINE_W - NORM_W));
      end
      weight_m9 <= weight_m8;
      all_sat_m9 <= all_sat_m8;
      fine_m9 <= fine_m8;
      clip_m9 <= clip_m8;
    end
  end

  // M9: DIFFERENCES AND LEVEL INDEX
  always_ff @(posedge clk) begin
    if (valid[9]) begin
      ghost_index_t index;
      index = '0;
      for (int unsigned bit_index = 2; bit_index < NORM_W; bit_index++) begin
        if (reference_value_m9[bit_index]) index = ghost_index_t'(bit_index - 2);
      end
      ghost_index_m10 <= index;
      for (int unsigned exposure = 0; exposure < EXPOSURES; exposure++) begin
        difference_m10[exposure] <= (norm_m9[exposure] >= reference_value_m9) ?
            norm_m9[exposure] - reference_value_m9 : reference_value_m9 - norm_m9[exposure];
      end
      reference_m10 <= reference_m9;
      weight_m10 <= weight_m9;
      all_sat_m10 <= all_sat_m9;
      fine_m10 <= fine_m9;
      clip_m10 <= clip_m9;
    end
  end

  // M10: THRESHOLD LOOKUP
  always_ff @(posedge clk) begin
    if (valid[10]) begin
      ghost_threshold_m11 <= regs_merge_ghost[bank[10]][ghost_index_m10];
      difference_m11 <= difference_m10;
      reference_m11 <= reference_m10;
      weight_m11 <= weight_m10;
      all_sat_m11 <= all_sat_m10;
      fine_m11 <= fine_m10;
      clip_m11 <= clip_m10;
    end
  end

  // M11: GHOST DECISION AND CLASS
  always_ff @(posedge clk) begin
    if (valid[11]) begin
      logic ghost;
      logic clipped;
      weight_t [EXPOSURES-1:0] weight;
      ghost = 1'b0;
      for (int unsigned exposure = 0; exposure < EXPOSURES; exposure++) begin
        if (exposure_t'(exposure) != reference_m11 && weight_m11[exposure] != '0 &&
            difference_m11[exposure] > (norm_t'(ghost_threshold_m11) << GHOST_SHIFT)) begin
          ghost = 1'b1;
        end
      end
      ghost  = ghost && regs_merge_cfg[ctx[11]].ghost_enable;
      weight = weight_m11;
      if (ghost) begin
        for (int unsigned exposure = 0; exposure < EXPOSURES; exposure++) begin
          weight[exposure] = (exposure_t'(exposure) == reference_m11) ? weight_t'(WEIGHT_ONE) : '0;
        end
      end
      clipped = 1'b0;
      for (int unsigned exposure = 0; exposure < EXPOSURES; exposure++) begin
        if (weight[exposure] != '0 && clip_m11[exposure]) clipped = 1'b1;
      end
      weight_m12 <= weight;
      fine_m12 <= fine_m11;
      lane_ghost_m12 <= ghost;
      class_m12 <= (all_sat_m11 || clipped) ? CLS_SATURATED : CLS_VALID;
    end
  end

  // M12: BLEND PRODUCTS, FINE VALUE SPLIT INTO FOUR 9-BIT PIECES
  // Narrow pieces keep the weight's fanout and the product depth inside one cycle.
  always_ff @(posedge clk) begin
    if (valid[12]) begin
      for (int unsigned exposure = 0; exposure < EXPOSURES; exposure++) begin
        for (int unsigned piece = 0; piece < PIECES; piece++) begin
          piece_m13[exposure][piece] <= PRODUCT_W'(fine_m12[exposure][piece*PIECE_W+:PIECE_W]) *
              PRODUCT_W'(weight_m12[exposure]);
        end
      end
      class_m13 <= class_m12;
    end
  end

  // M13 TO M16: SUM OF PIECES
  always_ff @(posedge clk) begin
    if (valid[13]) begin
      for (int unsigned exposure = 0; exposure < EXPOSURES; exposure++) begin
        for (int unsigned half = 0; half < 2; half++) begin
          half_m14[exposure][half] <= (HALF_SUM_W'(piece_m13[exposure][2*half+1]) << PIECE_W) +
              HALF_SUM_W'(piece_m13[exposure][2*half]);
        end
      end
      class_m14 <= class_m13;
    end
    if (valid[14]) begin
      for (int unsigned exposure = 0; exposure < EXPOSURES; exposure++) begin
        term_m15[exposure] <= (blend_t'(half_m14[exposure][1]) << HALF_W) +
            blend_t'(half_m14[exposure][0]);
      end
      class_m15 <= class_m14;
    end
    if (valid[15]) begin
      partial_m16[0] <= term_m15[0] + term_m15[1] + ROUND_HALF;
      partial_m16[1] <= term_m15[2] + term_m15[3];
      class_m16 <= class_m15;
    end
    if (valid[16]) begin
      blend_t sum;
      sum = partial_m16[0] + partial_m16[1];
      value_m17 <= wide_t'(sum >> ROUND_SHIFT);
      class_m17 <= class_m16;
    end
  end

  // M17 TO M23: ROUND TO THE SAMPLE
  // The pipeline never stalls, so the encoder advances in every cycle and a
  // value leaves it a fixed number of cycles later.
  da_sample_enc u_encoder (
      .clk       (clk),
      .advance   (1'b1),
      .in_value  (value_m17),
      .in_cls    (class_m17),
      .out_sample(lane_sample_m23)
  );

endmodule
