// Motion, weight and blend of the temporal denoiser for both pixels of a beat.
module da_tnr_blend
  import da_pkg::*;
  import da_tnr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // SETTINGS
    input tnr_cfg_t   [            1:0] cfg,
    input noise_lut_t [TABLE_BANKS-1:0] noise,

    // WINDOWS IN
    input logic       in_valid,
    input window_t    in_window,
    input beat_info_t in_info,

    // PIXELS OUT
    output logic                               out_valid,
    output beat_info_t                         out_info,
    output hdr_t       [LANES-1:0]             out_px,
    output logic       [LANES-1:0][HIST_W-1:0] out_history
);

  localparam int unsigned TAPS = TAP_ROWS * TAP_COLS;
  localparam int unsigned DIFF_W = LIN_W + 1;
  localparam int unsigned GROUP_W = LIN_W + 2;  // sum of three taps
  localparam int unsigned TOTAL_W = LIN_W + 4;  // sum of nine taps
  localparam int unsigned SAD_W = 24;
  localparam int unsigned SAD_HALF_W = SAD_W / 2;
  localparam int unsigned RECIP_W = 16;
  localparam int unsigned PART_W = SAD_HALF_W + RECIP_W;
  localparam int unsigned QUOTIENT_W = SAD_W + RECIP_W + 1;
  localparam int unsigned MEAN_SHIFT = 20;
  localparam int unsigned MOTION_W = 16;
  localparam int unsigned NOISE_SHIFT = 12;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned LEAD_W = 5;
  localparam int unsigned WEIGHT_W = 9;  // u0.8 with 256 as one
  localparam int unsigned SPLIT_W = 16;  // low and middle parts of a wide value
  localparam int unsigned TOP_W = WIDE_W - 2 * SPLIT_W;
  localparam int unsigned BLEND_W = WIDE_W + WEIGHT_W;
  localparam int unsigned STAGES = 16;  // up to the value handed to the encoder
  localparam int unsigned ENCODE_STAGE = STAGES + SAMPLE_ENC_LAT;
  localparam int unsigned LAST_STAGE = ENCODE_STAGE + 1;

  if (LAST_STAGE != BLEND_LAT) begin : gen_latency_mismatch
    $error("da_tnr_blend: pipeline of %0d stages, BLEND_LAT is %0d", LAST_STAGE, BLEND_LAT);
  end

  typedef logic [DIFF_W-1:0] diff_t;
  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [TOTAL_W-1:0] total_t;
  typedef logic [SAD_W-1:0] sad_t;
  typedef logic [RECIP_W-1:0] recip_t;
  typedef logic [PART_W-1:0] part_t;
  typedef logic [QUOTIENT_W-1:0] quotient_t;
  typedef logic [MOTION_W-1:0] motion_t;
  typedef logic [2*MOTION_W-1:0] motion_product_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [LEAD_W-1:0] lead_index_t;
  typedef logic [WEIGHT_W-1:0] weight_t;
  typedef logic [SPLIT_W+WEIGHT_W-1:0] split_product_t;
  typedef logic [TOP_W+WEIGHT_W-1:0] top_product_t;
  typedef logic [BLEND_W-1:0] blend_t;
  typedef logic [HIST_W-1:0] history_t;

  localparam motion_t MOTION_MAX = '1;
  localparam weight_t WEIGHT_ONE = weight_t'(256);

  // 2^16 / n for the mean over n taps. n = 1 takes a shift instead, so every entry fits 16 bits.
  // Counts above nine never occur and read zero.
  localparam recip_t RECIP[2**COUNT_W] = '{
      16'd0,
      16'd0,
      16'd32768,
      16'd21845,
      16'd16384,
      16'd13107,
      16'd10923,
      16'd9362,
      16'd8192,
      16'd7282,
      16'd0,
      16'd0,
      16'd0,
      16'd0,
      16'd0,
      16'd0
  };

  // Weight cap 256 * H / (H + 1), one constant per history count.
  typedef weight_t cap_table_t[2**HIST_W];

  function automatic cap_table_t cap_table();
    cap_table_t table_out;
    for (int unsigned history = 0; history < 2 ** HIST_W; history++) begin
      table_out[history] = weight_t'((256 * history) / (history + 1));
    end
    return table_out;
  endfunction

  localparam cap_table_t CAP = cap_table();

  function automatic lead_index_t lead_one(input lin_t value);
    lead_index_t lead;
    lead = '0;
    for (int unsigned bit_index = 1; bit_index < LIN_W; bit_index++) begin
      if (value[bit_index]) lead = lead_index_t'(bit_index);
    end
    return lead;
  endfunction

  // WEIGHTS SEEN BY THE BOUND CHECKER
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                    weight_valid;
  logic                                    weight_ctx;
  logic       [   LANES-1:0][WEIGHT_W-1:0] weight;
  logic       [   LANES-1:0]               weight_trusted;
  logic       [   LANES-1:0]               weight_still;
  logic       [   LANES-1:0][  HIST_W-1:0] weight_history;
  /* verilator lint_on UNUSEDSIGNAL */

  // PIPELINE CONTROL
  logic       [LAST_STAGE:0]               stage_valid;
  beat_info_t                              info_pipe      [LAST_STAGE+1];

  assign stage_valid[0] = in_valid;
  assign info_pipe[0]   = in_info;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid[LAST_STAGE:1] <= '0;
    end else if (clear) begin
      stage_valid[LAST_STAGE:1] <= '0;
    end else begin
      stage_valid[LAST_STAGE:1] <= stage_valid[LAST_STAGE-1:0];
    end
  end

  for (genvar stage = 1; stage <= LAST_STAGE; stage++) begin : g_info
    always_ff @(posedge clk) begin
      if (stage_valid[stage-1]) info_pipe[stage] <= info_pipe[stage-1];
    end
  end

  // Settings of the frame that the beat belongs to.
  logic     frame_ctx_s0;
  logic     frame_enable_s0;
  history_t frame_hist_max_s0;

  assign frame_ctx_s0      = in_info.stamp.ctx;
  assign frame_enable_s0   = cfg[frame_ctx_s0].enable;
  assign frame_hist_max_s0 = cfg[frame_ctx_s0].hist_max;

  // Every stage holding a beat moves the encoder.
  logic encode_advance;

  assign encode_advance = |stage_valid[ENCODE_STAGE-1:STAGES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    pixel_window_t taps;

    assign taps = in_window[lane];

    // Carried to the blend
    typedef struct packed {
      px_class_e   cls;       // of the current centre
      wide_t       cur_wide;
      wide_t       ref_wide;
      logic        allowed;   // the pixel may blend
      logic        trusted;   // centre reference word usable, neither broken nor flagged
      history_t    history;   // H
      logic        ctx;
      table_bank_t bank;
    } carry_t;

    carry_t carry_s1, carry_s2, carry_s3, carry_s4, carry_s5, carry_s6;
    carry_t carry_s7, carry_s8, carry_s9, carry_s10, carry_s11;
    /* verilator lint_off UNUSEDSIGNAL */  // the bank was read at stage 2
    carry_t                 carry_s12;
    /* verilator lint_on UNUSEDSIGNAL */

    // S1: DIFFERENCES, TAP COUNT, LEADING ONE
    diff_t       [TAPS-1:0] up_s1;
    lin_t        [TAPS-1:0] down_s1;
    logic        [TAPS-1:0] part_s1;
    count_t                 count_s1;
    lead_index_t            lead_s1;

    always_ff @(posedge clk) begin
      if (stage_valid[0]) begin
        count_t count;
        count = '0;
        for (int unsigned tap = 0; tap < TAPS; tap++) begin
          cur_tap_t cur;
          ref_tap_t reference;
          cur = taps.cur[tap/3][tap%3];
          reference = taps.ref_tap[tap/3][tap%3];
          up_s1[tap]   <= diff_t'(cur.lin) - diff_t'(reference.lin);
          down_s1[tap] <= reference.lin - cur.lin;
          part_s1[tap] <= reference.good && !cur.invalid;
          count += count_t'(reference.good && !cur.invalid);
        end
        count_s1 <= count;
        lead_s1 <= lead_one(taps.cur[1][1].lin);

        carry_s1.cls <= taps.cur_centre.cls;
        carry_s1.cur_wide <= taps.cur_centre.wide;
        carry_s1.ref_wide <= taps.ref_centre.wide;
        carry_s1.allowed  <= frame_enable_s0 && taps.ref_tap[1][1].good
                             && !taps.ref_centre.saturated
                             && (taps.cur_centre.cls == CLS_VALID
                                 || taps.cur_centre.cls == CLS_CONCEALED);
        carry_s1.trusted <= taps.ref_centre.trusted;
        carry_s1.history  <= (taps.ref_centre.history < frame_hist_max_s0)
                             ? taps.ref_centre.history : frame_hist_max_s0;
        carry_s1.ctx <= frame_ctx_s0;
        carry_s1.bank <= table_bank(in_info.stamp, TBL_NOISE);
      end
    end

    // S2: ABSOLUTE DIFFERENCES, TABLE LOOKUPS
    lin_t   [   TAPS-1:0] abs_s2;
    recip_t               recip_s2;
    logic                 single_s2;
    logic   [NOISE_W-1:0] noise_s2;

    always_ff @(posedge clk) begin
      if (stage_valid[1]) begin
        for (int unsigned tap = 0; tap < TAPS; tap++) begin
          if (!part_s1[tap]) begin
            abs_s2[tap] <= '0;
          end else if (up_s1[tap][DIFF_W-1]) begin
            abs_s2[tap] <= down_s1[tap];
          end else begin
            abs_s2[tap] <= up_s1[tap][LIN_W-1:0];
          end
        end
        recip_s2  <= RECIP[count_s1];
        single_s2 <= count_s1 == count_t'(1);
        noise_s2  <= noise[carry_s1.bank][lead_s1];
        carry_s2  <= carry_s1;
      end
    end

    // S3: SUMS OF THREE
    group_t [TAP_ROWS-1:0] group_s3;
    recip_t                recip_s3;
    logic                  single_s3;
    logic   [ NOISE_W-1:0] noise_s3;

    always_ff @(posedge clk) begin
      if (stage_valid[2]) begin
        for (int unsigned row = 0; row < TAP_ROWS; row++) begin
          group_s3[row] <= group_t'(abs_s2[3*row]) + group_t'(abs_s2[3*row+1])
                         + group_t'(abs_s2[3*row+2]);
        end
        recip_s3  <= recip_s2;
        single_s3 <= single_s2;
        noise_s3  <= noise_s2;
        carry_s3  <= carry_s2;
      end
    end

    // S4: SAD, SATURATED TO 24 BITS
    total_t               total;
    sad_t                 sad_s4;
    recip_t               recip_s4;
    logic                 single_s4;
    logic   [NOISE_W-1:0] noise_s4;

    assign total = total_t'(group_s3[0]) + total_t'(group_s3[1]) + total_t'(group_s3[2]);

    always_ff @(posedge clk) begin
      if (stage_valid[3]) begin
        sad_s4    <= (total[TOTAL_W-1:SAD_W] != '0) ? '1 : total[SAD_W-1:0];
        recip_s4  <= recip_s3;
        single_s4 <= single_s3;
        noise_s4  <= noise_s3;
        carry_s4  <= carry_s3;
      end
    end

    // S5: SAD TIMES THE RECIPROCAL, IN TWO HALVES
    part_t               low_s5;
    part_t               high_s5;
    sad_t                sad_s5;
    logic                single_s5;
    logic  [NOISE_W-1:0] noise_s5;

    always_ff @(posedge clk) begin
      if (stage_valid[4]) begin
        low_s5    <= part_t'(sad_s4[SAD_HALF_W-1:0]) * part_t'(recip_s4);
        high_s5   <= part_t'(sad_s4[SAD_W-1:SAD_HALF_W]) * part_t'(recip_s4);
        sad_s5    <= sad_s4;
        single_s5 <= single_s4;
        noise_s5  <= noise_s4;
        carry_s5  <= carry_s4;
      end
    end

    // S6: PRODUCT
    /* verilator lint_off UNUSEDSIGNAL */  // the low bits fall away in the shift
    quotient_t               product_s6;
    /* verilator lint_on UNUSEDSIGNAL */
    logic      [NOISE_W-1:0] noise_s6;

    always_ff @(posedge clk) begin
      if (stage_valid[5]) begin
        if (single_s5) begin
          product_s6 <= quotient_t'(sad_s5) << RECIP_W;
        end else begin
          product_s6 <= (quotient_t'(high_s5) << SAD_HALF_W) + quotient_t'(low_s5);
        end
        noise_s6 <= noise_s5;
        carry_s6 <= carry_s5;
      end
    end

    // S7: MEAN DIFFERENCE Q
    motion_t               mean_s7;
    logic    [NOISE_W-1:0] noise_s7;

    always_ff @(posedge clk) begin
      if (stage_valid[6]) begin
        mean_s7  <= (product_s6[QUOTIENT_W-1:MEAN_SHIFT+MOTION_W] != '0)
                    ? MOTION_MAX : product_s6[MEAN_SHIFT+:MOTION_W];
        noise_s7 <= noise_s6;
        carry_s7 <= carry_s6;
      end
    end

    // S8: Q TIMES THE NOISE ENTRY
    /* verilator lint_off UNUSEDSIGNAL */  // the low bits fall away in the shift
    motion_product_t scaled_s8;
    /* verilator lint_on UNUSEDSIGNAL */

    always_ff @(posedge clk) begin
      if (stage_valid[7]) begin
        scaled_s8 <= motion_product_t'(mean_s7) * motion_product_t'(noise_s7);
        carry_s8  <= carry_s7;
      end
    end

    // S9: MOTION M
    motion_t motion_s9;

    always_ff @(posedge clk) begin
      if (stage_valid[8]) begin
        motion_s9 <= (scaled_s8[2*MOTION_W-1:NOISE_SHIFT+MOTION_W] != '0)
                     ? MOTION_MAX : scaled_s8[NOISE_SHIFT+:MOTION_W];
        carry_s9 <= carry_s8;
      end
    end

    // S10: AGAINST THE STILL THRESHOLD
    motion_t excess_s10;
    motion_t slope_s10;
    logic    still_s10;

    always_ff @(posedge clk) begin
      if (stage_valid[9]) begin
        still_s10  <= motion_s9 <= cfg[carry_s9.ctx].still;
        excess_s10 <= motion_s9 - cfg[carry_s9.ctx].still;
        slope_s10  <= cfg[carry_s9.ctx].slope;
        carry_s10  <= carry_s9;
      end
    end

    // S11: EXCESS TIMES THE SLOPE
    /* verilator lint_off UNUSEDSIGNAL */  // the low bits fall away in the shift
    motion_product_t ramp_product_s11;
    /* verilator lint_on UNUSEDSIGNAL */
    logic            still_s11;

    always_ff @(posedge clk) begin
      if (stage_valid[10]) begin
        ramp_product_s11 <= motion_product_t'(excess_s10) * motion_product_t'(slope_s10);
        still_s11 <= still_s10;
        carry_s11 <= carry_s10;
      end
    end

    // S12: RAMP AND CAP
    weight_t ramp_s12;
    weight_t cap_s12;
    logic    still_s12;

    always_ff @(posedge clk) begin
      if (stage_valid[11]) begin
        if (still_s11) begin
          ramp_s12 <= WEIGHT_ONE;
        end else if (ramp_product_s11[2*MOTION_W-1:16] != '0) begin
          ramp_s12 <= '0;
        end else begin
          ramp_s12 <= WEIGHT_ONE - weight_t'(ramp_product_s11[15:8]);
        end
        cap_s12   <= CAP[carry_s11.history];
        still_s12 <= still_s11;
        carry_s12 <= carry_s11;
      end
    end

    // S13: WEIGHT AND NEW HISTORY
    weight_t   weight_s13;
    weight_t   keep_s13;
    history_t  history_s13;
    px_class_e class_s13;
    wide_t     cur_wide_s13;
    wide_t     ref_wide_s13;
    logic      trusted_s13;
    logic      still_s13;

    // A pixel that does not blend as still holds only its own frame, so its history restarts at
    // one, or at zero under HMAX = 0.
    always_ff @(posedge clk) begin
      if (stage_valid[12]) begin
        weight_t  chosen;
        history_t hist_max;
        chosen   = !carry_s12.allowed ? '0 : (ramp_s12 < cap_s12) ? ramp_s12 : cap_s12;
        hist_max = cfg[carry_s12.ctx].hist_max;
        weight_s13 <= chosen;
        keep_s13   <= WEIGHT_ONE - chosen;
        if (carry_s12.allowed && still_s12) begin
          history_s13 <= (carry_s12.history < hist_max) ? carry_s12.history + 1'b1 : hist_max;
        end else begin
          history_s13 <= history_t'(hist_max != '0);
        end
        still_s13    <= carry_s12.allowed && still_s12;
        class_s13    <= carry_s12.cls;
        cur_wide_s13 <= carry_s12.cur_wide;
        ref_wide_s13 <= carry_s12.ref_wide;
        trusted_s13  <= carry_s12.trusted;
      end
    end

    assign weight[lane]         = weight_s13;
    assign weight_trusted[lane] = trusted_s13;
    assign weight_still[lane]   = still_s13;
    assign weight_history[lane] = history_s13;

    // S14: PARTIAL PRODUCTS OF THE BLEND
    split_product_t [1:0] cur_part_s14;
    top_product_t         cur_top_s14;
    split_product_t [1:0] ref_part_s14;
    top_product_t         ref_top_s14;
    history_t             history_s14;
    px_class_e            class_s14;

    always_ff @(posedge clk) begin
      if (stage_valid[13]) begin
        for (int unsigned part = 0; part < 2; part++) begin
          cur_part_s14[part] <= split_product_t'(cur_wide_s13[SPLIT_W*part+:SPLIT_W])
                                * split_product_t'(keep_s13);
          ref_part_s14[part] <= split_product_t'(ref_wide_s13[SPLIT_W*part+:SPLIT_W])
                                * split_product_t'(weight_s13);
        end
        cur_top_s14 <= top_product_t'(cur_wide_s13[WIDE_W-1:2*SPLIT_W]) * top_product_t'(keep_s13);
        ref_top_s14 <= top_product_t'(ref_wide_s13[WIDE_W-1:2*SPLIT_W])
                       * top_product_t'(weight_s13);
        history_s14 <= history_s13;
        class_s14 <= class_s13;
      end
    end

    // S15: PRODUCTS
    blend_t cur_blend_s15;
    blend_t ref_blend_s15;
    history_t history_s15;
    px_class_e class_s15;

    always_ff @(posedge clk) begin
      if (stage_valid[14]) begin
        cur_blend_s15 <= (blend_t'(cur_top_s14) << (2 * SPLIT_W))
                         + (blend_t'(cur_part_s14[1]) << SPLIT_W) + blend_t'(cur_part_s14[0]);
        ref_blend_s15 <= (blend_t'(ref_top_s14) << (2 * SPLIT_W))
                         + (blend_t'(ref_part_s14[1]) << SPLIT_W) + blend_t'(ref_part_s14[0]);
        history_s15 <= history_s14;
        class_s15 <= class_s14;
      end
    end

    // S16: BLENDED VALUE IN U20.14
    wide_t    value_s16;
    history_t history_s16;
    px_class_e class_s16;
    blend_t   value_sum;

    assign value_sum = cur_blend_s15 + ref_blend_s15 + blend_t'(128);

    always_ff @(posedge clk) begin
      if (stage_valid[15]) begin
        value_s16   <= wide_t'(value_sum >> 8);
        history_s16 <= history_s15;
        class_s16   <= class_s15;
      end
    end

    // ROUND TO A SAMPLE
    // With weight 0 the value is W of the centre, which the encoder gives back as the centre
    // sample itself.
    hdr_t rounded;

    da_sample_enc u_enc (
        .clk       (clk),
        .advance   (encode_advance),
        .in_value  (value_s16),
        .in_cls    (class_s16),
        .out_sample(rounded)
    );

    history_t history_pipe[ENCODE_STAGE:STAGES];

    assign history_pipe[STAGES] = history_s16;

    for (genvar stage = STAGES + 1; stage <= ENCODE_STAGE; stage++) begin : g_encode_side
      always_ff @(posedge clk) begin
        if (stage_valid[stage-1]) history_pipe[stage] <= history_pipe[stage-1];
      end
    end

    // OUTPUT
    always_ff @(posedge clk) begin
      if (stage_valid[ENCODE_STAGE]) begin
        out_px[lane]      <= rounded;
        out_history[lane] <= history_pipe[ENCODE_STAGE];
      end
    end
  end

  assign weight_valid = stage_valid[13];
  assign weight_ctx   = info_pipe[13].stamp.ctx;
  assign out_valid    = stage_valid[LAST_STAGE];
  assign out_info  = info_pipe[LAST_STAGE];

endmodule
