// RGB to YUV matrix with offsets and clamp for the two pixels of a beat.
module da_out_csc
  import da_pkg::*;
  import da_out_pkg::*;
#(
    parameter int unsigned SIDE_W = 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        clear,
    input  logic                        in_valid,
    input  rgb_disp_t [ LANES-1:0]      in_px,
    input  coef_t                       in_coef,       // of the beat's context
    input  logic                        in_ctx,
    input  logic      [SIDE_W-1:0]      in_side,
    input  out_cfg_t  [       1:0]      regs_out_cfg,
    output logic                        out_valid,
    output yuv_t      [ LANES-1:0][2:0] out_yuv,       // [lane][Y, U, V]
    output logic      [SIDE_W-1:0]      out_side
);

  localparam int unsigned COMPONENTS = 3;
  localparam int unsigned STAGES = 4;
  localparam int unsigned FRAC_SHIFT = 15;  // s2.13 times 1/4 for 12 to 10 bits
  localparam int unsigned PRODUCT_W = 16 + DISP_W + 1;
  localparam int unsigned SUM_W = PRODUCT_W + 2;
  localparam int unsigned LEVEL_W = SUM_W - FRAC_SHIFT;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [LEVEL_W-1:0] level_t;

  logic     [STAGES-1:0]                                 valid_q;
  logic     [STAGES-1:0][    SIDE_W-1:0]                 side_q;

  product_t [ LANES-1:0][COMPONENTS-1:0][COMPONENTS-1:0] product_s1;
  logic                                                  ctx_s1;
  sum_t     [ LANES-1:0][COMPONENTS-1:0]                 pair_s2;
  sum_t     [ LANES-1:0][COMPONENTS-1:0]                 rest_s2;
  sum_t     [ LANES-1:0][COMPONENTS-1:0]                 total_s3;

  // VALID CHAIN
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  // SIDEBAND
  always_ff @(posedge clk) begin
    if (in_valid) side_q[0] <= in_side;
    for (int unsigned stage = 1; stage < STAGES; stage++) begin
      if (valid_q[stage-1]) side_q[stage] <= side_q[stage-1];
    end
  end

  assign out_side = side_q[STAGES-1];

  // PRODUCTS
  always_ff @(posedge clk) begin
    if (in_valid) begin
      ctx_s1 <= in_ctx;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        for (int unsigned row = 0; row < COMPONENTS; row++) begin
          product_s1[lane][row][0] <= product_t'($signed(
              in_coef[row][0]
          )) * product_t'($signed(
              {1'b0, in_px[lane].r}
          ));
          product_s1[lane][row][1] <= product_t'($signed(
              in_coef[row][1]
          )) * product_t'($signed(
              {1'b0, in_px[lane].g}
          ));
          product_s1[lane][row][2] <= product_t'($signed(
              in_coef[row][2]
          )) * product_t'($signed(
              {1'b0, in_px[lane].b}
          ));
        end
      end
    end
  end

  // PARTIAL SUMS
  // The offset and the rounding half share one constant above the binary point.
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        for (int unsigned row = 0; row < COMPONENTS; row++) begin
          pair_s2[lane][row] <= sum_t'(product_s1[lane][row][0]) + sum_t'(product_s1[lane][row][1]);
          rest_s2[lane][row] <= sum_t'(product_s1[lane][row][2]) +
                                sum_t'({regs_out_cfg[ctx_s1].offset[row], 1'b1, 14'b0});
        end
      end
    end
  end

  // TOTAL
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        for (int unsigned row = 0; row < COMPONENTS; row++) begin
          total_s3[lane][row] <= pair_s2[lane][row] + rest_s2[lane][row];
        end
      end
    end
  end

  // CLAMP
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        for (int unsigned row = 0; row < COMPONENTS; row++) begin
          level_t level;
          level = level_t'(total_s3[lane][row] >>> FRAC_SHIFT);
          if (level < 0) begin
            out_yuv[lane][row] <= '0;
          end else if (level > level_t'(2 ** YUV_W - 1)) begin
            out_yuv[lane][row] <= '1;
          end else begin
            out_yuv[lane][row] <= yuv_t'(level);
          end
        end
      end
    end
  end

  assign out_valid = valid_q[STAGES-1];

endmodule
