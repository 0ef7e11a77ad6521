// Luminance, histogram bin, AWB test and zone of the pixels of one beat.
module da_stats_pixel
  import da_pkg::*;
  import da_stats_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_abort,

    input logic [            1:0] frame_width_code,
    input logic [            1:0] frame_height_code,
    input logic [AWB_LEVEL_W-1:0] frame_awb_level,

    input logic                  input_pixel_valid_s1,
    input rgb_lin_t  [LANES-1:0] input_pixel_px_s1,
    input beat_idx_t             input_pixel_column_s1,  // beat index within the row
    input row_t                  input_pixel_row_s1,
    input logic                  input_pixel_flush_s1,   // last beat of a zone row

    output logic                   pixel_valid_s3,
    output bin_t       [LANES-1:0] pixel_bin_s3,
    output beat_sums_t             pixel_sums_s3,
    output zone_axis_t             pixel_zone_x_s3,
    output zone_axis_t             pixel_zone_y_s3,
    output logic                   pixel_flush_s3,
    output logic                   pixel_ctrl_busy   // a beat in stage 2 or 3
);

  localparam int unsigned ZONE_SHIFT = 5;
  localparam logic [LUMA_W-1:0] LUMA_ZONE_MAX = LUMA_W'((1 << LUMA_ZONE_W) - 1);

  function automatic bin_t luma_bin(input logic [LUMA_W-1:0] luma);
    int unsigned lead;
    lead = 0;
    for (int unsigned position = 0; position < LUMA_W; position++) begin
      if (luma[position]) lead = position;
    end
    if (luma < LUMA_W'(32)) return bin_t'(luma >> 1);
    return bin_t'(16 * (lead - 4)) + bin_t'(4'(luma >> (lead - 4)));
  endfunction

  function automatic logic [COLOUR_W:0] awb_sum(input logic [LANES-1:0] awb,
                                                input logic [LANES-1:0][COLOUR_W-1:0] channel);
    return (awb[0] ? {1'b0, channel[0]} : '0) + (awb[1] ? {1'b0, channel[1]} : '0);
  endfunction

  function automatic logic [LUMA_ZONE_W-1:0] zone_luma(input logic [LUMA_W-1:0] luma);
    return (luma > LUMA_ZONE_MAX) ? LUMA_ZONE_W'(LUMA_ZONE_MAX) : luma[LUMA_ZONE_W-1:0];
  endfunction

  function automatic zone_axis_t zone_index(input logic [ROW_W-1:0] position,
                                            input int unsigned shift);
    logic [ROW_W-1:0] zone;
    zone = position >> shift;
    return (zone > ROW_W'(ZONES_X - 1)) ? zone_axis_t'(ZONES_X - 1) : zone_axis_t'(zone);
  endfunction

  // STAGE 2: LUMINANCE AND AWB TEST
  logic                                 valid_s2;
  logic       [LANES-1:0][  LUMA_W-1:0] luma_s2;
  logic       [LANES-1:0][COLOUR_W-1:0] red_s2;
  logic       [LANES-1:0][COLOUR_W-1:0] green_s2;
  logic       [LANES-1:0][COLOUR_W-1:0] blue_s2;
  logic       [LANES-1:0]               awb_s2;
  zone_axis_t                           zone_x_s2;
  zone_axis_t                           zone_y_s2;
  logic                                 flush_s2;

  logic       [LANES-1:0][  LUMA_W-1:0] luma_d;
  logic       [LANES-1:0]               awb_d;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [LIN_W+1:0] weighted;
      weighted = {2'b00, input_pixel_px_s1[lane].r} + {1'b0, input_pixel_px_s1[lane].g, 1'b0} +
          {2'b00, input_pixel_px_s1[lane].b};
      luma_d[lane] = LUMA_W'(weighted >> 8);
      awb_d[lane] = (input_pixel_px_s1[lane].r[LIN_W-1:LIN_FRAC_W] < COLOUR_W'(frame_awb_level))
          && (input_pixel_px_s1[lane].g[LIN_W-1:LIN_FRAC_W] < COLOUR_W'(frame_awb_level))
          && (input_pixel_px_s1[lane].b[LIN_W-1:LIN_FRAC_W] < COLOUR_W'(frame_awb_level));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= input_pixel_valid_s1 && !ctrl_all_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (input_pixel_valid_s1) begin
      luma_s2 <= luma_d;
      awb_s2  <= awb_d;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        red_s2[lane]   <= input_pixel_px_s1[lane].r[LIN_W-1:LIN_FRAC_W];
        green_s2[lane] <= input_pixel_px_s1[lane].g[LIN_W-1:LIN_FRAC_W];
        blue_s2[lane]  <= input_pixel_px_s1[lane].b[LIN_W-1:LIN_FRAC_W];
      end
      zone_x_s2 <= zone_index(
          ROW_W'(input_pixel_column_s1), ZONE_SHIFT - 1 + 32'(frame_width_code)
      );
      zone_y_s2 <= zone_index(input_pixel_row_s1, ZONE_SHIFT + 32'(frame_height_code));
      flush_s2 <= input_pixel_flush_s1;
    end
  end

  // STAGE 3: BINS AND LANE SUMS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pixel_valid_s3 <= 1'b0;
    end else begin
      pixel_valid_s3 <= valid_s2 && !ctrl_all_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        pixel_bin_s3[lane] <= luma_bin(luma_s2[lane]);
      end
      pixel_sums_s3.r <= awb_sum(awb_s2, red_s2);
      pixel_sums_s3.g <= awb_sum(awb_s2, green_s2);
      pixel_sums_s3.b <= awb_sum(awb_s2, blue_s2);
      pixel_sums_s3.awb_count <= {1'b0, awb_s2[0]} + {1'b0, awb_s2[1]};
      pixel_sums_s3.y <= {1'b0, zone_luma(luma_s2[0])} + {1'b0, zone_luma(luma_s2[1])};
      pixel_zone_x_s3 <= zone_x_s2;
      pixel_zone_y_s3 <= zone_y_s2;
      pixel_flush_s3 <= flush_s2;
    end
  end

  assign pixel_ctrl_busy = valid_s2 || pixel_valid_s3;

endmodule
