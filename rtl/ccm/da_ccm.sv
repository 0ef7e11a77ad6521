// Colour matrix: signed 3 x 3 matrix with offsets on linear RGB, and an IR column for RGB-IR.
module da_ccm
  import da_pkg::*;
#(
    parameter int unsigned BUFFER_DEPTH = 12
) (
    input  logic clk,
    input  logic rst_n,
    input  logic ctrl_all_abort,
    output logic ccm_ctrl_idle,

    // SETTINGS
    input ccm_cfg_t [1:0] regs_ccm_cfg,

    // BEATS
    input  logic       dms_ccm_valid,
    input  rgbi_beat_t dms_ccm_beat,
    output logic       ccm_dms_ready,
    output logic       ccm_tone_valid,
    output rgb_beat_t  ccm_tone_beat,
    input  logic       tone_ccm_ready,

    output ecc_status_t ccm_regs_buffer
);

  localparam int unsigned STAGES = 7;
  localparam int unsigned CHANNELS = 3;
  localparam int unsigned INPUTS = 4;  // R, G, B and the IR estimate
  localparam int unsigned COEF_W = 16;
  localparam int unsigned COEF_FRAC_W = 12;
  localparam int unsigned PART_W = 13;  // each half of a 26-bit value
  localparam int unsigned PARTIAL_W = COEF_W + PART_W + 1;
  localparam int unsigned PROD_W = COEF_W + LIN_W + 2;
  localparam int unsigned SUM_W = PROD_W + 2;
  localparam int unsigned OFFSET_SHIFT = LIN_FRAC_W + COEF_FRAC_W;

  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [PARTIAL_W-1:0] partial_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef lin_t [CHANNELS-1:0] channels_t;  // [0] R, [1] G, [2] B
  typedef lin_t [INPUTS-1:0] inputs_t;  // [3] IR

  typedef struct packed {
    mark_t   mark;
    stamp_t  stamp;
    ir_lin_t ir;
  } info_t;

  function automatic partial_t times(input coef_t coef, input logic [PART_W-1:0] part);
    logic signed [PART_W:0] part_signed;
    part_signed = $signed({1'b0, part});
    return partial_t'(coef) * partial_t'(part_signed);
  endfunction

  // INPUT SKID
  logic       skid_valid;
  logic       skid_ready;
  rgbi_beat_t skid_beat;

  da_skid #(
      .WIDTH($bits(rgbi_beat_t))
  ) u_in_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctrl_all_abort),
      .in_valid (dms_ccm_valid),
      .in_ready (ccm_dms_ready),
      .in_data  (dms_ccm_beat),
      .out_valid(skid_valid),
      .out_ready(skid_ready),
      .out_data (skid_beat)
  );

  // CREDITS AND CONTEXT
  logic frame_ctx;
  logic beat_ctx;
  logic take;
  logic buffer_room;
  logic buffer_idle;

  assign skid_ready = !ctrl_all_abort && buffer_room;
  assign take = skid_valid && skid_ready;
  assign beat_ctx = skid_beat.mark.sof ? skid_beat.stamp.ctx : frame_ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_ctx <= 1'b0;
    end else if (take) begin
      frame_ctx <= beat_ctx;
    end
  end

  // PIPELINE CONTROL
  logic  [STAGES:0] stage_valid;
  info_t [STAGES:0] stage_info;

  assign stage_valid[0] = take;
  assign stage_info[0]  = '{mark: skid_beat.mark, stamp: skid_beat.stamp, ir: skid_beat.ir};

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

  // S1: SETTINGS OF THE BEAT'S FRAME
  logic [CHANNELS-1:0][COEF_W-1:0] offset_s1;
  logic [CHANNELS-1:0][COEF_W-1:0] offset_s2;
  logic [CHANNELS-1:0][COEF_W-1:0] offset_s3;
  logic [CHANNELS-1:0][COEF_W-1:0] offset_s4;
  logic [CHANNELS-1:0][COEF_W-1:0] offset_s5;
  logic                            ir_column;

  assign ir_column = regs_ccm_cfg[beat_ctx].ir_column;

  always_ff @(posedge clk) begin
    if (stage_valid[0]) offset_s1 <= regs_ccm_cfg[beat_ctx].offset;
    if (stage_valid[1]) offset_s2 <= offset_s1;
    if (stage_valid[2]) offset_s3 <= offset_s2;
    if (stage_valid[3]) offset_s4 <= offset_s3;
    if (stage_valid[4]) offset_s5 <= offset_s4;
  end

  // MATRIX PER LANE
  rgb_lin_t [LANES-1:0] lane_out;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    inputs_t                                            pixel_s1;
    (* keep *)
    logic      [CHANNELS-1:0][  INPUTS-1:0][COEF_W-1:0] coef_s1;
    partial_t  [CHANNELS-1:0][  INPUTS-1:0]             high_s2;
    partial_t  [CHANNELS-1:0][  INPUTS-1:0]             low_s2;
    prod_t     [CHANNELS-1:0][  INPUTS-1:0]             prod_s3;
    sum_t      [CHANNELS-1:0]                           first_s4;
    sum_t      [CHANNELS-1:0]                           second_s4;
    sum_t      [CHANNELS-1:0]                           total_s5;
    sum_t      [CHANNELS-1:0]                           rounded_s6;
    channels_t                                          out_s7;
    logic      [  STAGES-1:1][CHANNELS-1:0]             saturate;  // per stage

    // Each lane loads its own copy of the coefficients, kept apart in synthesis, so that
    // no register drives the multipliers of both lanes. Bayer frames load a zero IR column.
    always_ff @(posedge clk) begin
      if (stage_valid[0]) begin
        pixel_s1 <= {
          skid_beat.px[lane].ir, skid_beat.px[lane].b, skid_beat.px[lane].g, skid_beat.px[lane].r
        };
        for (int unsigned row = 0; row < CHANNELS; row++) begin
          coef_s1[row][CHANNELS-1:0] <= regs_ccm_cfg[beat_ctx].coef[row][CHANNELS-1:0];
          coef_s1[row][3] <= ir_column ? regs_ccm_cfg[beat_ctx].coef[row][3] : '0;
          saturate[1][row] <= ir_column && skid_beat.px[lane].ir_saturated
              && regs_ccm_cfg[beat_ctx].coef[row][3] != '0;
        end
      end
    end

    for (genvar stage = 2; stage < STAGES; stage++) begin : g_saturate
      always_ff @(posedge clk) begin
        if (stage_valid[stage-1]) saturate[stage] <= saturate[stage-1];
      end
    end

    // S2: PARTIAL PRODUCTS
    always_ff @(posedge clk) begin
      if (stage_valid[1]) begin
        for (int unsigned row = 0; row < CHANNELS; row++) begin
          for (int unsigned col = 0; col < INPUTS; col++) begin
            high_s2[row][col] <= times($signed(coef_s1[row][col]), pixel_s1[col][LIN_W-1:PART_W]);
            low_s2[row][col]  <= times($signed(coef_s1[row][col]), pixel_s1[col][PART_W-1:0]);
          end
        end
      end
    end

    // S3: PRODUCTS
    always_ff @(posedge clk) begin
      if (stage_valid[2]) begin
        for (int unsigned row = 0; row < CHANNELS; row++) begin
          for (int unsigned col = 0; col < INPUTS; col++) begin
            prod_s3[row][col] <= (prod_t'(high_s2[row][col]) <<< PART_W) + prod_t'(low_s2[row][col]);
          end
        end
      end
    end

    // S4: PAIR SUMS
    always_ff @(posedge clk) begin
      if (stage_valid[3]) begin
        for (int unsigned row = 0; row < CHANNELS; row++) begin
          first_s4[row]  <= sum_t'(prod_s3[row][0]) + sum_t'(prod_s3[row][1]);
          second_s4[row] <= sum_t'(prod_s3[row][2]) + sum_t'(prod_s3[row][3]);
        end
      end
    end

    // S5: PRODUCT SUM
    always_ff @(posedge clk) begin
      if (stage_valid[4]) begin
        for (int unsigned row = 0; row < CHANNELS; row++) begin
          total_s5[row] <= first_s4[row] + second_s4[row];
        end
      end
    end

    // S6: OFFSET AND ROUNDING BIAS
    // The offset and the half-step bias share no bits, so they join without an adder.
    always_ff @(posedge clk) begin
      if (stage_valid[5]) begin
        for (int unsigned row = 0; row < CHANNELS; row++) begin
          rounded_s6[row] <= total_s5[row] +
              sum_t'($signed({offset_s5[row], OFFSET_SHIFT'(1) << (COEF_FRAC_W - 1)}));
        end
      end
    end

    // S7: SCALE AND CLAMP
    function automatic lin_t clamp(input sum_t total);
      sum_t scaled;
      scaled = total >>> COEF_FRAC_W;
      if (scaled < 0) return '0;
      if (scaled > sum_t'(LIN_MAX)) return LIN_MAX;
      return lin_t'(scaled);
    endfunction

    always_ff @(posedge clk) begin
      if (stage_valid[6]) begin
        for (int unsigned row = 0; row < CHANNELS; row++) begin
          out_s7[row] <= saturate[6][row] ? LIN_MAX : clamp(rounded_s6[row]);
        end
      end
    end

    assign lane_out[lane] = '{r: out_s7[0], g: out_s7[1], b: out_s7[2]};
  end

  // OUTPUT BUFFER
  rgb_beat_t buffer_in_beat;

  assign buffer_in_beat.mark  = stage_info[STAGES].mark;
  assign buffer_in_beat.stamp = stage_info[STAGES].stamp;
  assign buffer_in_beat.px    = lane_out;
  assign buffer_in_beat.ir    = stage_info[STAGES].ir;

  da_elastic #(
      .WIDTH($bits(rgb_beat_t)),
      .DEPTH(BUFFER_DEPTH)
  ) u_buffer (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (ctrl_all_abort),
      .reserve      (take),
      .room         (buffer_room),
      .idle         (buffer_idle),
      .in_valid     (stage_valid[STAGES]),
      .in_data      (buffer_in_beat),
      .out_valid    (ccm_tone_valid),
      .out_ready    (tone_ccm_ready),
      .out_data     (ccm_tone_beat),
      .corrected    (ccm_regs_buffer.corrected),
      .uncorrectable(ccm_regs_buffer.uncorrectable)
  );

  assign ccm_ctrl_idle = buffer_idle && !skid_valid;

endmodule
