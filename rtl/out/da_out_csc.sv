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
  localparam int unsigned PART_W = DISP_W / 2;  // each half of a sample
  localparam int unsigned PARTIAL_W = 16 + PART_W + 1;
  localparam int unsigned PRODUCT_W = 16 + DISP_W + 1;
  localparam int unsigned SUM_W = PRODUCT_W + 2;
  localparam int unsigned LEVEL_W = SUM_W - FRAC_SHIFT;

  typedef logic signed [PARTIAL_W-1:0] partial_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic [COMPONENTS-1:0][DISP_W-1:0] channels_t;  // [R, G, B]

  logic     [STAGES-1:0]                                 valid_q;
  logic     [STAGES-1:0][    SIDE_W-1:0]                 side_q;

  partial_t [ LANES-1:0][COMPONENTS-1:0][COMPONENTS-1:0] high_s1;
  partial_t [ LANES-1:0][COMPONENTS-1:0][COMPONENTS-1:0] low_s1;
  logic                                                  ctx_s1;
  product_t [ LANES-1:0][COMPONENTS-1:0][COMPONENTS-1:0] product_s2;
  logic                                                  ctx_s2;
  sum_t     [ LANES-1:0][COMPONENTS-1:0]                 total_s3;

  function automatic partial_t times(input logic [15:0] coef, input logic [PART_W-1:0] part);
    return partial_t'($signed(coef)) * partial_t'($signed({1'b0, part}));
  endfunction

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

  // PARTIAL PRODUCTS
  // Each sample is split into two halves, so no multiply is wider than 16 x 7.
  always_ff @(posedge clk) begin
    if (in_valid) begin
      ctx_s1 <= in_ctx;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        channels_t pixel;
        pixel = {in_px[lane].b, in_px[lane].g, in_px[lane].r};
        for (int unsigned row = 0; row < COMPONENTS; row++) begin
          for (int unsigned col = 0; col < COMPONENTS; col++) begin
            high_s1[lane][row][col] <= times(in_coef[row][col], pixel[col][DISP_W-1:PART_W]);
            low_s1[lane][row][col]  <= times(in_coef[row][col], pixel[col][PART_W-1:0]);
          end
        end
      end
    end
  end

  // PRODUCTS
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      ctx_s2 <= ctx_s1;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        for (int unsigned row = 0; row < COMPONENTS; row++) begin
          for (int unsigned col = 0; col < COMPONENTS; col++) begin
            product_s2[lane][row][col] <= (product_t'(high_s1[lane][row][col]) <<< PART_W) +
                product_t'(low_s1[lane][row][col]);
          end
        end
      end
    end
  end

  // TOTAL
  // The offset and the rounding half share one constant above the binary point.
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        for (int unsigned row = 0; row < COMPONENTS; row++) begin
          total_s3[lane][row] <= sum_t'(product_s2[lane][row][0]) +
              sum_t'(product_s2[lane][row][1]) + sum_t'(product_s2[lane][row][2]) +
              sum_t'({regs_out_cfg[ctx_s2].offset[row], 1'b1, 14'b0});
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
