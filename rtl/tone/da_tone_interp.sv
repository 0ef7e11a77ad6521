// Bilinear zone gain of both pixels of a beat.
module da_tone_interp
  import da_pkg::*;
#(
    parameter int unsigned COPIES = 1  // readers of each lane's gain
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // FRAME SETTINGS, READ WITH THE FIRST STAGE
    input logic  [      1:0] zone_width_code,
    input logic  [      1:0] zone_height_code,
    input logic  [      3:0] zone_last_x,
    input gain_t [ZONES-1:0] active_gain,

    // BEAT AT THE TAKE
    input logic             in_valid,
    input logic [COL_W-1:0] in_column,       // pixel column of lane 0
    input logic [      3:0] in_row_first,
    input logic [      3:0] in_row_second,
    input logic [      7:0] in_row_fraction,

    output logic                          out_valid,
    output gain_t [LANES-1:0][COPIES-1:0] out_gain
);

  localparam int unsigned STAGES = 7;
  localparam int unsigned FRACTION_W = 8;
  localparam int unsigned WEIGHT_W = FRACTION_W + 1;
  localparam int unsigned PRODUCT_W = GAIN_W + WEIGHT_W;
  localparam int unsigned CORNERS = 4;

  typedef logic [FRACTION_W-1:0] fraction_t;
  typedef logic [WEIGHT_W-1:0] weight_t;
  typedef logic [PRODUCT_W-1:0] product_t;
  typedef gain_t [ZONES_X-1:0] grid_row_t;

  // Corner order: top left, top right, bottom left, bottom right.
  typedef enum int unsigned {
    TOP_LEFT     = 0,
    TOP_RIGHT    = 1,
    BOTTOM_LEFT  = 2,
    BOTTOM_RIGHT = 3
  } corner_e;

  logic      [ STAGES-1:0]              valid_q;

  logic      [  COL_W-1:0]              column_s1;
  logic      [        3:0]              row_first_s1;
  logic      [        3:0]              row_second_s1;
  fraction_t                            fraction_y_s1;

  grid_row_t                            row_top_s2;
  grid_row_t                            row_bottom_s2;
  logic      [        3:0]              column_first_s2;
  logic      [        3:0]              column_second_s2;
  fraction_t [  LANES-1:0]              fraction_x_s2;
  fraction_t                            fraction_y_s2;
  logic      [        1:0]              width_code_s2;
  logic      [        1:0]              height_code_s2;

  gain_t     [CORNERS-1:0]              corner_s3;
  fraction_t [  LANES-1:0]              fraction_x_s3;
  weight_t   [  LANES-1:0]              rest_x_s3;
  fraction_t                            fraction_y_s3;
  weight_t                              rest_y_s3;
  logic      [        1:0]              width_code_s3;
  logic      [        1:0]              height_code_s3;

  product_t  [  LANES-1:0][CORNERS-1:0] product_x_s4;
  fraction_t                            fraction_y_s4;
  weight_t                              rest_y_s4;
  logic      [        1:0]              width_code_s4;
  logic      [        1:0]              height_code_s4;

  gain_t     [  LANES-1:0]              top_s5;
  gain_t     [  LANES-1:0]              bottom_s5;
  fraction_t                            fraction_y_s5;
  weight_t                              rest_y_s5;
  logic      [        1:0]              height_code_s5;

  product_t  [  LANES-1:0]              product_top_s6;
  product_t  [  LANES-1:0]              product_bottom_s6;
  logic      [        1:0]              height_code_s6;

  logic      [        3:0]              column_first;
  logic      [        3:0]              column_second;
  fraction_t                            column_fraction;
  logic                                 column_inside;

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

  // TAKE
  always_ff @(posedge clk) begin
    if (in_valid) begin
      column_s1     <= in_column;
      row_first_s1  <= in_row_first;
      row_second_s1 <= in_row_second;
      fraction_y_s1 <= in_row_fraction;
    end
  end

  // COLUMN ZONES AND ROW READ
  // Lane 1 sits one column right of lane 0, whose offset from the zone centre is even, so
  // both lanes share the zone pair and lane 1 adds one to the weight inside the grid.
  da_tone_locate #(
      .POSITION_W(COL_W + 1)
  ) u_column (
      .position   ({1'b0, column_s1}),
      .zone_code  (zone_width_code),
      .zone_last  (zone_last_x),
      .zone_first (column_first),
      .zone_second(column_second),
      .fraction   (column_fraction)
  );

  assign column_inside = column_first != column_second;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      row_top_s2       <= active_gain[ZONES_X*row_first_s1+:ZONES_X];
      row_bottom_s2    <= active_gain[ZONES_X*row_second_s1+:ZONES_X];
      column_first_s2  <= column_first;
      column_second_s2 <= column_second;
      fraction_x_s2[0] <= column_fraction;
      fraction_x_s2[1] <= column_inside ? column_fraction + 1'b1 : '0;
      fraction_y_s2    <= fraction_y_s1;
      width_code_s2    <= zone_width_code;
      height_code_s2   <= zone_height_code;
    end
  end

  // CORNERS AND WEIGHTS
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      corner_s3[TOP_LEFT]     <= row_top_s2[column_first_s2];
      corner_s3[TOP_RIGHT]    <= row_top_s2[column_second_s2];
      corner_s3[BOTTOM_LEFT]  <= row_bottom_s2[column_first_s2];
      corner_s3[BOTTOM_RIGHT] <= row_bottom_s2[column_second_s2];
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        fraction_x_s3[lane] <= fraction_x_s2[lane];
        rest_x_s3[lane]     <= (weight_t'(32) << width_code_s2) - weight_t'(fraction_x_s2[lane]);
      end
      fraction_y_s3  <= fraction_y_s2;
      rest_y_s3      <= (weight_t'(32) << height_code_s2) - weight_t'(fraction_y_s2);
      width_code_s3  <= width_code_s2;
      height_code_s3 <= height_code_s2;
    end
  end

  // HORIZONTAL PRODUCTS
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        product_x_s4[lane][TOP_LEFT]     <= product_t'(corner_s3[TOP_LEFT]) * product_t'(rest_x_s3[lane]);
        product_x_s4[lane][TOP_RIGHT]    <= product_t'(corner_s3[TOP_RIGHT]) * product_t'(fraction_x_s3[lane]);
        product_x_s4[lane][BOTTOM_LEFT]  <= product_t'(corner_s3[BOTTOM_LEFT]) * product_t'(rest_x_s3[lane]);
        product_x_s4[lane][BOTTOM_RIGHT] <= product_t'(corner_s3[BOTTOM_RIGHT]) * product_t'(fraction_x_s3[lane]);
      end
      fraction_y_s4  <= fraction_y_s3;
      rest_y_s4      <= rest_y_s3;
      width_code_s4  <= width_code_s3;
      height_code_s4 <= height_code_s3;
    end
  end

  // HORIZONTAL SUMS
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        top_s5[lane] <= gain_t'((product_x_s4[lane][TOP_LEFT] + product_x_s4[lane][TOP_RIGHT]
            + (product_t'(16) << width_code_s4)) >> (5 + 32'(width_code_s4)));
        bottom_s5[lane] <= gain_t'((product_x_s4[lane][BOTTOM_LEFT]
            + product_x_s4[lane][BOTTOM_RIGHT] + (product_t'(16) << width_code_s4))
            >> (5 + 32'(width_code_s4)));
      end
      fraction_y_s5  <= fraction_y_s4;
      rest_y_s5      <= rest_y_s4;
      height_code_s5 <= height_code_s4;
    end
  end

  // VERTICAL PRODUCTS
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        product_top_s6[lane]    <= product_t'(top_s5[lane]) * product_t'(rest_y_s5);
        product_bottom_s6[lane] <= product_t'(bottom_s5[lane]) * product_t'(fraction_y_s5);
      end
      height_code_s6 <= height_code_s5;
    end
  end

  // VERTICAL SUMS
  // Every reader gets its own copy of the gain register, kept apart in synthesis, because
  // each one drives the partial products of a multiply.
  (* keep *)
  gain_t [LANES-1:0][COPIES-1:0] gain_q;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        for (int unsigned copy = 0; copy < COPIES; copy++) begin
          gain_q[lane][copy] <= gain_t'((product_top_s6[lane] + product_bottom_s6[lane]
              + (product_t'(16) << height_code_s6)) >> (5 + 32'(height_code_s6)));
        end
      end
    end
  end

  assign out_gain  = gain_q;

  assign out_valid = valid_q[STAGES-1];

endmodule
