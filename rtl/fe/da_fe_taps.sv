// Edge rule and DPC tap choice of one exposure lane's 5 x 5 window.
module da_fe_taps
  import da_pkg::*;
  import da_fe_pkg::*;
#(
    parameter bit LANE = 1'b0
) (
    input logic clk,

    // BEAT
    input logic tap_enable_s3,
    input logic tap_rgbir4_s3,    // 4x4 RGB-IR frame
    input logic tap_diagonal_s3,  // R or B site of a 4x4 frame
    input logic tap_up_out_s3,    // row y - 2 outside the frame
    input logic tap_down_out_s3,
    input logic tap_left_out_s3,  // column x - 2 outside the frame
    input logic tap_right_out_s3,

    // COLUMNS X - 2, X AND X + 2 OF THIS LANE
    input tap_column_t tap_left_s3,
    input tap_column_t tap_centre_s3,
    input tap_column_t tap_right_s3,

    output raw_t pixel_centre_s4,
    output raw_t pixel_up_s4,
    output raw_t pixel_down_s4,
    output raw_t pixel_left_s4,
    output raw_t pixel_right_s4,
    output raw_t pixel_up_left_s4,
    output raw_t pixel_up_right_s4,
    output raw_t pixel_down_left_s4,
    output raw_t pixel_down_right_s4
);

  tap_column_t left;
  tap_column_t right;
  raw_t up;
  raw_t down;
  raw_t centre_left;
  raw_t centre_right;
  raw_t up_left;
  raw_t up_right;
  raw_t down_left;
  raw_t down_right;

  // Bayer and 2x2 frames mirror about the edge. Column -2 is column 2 and -1 is 1, which for
  // the first beat are this lane's column x + 2 in lane 0 and the centre column in lane 1.
  // Column W is W - 2 and W + 1 is W - 3, the centre column in lane 0 and column x - 2 in lane 1.
  // The s2 row sources have already mirrored the rows.
  always_comb begin
    left  = tap_left_s3;
    right = tap_right_s3;
    if (tap_left_out_s3) left = LANE ? tap_centre_s3 : tap_right_s3;
    if (tap_right_out_s3) right = LANE ? tap_left_s3 : tap_centre_s3;
  end

  // A 4x4 tap outside the frame takes its partner through the centre. The s2 row sources have
  // put row y + 2 in place of row y - 2 outside the frame, and the reverse, so a row outside
  // only needs the column swap here. Near a corner the partner lies outside too, and the tap is
  // then mirrored through the centre in its outside direction only.
  always_comb begin
    up   = tap_centre_s3.up;
    down = tap_centre_s3.down;
    if (!tap_rgbir4_s3) begin
      centre_left = left.centre;
      centre_right = right.centre;
      up_left = left.up;
      up_right = right.up;
      down_left = left.down;
      down_right = right.down;
    end else begin
      centre_left  = tap_left_out_s3 ? tap_right_s3.centre : tap_left_s3.centre;
      centre_right = tap_right_out_s3 ? tap_left_s3.centre : tap_right_s3.centre;
      if (tap_up_out_s3) begin
        up_left  = tap_right_out_s3 ? tap_left_s3.up : tap_right_s3.up;
        up_right = tap_left_out_s3 ? tap_right_s3.up : tap_left_s3.up;
      end else begin
        up_left  = tap_left_out_s3 ? tap_right_s3.down : tap_left_s3.up;
        up_right = tap_right_out_s3 ? tap_left_s3.down : tap_right_s3.up;
      end
      if (tap_down_out_s3) begin
        down_left  = tap_right_out_s3 ? tap_left_s3.down : tap_right_s3.down;
        down_right = tap_left_out_s3 ? tap_right_s3.down : tap_left_s3.down;
      end else begin
        down_left  = tap_left_out_s3 ? tap_right_s3.up : tap_left_s3.down;
        down_right = tap_right_out_s3 ? tap_left_s3.up : tap_right_s3.down;
      end
    end

    // R and B sites of a 4x4 frame see only their four diagonals, which take the axial places
    // too, so the range and the mean of the DPC cover the diagonals alone.
    if (tap_diagonal_s3) begin
      up = up_left;
      down = down_right;
      centre_left = down_left;
      centre_right = up_right;
    end
  end

  always_ff @(posedge clk) begin
    if (tap_enable_s3) begin
      pixel_centre_s4 <= tap_centre_s3.centre;
      pixel_up_s4 <= up;
      pixel_down_s4 <= down;
      pixel_left_s4 <= centre_left;
      pixel_right_s4 <= centre_right;
      pixel_up_left_s4 <= up_left;
      pixel_up_right_s4 <= up_right;
      pixel_down_left_s4 <= down_left;
      pixel_down_right_s4 <= down_right;
    end
  end

endmodule
