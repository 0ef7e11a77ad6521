// Defective-pixel replacement, black level and white level of one pixel.
module da_fe_dpc
  import da_pkg::*;
  import da_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // WINDOW, REGISTERED BY THE CALLER
    input logic pixel_valid_s4,
    input raw_t pixel_centre_s4,
    input raw_t pixel_up_s4,
    input raw_t pixel_down_s4,
    input raw_t pixel_left_s4,
    input raw_t pixel_right_s4,
    input raw_t pixel_up_left_s4,
    input raw_t pixel_up_right_s4,
    input raw_t pixel_down_left_s4,
    input raw_t pixel_down_right_s4,
    input logic pixel_lost_s4,

    // SETTINGS OF THE BEAT IN EACH STAGE
    input logic cfg_dpc_enable_s5,
    input raw_t cfg_dpc_threshold_s5,
    input raw_t cfg_black_s6,
    input raw_t cfg_white_s6,

    output logic   dpc_replaced_s6,
    output level_t dpc_level_s7,
    output logic   dpc_sat_s7
);

  localparam int unsigned SUM_W = RAW_W + 2;
  localparam int unsigned WIDE_RAW_W = RAW_W + 1;

  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [WIDE_RAW_W-1:0] wide_raw_t;

  raw_t neighbour_max_s4;
  raw_t neighbour_min_s4;
  sum_t axial_sum_s4;

  logic pixel_valid_s5;
  raw_t centre_s5;
  raw_t neighbour_max_s5;
  raw_t neighbour_min_s5;
  sum_t axial_sum_s5;
  logic lost_s5;
  logic outlier_s5;
  logic replace_s5;

  logic pixel_valid_s6;
  raw_t corrected_s6;

  // NEIGHBOUR RANGE AND AXIAL MEAN
  always_comb begin
    raw_t neighbours[8];
    raw_t pair_max  [4];
    raw_t pair_min  [4];
    raw_t half_max  [2];
    raw_t half_min  [2];
    neighbours[0] = pixel_up_left_s4;
    neighbours[1] = pixel_up_s4;
    neighbours[2] = pixel_up_right_s4;
    neighbours[3] = pixel_left_s4;
    neighbours[4] = pixel_right_s4;
    neighbours[5] = pixel_down_left_s4;
    neighbours[6] = pixel_down_s4;
    neighbours[7] = pixel_down_right_s4;

    // Three compare levels in place of a chain of seven, which does not fit
    // the stage. Each pair shares one compare for its minimum and maximum.
    for (int unsigned pair = 0; pair < 4; pair++) begin
      if (neighbours[2*pair] > neighbours[2*pair+1]) begin
        pair_max[pair] = neighbours[2*pair];
        pair_min[pair] = neighbours[2*pair+1];
      end else begin
        pair_max[pair] = neighbours[2*pair+1];
        pair_min[pair] = neighbours[2*pair];
      end
    end

    for (int unsigned half = 0; half < 2; half++) begin
      half_max[half] = (pair_max[2*half] > pair_max[2*half+1]) ? pair_max[2*half] : pair_max[2*half+1];
      half_min[half] = (pair_min[2*half] < pair_min[2*half+1]) ? pair_min[2*half] : pair_min[2*half+1];
    end

    neighbour_max_s4 = (half_max[0] > half_max[1]) ? half_max[0] : half_max[1];
    neighbour_min_s4 = (half_min[0] < half_min[1]) ? half_min[0] : half_min[1];
  end

  assign axial_sum_s4 = sum_t'(pixel_up_s4) + sum_t'(pixel_down_s4) + sum_t'(pixel_left_s4) +
      sum_t'(pixel_right_s4) + sum_t'(2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pixel_valid_s5 <= 1'b0;
      pixel_valid_s6 <= 1'b0;
    end else begin
      pixel_valid_s5 <= pixel_valid_s4;
      pixel_valid_s6 <= pixel_valid_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (pixel_valid_s4) begin
      centre_s5 <= pixel_centre_s4;
      neighbour_max_s5 <= neighbour_max_s4;
      neighbour_min_s5 <= neighbour_min_s4;
      axial_sum_s5 <= axial_sum_s4;
      lost_s5 <= pixel_lost_s4;
    end
  end

  // OUTLIER TEST
  assign outlier_s5 =
      (wide_raw_t'(centre_s5) > wide_raw_t'(neighbour_max_s5) + wide_raw_t'(cfg_dpc_threshold_s5)) ||
      (wide_raw_t'(centre_s5) + wide_raw_t'(cfg_dpc_threshold_s5) < wide_raw_t'(neighbour_min_s5));
  assign replace_s5 = lost_s5 || (cfg_dpc_enable_s5 && outlier_s5);

  always_ff @(posedge clk) begin
    if (pixel_valid_s5) begin
      dpc_replaced_s6 <= replace_s5;
      corrected_s6 <= replace_s5 ? raw_t'(axial_sum_s5 >> 2) : centre_s5;
    end
  end

  // BLACK AND WHITE LEVEL
  always_ff @(posedge clk) begin
    if (pixel_valid_s6) begin
      dpc_sat_s7   <= corrected_s6 >= cfg_white_s6;
      dpc_level_s7 <= (corrected_s6 > cfg_black_s6) ? corrected_s6 - cfg_black_s6 : '0;
    end
  end

endmodule
