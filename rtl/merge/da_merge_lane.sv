// HDR merge of the three exposures of one pixel.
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
    /* verilator lint_off UNUSEDSIGNAL */  // ghost enable is taken at M9 by context
    input merge_cfg_t                  lane_cfg_m1,
    /* verilator lint_on UNUSEDSIGNAL */
    input table_bank_t                 lane_bank_m1,

    output logic lane_ghost_m10,
    output hdr_t lane_sample_m21
);

  localparam int unsigned WEIGHT_ONE = 4096;
  localparam int unsigned WEIGHT_W = 13;  // 0 .. 4096
  localparam int unsigned RATIO_W = 16;
  localparam int unsigned SLOPE_W = 16;
  localparam int unsigned NORM_W = WIDE_W;  // u20.14
  localparam int unsigned FINE_W = NORM_W + 2;  // u20.16, blended before the one rounding
  localparam int unsigned FINE_SHIFT = 8;
  localparam int unsigned KNEE_MIN = 64;  // exposure 0 keeps its full weight at least this far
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

  logic [14:2] valid;

  // NORMALIZATION
  logic [RATIO_W-1:0] ratio_m1[EXPOSURES];
  norm_part_t [EXPOSURES-1:0][GAINED_PIECES-1:0] norm_part_m2;
  quotient_t [EXPOSURES-1:0] quotient_m3;
  fine_t [EXPOSURES-1:0] fine_m4;
  logic [EXPOSURES-1:0] clip_m4;

  // WEIGHTS
  level_t [1:0] excess_m2;
  logic [1:0][SLOPE_W-1:0] slope_m2;
  drop_t [1:0] drop_m3;
  logic [EXPOSURES-1:0] sat_m2;
  logic [EXPOSURES-1:0] sat_m3;
  logic [EXPOSURES-1:0] sat_m4;
  weight_t weight0_m4;
  weight_t rest0_m4;
  weight_t factor1_m4;
  logic [2*WEIGHT_W-1:0] weight1_full_m5;
  weight_t [EXPOSURES-1:0] weight_m6;
  logic all_sat_m5;

  // GHOST
  exposure_t reference_m7;
  norm_t [EXPOSURES-1:0] norm_m7;
  norm_t reference_value_m7;
  norm_t [EXPOSURES-1:0] difference_m8;
  ghost_index_t ghost_index_m8;
  logic [GHOST_W-1:0] ghost_threshold_m9;
  exposure_t reference_m8;
  exposure_t reference_m9;
  norm_t [EXPOSURES-1:0] difference_m9;

  // BLEND
  weight_t [EXPOSURES-1:0] weight_m10;
  logic [EXPOSURES-1:0][PIECES-1:0][PRODUCT_W-1:0] piece_m11;
  logic [EXPOSURES-1:0][1:0][HALF_SUM_W-1:0] half_m12;
  blend_t [EXPOSURES-1:0] term_m13;
  blend_t partial_m14;
  blend_t term2_m14;
  wide_t value_m15;

  logic [9:2] ctx;
  table_bank_t [8:2] bank;
  px_class_e class_m10;
  px_class_e class_m11;
  px_class_e class_m12;
  px_class_e class_m13;
  px_class_e class_m14;
  px_class_e class_m15;

  // Fine values ride along to the blend.
  fine_t [EXPOSURES-1:0] fine_m5;
  fine_t [EXPOSURES-1:0] fine_m6;
  fine_t [EXPOSURES-1:0] fine_m7;
  fine_t [EXPOSURES-1:0] fine_m8;
  fine_t [EXPOSURES-1:0] fine_m9;
  fine_t [EXPOSURES-1:0] fine_m10;
  logic [EXPOSURES-1:0] clip_m5;
  logic [EXPOSURES-1:0] clip_m6;
  logic [EXPOSURES-1:0] clip_m7;
  logic [EXPOSURES-1:0] clip_m8;
  logic [EXPOSURES-1:0] clip_m9;
  logic all_sat_m6;
  logic all_sat_m7;
  logic all_sat_m8;
  logic all_sat_m9;
  weight_t weight0_m5;
  weight_t [EXPOSURES-1:0] weight_m7;
  weight_t [EXPOSURES-1:0] weight_m8;
  weight_t [EXPOSURES-1:0] weight_m9;

  // VALID CHAIN
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
    end else if (ctrl_all_abort) begin
      valid <= '0;
    end else begin
      valid <= {valid[13:2], lane_valid_m1};
    end
  end

  always_ff @(posedge clk) begin
    if (lane_valid_m1) begin
      ctx[2]  <= lane_ctx_m1;
      bank[2] <= lane_bank_m1;
    end
    for (int unsigned stage = 3; stage <= 9; stage++) begin
      if (valid[stage-1]) ctx[stage] <= ctx[stage-1];
    end
    for (int unsigned stage = 3; stage <= 8; stage++) begin
      if (valid[stage-1]) bank[stage] <= bank[stage-1];
    end
  end

  // M1: RATIO PRODUCTS AND KNEE EXCESS
  // The gained value is 30 bits, so the product is split in three pieces of 10.
  always_comb begin
    ratio_m1[0] = RATIO_ONE;
    ratio_m1[1] = lane_cfg_m1.ratio1;
    ratio_m1[2] = lane_cfg_m1.ratio2;
  end

  always_ff @(posedge clk) begin
    if (lane_valid_m1) begin
      for (int unsigned exposure = 0; exposure < EXPOSURES; exposure++) begin
        for (int unsigned piece = 0; piece < GAINED_PIECES; piece++) begin
          norm_part_m2[exposure][piece] <=
              norm_part_t'(lane_px_m1[exposure].gained[piece*GAINED_PIECE_W+:GAINED_PIECE_W]) *
              norm_part_t'(ratio_m1[exposure]);
        end
        sat_m2[exposure] <= lane_px_m1[exposure].sat;
      end
      slope_m2 <= lane_cfg_m1.slope;
      for (int unsigned exposure = 0; exposure < 2; exposure++) begin
        level_t knee;
        knee = lane_cfg_m1.knee[exposure];
        if (exposure == 0 && knee < LEVEL_KNEE_MIN) knee = LEVEL_KNEE_MIN;
        excess_m2[exposure] <= (lane_px_m1[exposure].level > knee) ?
            lane_px_m1[exposure].level - knee : '0;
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
      for (int unsigned exposure = 0; exposure < 2; exposure++) begin
        drop_m3[exposure] <= drop_t'(excess_m2[exposure]) * drop_t'(slope_m2[exposure]);
      end
      sat_m3 <= sat_m2;
    end
  end

  // M3: CLAMP AND RAMPS
  always_ff @(posedge clk) begin
    if (valid[3]) begin
      weight_t ramp[2];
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
      for (int unsigned exposure = 0; exposure < 2; exposure++) begin
        drop_t drop;
        drop = drop_m3[exposure] >> DROP_SHIFT;
        ramp[exposure] = (drop >= drop_t'(WEIGHT_ONE)) ? '0 : weight_t'(WEIGHT_ONE) - weight_t'(drop);
      end

      // The shortest unsaturated exposure takes what the longer ones leave.
      if (sat_m3[0]) begin
        factor0 = '0;
      end else if (sat_m3[1] && sat_m3[2]) begin
        factor0 = weight_t'(WEIGHT_ONE);
      end else begin
        factor0 = ramp[0];
      end
      if (sat_m3[1]) begin
        factor1_m4 <= '0;
      end else if (sat_m3[2]) begin
        factor1_m4 <= weight_t'(WEIGHT_ONE);
      end else begin
        factor1_m4 <= ramp[1];
      end
      weight0_m4 <= factor0;
      rest0_m4 <= weight_t'(WEIGHT_ONE) - factor0;
      sat_m4 <= sat_m3;
    end
  end

  // M4 AND M5: CASCADE
  always_ff @(posedge clk) begin
    if (valid[4]) begin
      weight1_full_m5 <= (2 * WEIGHT_W)'(rest0_m4) * (2 * WEIGHT_W)'(factor1_m4);
      weight0_m5 <= weight0_m4;
      all_sat_m5 <= &sat_m4;
      fine_m5 <= fine_m4;
      clip_m5 <= clip_m4;
    end
    if (valid[5]) begin
      weight_t weight1;
      weight1 = weight_t'(weight1_full_m5 >> BLEND_SHIFT);
      weight_m6[0] <= weight0_m5;
      weight_m6[1] <= weight1;
      weight_m6[2] <= weight_t'(WEIGHT_ONE) - weight0_m5 - weight1;
      all_sat_m6 <= all_sat_m5;
      fine_m6 <= fine_m5;
      clip_m6 <= clip_m5;
    end
  end

  // M6: GHOST REFERENCE, LARGEST WEIGHT WITH THE LOWER INDEX ON A TIE
  always_ff @(posedge clk) begin
    if (valid[6]) begin
      exposure_t reference;
      fine_t     reference_fine;
      if (weight_m6[0] >= weight_m6[1] && weight_m6[0] >= weight_m6[2]) begin
        reference      = 2'd0;
        reference_fine = fine_m6[0];
      end else if (weight_m6[1] >= weight_m6[2]) begin
        reference      = 2'd1;
        reference_fine = fine_m6[1];
      end else begin
        reference      = 2'd2;
        reference_fine = fine_m6[2];
      end
      reference_m7 <= reference;
      reference_value_m7 <= norm_t'(reference_fine >> (FINE_W - NORM_W));
      for (int unsigned exposure = 0; exposure < EXPOSURES; exposure++) begin
        norm_m7[exposure] <= norm_t'(fine_m6[exposure] >> (FINE_W - NORM_W));
      end
      weight_m7 <= weight_m6;
      all_sat_m7 <= all_sat_m6;
      fine_m7 <= fine_m6;
      clip_m7 <= clip_m6;
    end
  end

  // M7: DIFFERENCES AND LEVEL INDEX
  always_ff @(posedge clk) begin
    if (valid[7]) begin
      ghost_index_t index;
      index = '0;
      for (int unsigned bit_index = 2; bit_index < NORM_W; bit_index++) begin
        if (reference_value_m7[bit_index]) index = ghost_index_t'(bit_index - 2);
      end
      ghost_index_m8 <= index;
      for (int unsigned exposure = 0; exposure < EXPOSURES; exposure++) begin
        difference_m8[exposure] <= (norm_m7[exposure] >= reference_value_m7) ?
            norm_m7[exposure] - reference_value_m7 : reference_value_m7 - norm_m7[exposure];
      end
      reference_m8 <= reference_m7;
      weight_m8 <= weight_m7;
      all_sat_m8 <= all_sat_m7;
      fine_m8 <= fine_m7;
      clip_m8 <= clip_m7;
    end
  end

  // M8: THRESHOLD LOOKUP
  always_ff @(posedge clk) begin
    if (valid[8]) begin
      ghost_threshold_m9 <= regs_merge_ghost[bank[8]][ghost_index_m8];
      difference_m9 <= difference_m8;
      reference_m9 <= reference_m8;
      weight_m9 <= weight_m8;
      all_sat_m9 <= all_sat_m8;
      fine_m9 <= fine_m8;
      clip_m9 <= clip_m8;
    end
  end

  // M9: GHOST DECISION AND CLASS
  always_ff @(posedge clk) begin
    if (valid[9]) begin
      logic ghost;
      logic clipped;
      weight_t [EXPOSURES-1:0] weight;
      ghost = 1'b0;
      for (int unsigned exposure = 0; exposure < EXPOSURES; exposure++) begin
        if (exposure_t'(exposure) != reference_m9 && weight_m9[exposure] != '0 &&
            difference_m9[exposure] > (norm_t'(ghost_threshold_m9) << GHOST_SHIFT)) begin
          ghost = 1'b1;
        end
      end
      ghost  = ghost && regs_merge_cfg[ctx[9]].ghost_enable;
      weight = weight_m9;
      if (ghost) begin
        for (int unsigned exposure = 0; exposure < EXPOSURES; exposure++) begin
          weight[exposure] = (exposure_t'(exposure) == reference_m9) ? weight_t'(WEIGHT_ONE) : '0;
        end
      end
      clipped = 1'b0;
      for (int unsigned exposure = 0; exposure < EXPOSURES; exposure++) begin
        if (weight[exposure] != '0 && clip_m9[exposure]) clipped = 1'b1;
      end
      weight_m10 <= weight;
      fine_m10 <= fine_m9;
      lane_ghost_m10 <= ghost;
      class_m10 <= (all_sat_m9 || clipped) ? CLS_SATURATED : CLS_VALID;
    end
  end

  // M10: BLEND PRODUCTS, FINE VALUE SPLIT INTO FOUR 9-BIT PIECES
  // Narrow pieces keep the weight's fanout and the product depth inside one cycle.
  always_ff @(posedge clk) begin
    if (valid[10]) begin
      for (int unsigned exposure = 0; exposure < EXPOSURES; exposure++) begin
        for (int unsigned piece = 0; piece < PIECES; piece++) begin
          piece_m11[exposure][piece] <= PRODUCT_W'(fine_m10[exposure][piece*PIECE_W+:PIECE_W]) *
              PRODUCT_W'(weight_m10[exposure]);
        end
      end
      class_m11 <= class_m10;
    end
  end

  // M11 TO M14: SUM OF PIECES
  always_ff @(posedge clk) begin
    if (valid[11]) begin
      for (int unsigned exposure = 0; exposure < EXPOSURES; exposure++) begin
        for (int unsigned half = 0; half < 2; half++) begin
          half_m12[exposure][half] <= (HALF_SUM_W'(piece_m11[exposure][2*half+1]) << PIECE_W) +
              HALF_SUM_W'(piece_m11[exposure][2*half]);
        end
      end
      class_m12 <= class_m11;
    end
    if (valid[12]) begin
      for (int unsigned exposure = 0; exposure < EXPOSURES; exposure++) begin
        term_m13[exposure] <= (blend_t'(half_m12[exposure][1]) << HALF_W) +
            blend_t'(half_m12[exposure][0]);
      end
      class_m13 <= class_m12;
    end
    if (valid[13]) begin
      partial_m14 <= term_m13[0] + term_m13[1] + ROUND_HALF;
      term2_m14   <= term_m13[2];
      class_m14   <= class_m13;
    end
    if (valid[14]) begin
      blend_t sum;
      sum = partial_m14 + term2_m14;
      value_m15 <= wide_t'(sum >> ROUND_SHIFT);
      class_m15 <= class_m14;
    end
  end

  // M15 TO M21: ROUND TO THE SAMPLE
  // The pipeline never stalls, so the encoder advances in every cycle and a
  // value leaves it a fixed number of cycles later.
  da_sample_enc u_encoder (
      .clk       (clk),
      .advance   (1'b1),
      .in_value  (value_m15),
      .in_cls    (class_m15),
      .out_sample(lane_sample_m21)
  );

endmodule
