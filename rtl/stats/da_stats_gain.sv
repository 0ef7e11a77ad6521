// Zone gain pipeline, target times pixel count over the luminance sum.
module da_stats_gain
  import da_pkg::*;
  import da_stats_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_abort,

    input logic  [TARGET_W-1:0] frame_target,
    input gain_t                frame_gain_min,
    input gain_t                frame_gain_max,

    input logic                      issue_gain_valid,
    input zone_t                     issue_gain_zone,
    input logic                      issue_gain_in_grid,
    input logic                      issue_gain_last,     // zone 15 of the row
    input logic  [  STATS_SUM_W-1:0] issue_gain_ysum,
    input logic  [STATS_COUNT_W-1:0] issue_gain_pixels,

    output logic  gain_write_valid_g8,
    output zone_t gain_write_zone_g8,
    output logic  gain_write_in_grid_g8,
    output logic  gain_write_last_g8,
    output gain_t gain_write_gain_g8
);

  localparam int unsigned STAGES = 8;
  localparam int unsigned LEAD_W = $clog2(STATS_SUM_W);
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned PRODUCT_W = TARGET_W + COUNT_W;  // q
  localparam int unsigned HIGH_W = PRODUCT_W - COUNT_W;  // q above bit 16
  localparam int unsigned SUM_W = PRODUCT_W + RCP_W + 1;  // q * rcp and rounding
  localparam int unsigned RAW_GAIN_W = SUM_W - 7;
  localparam int unsigned FRACTION_W = 7;
  localparam logic [RCP_ENTRIES-1:0][RCP_W-1:0] RCP = reciprocal_table();

  typedef struct packed {
    zone_t zone;
    logic  in_grid;
    logic  last;
  } side_t;

  logic  [STAGES:1] valid_q;
  side_t [STAGES:1] side_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (ctrl_all_abort) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-1:1], issue_gain_valid};
    end
  end

  always_ff @(posedge clk) begin
    side_q[1] <= '{zone: issue_gain_zone, in_grid: issue_gain_in_grid, last: issue_gain_last};
    for (int unsigned stage = 2; stage <= STAGES; stage++) begin
      side_q[stage] <= side_q[stage-1];
    end
  end

  // STAGE 1: OPERANDS
  logic [  STATS_SUM_W-1:0] ysum_g1;
  logic [STATS_COUNT_W-1:0] pixels_g1;

  always_ff @(posedge clk) begin
    if (issue_gain_valid) begin
      ysum_g1   <= issue_gain_ysum;
      pixels_g1 <= issue_gain_pixels;
    end
  end

  // STAGE 2: LEADING ONE
  logic [STATS_SUM_W-1:0] ysum_g2;
  logic [LEAD_W-1:0] lead_g2;
  logic zero_g2;
  logic [COUNT_W-1:0] count_g2;
  logic [LEAD_W-1:0] lead_d;

  always_comb begin
    lead_d = '0;
    for (int unsigned position = 0; position < STATS_SUM_W; position++) begin
      if (ysum_g1[position]) lead_d = LEAD_W'(position);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      ysum_g2  <= ysum_g1;
      lead_g2  <= lead_d;
      zero_g2  <= ysum_g1 == '0;
      count_g2 <= (pixels_g1 > STATS_COUNT_W'(65535)) ? COUNT_W'(65535) : pixels_g1[COUNT_W-1:0];
    end
  end

  // STAGE 3: FRACTION AND TARGET PRODUCT
  logic [FRACTION_W-1:0] fraction_g3;
  logic [PRODUCT_W-1:0] product_g3;
  logic [LEAD_W-1:0] lead_g3;
  logic zero_g3;
  logic [FRACTION_W-1:0] fraction_d;

  // The seven bits below the leading one, zero filled when fewer exist
  assign fraction_d = FRACTION_W'({ysum_g2, FRACTION_W'(0)} >> lead_g2);

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      fraction_g3 <= fraction_d;
      product_g3 <= PRODUCT_W'(frame_target) * PRODUCT_W'(count_g2);
      lead_g3 <= lead_g2;
      zero_g3 <= zero_g2;
    end
  end

  // STAGE 4: RECIPROCAL
  logic [RCP_W-1:0] rcp_g4;
  logic [HIGH_W-1:0] product_high_g4;
  logic [COUNT_W-1:0] product_low_g4;
  logic [LEAD_W-1:0] lead_g4;
  logic zero_g4;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      rcp_g4 <= RCP[fraction_g3];
      product_high_g4 <= product_g3[PRODUCT_W-1:COUNT_W];
      product_low_g4 <= product_g3[COUNT_W-1:0];
      lead_g4 <= lead_g3;
      zero_g4 <= zero_g3;
    end
  end

  // STAGE 5: PARTIAL PRODUCTS
  logic [HIGH_W+RCP_W-1:0] partial_high_g5;
  logic [COUNT_W+RCP_W-1:0] partial_low_g5;
  logic [LEAD_W-1:0] lead_g5;
  logic zero_g5;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      partial_high_g5 <= (HIGH_W + RCP_W)'(product_high_g4) * (HIGH_W + RCP_W)'(rcp_g4);
      partial_low_g5 <= (COUNT_W + RCP_W)'(product_low_g4) * (COUNT_W + RCP_W)'(rcp_g4);
      lead_g5 <= lead_g4;
      zero_g5 <= zero_g4;
    end
  end

  // STAGE 6: SUM AND ROUNDING
  logic [SUM_W-1:0] sum_g6;
  logic [LEAD_W-1:0] lead_g6;
  logic zero_g6;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      sum_g6 <= SUM_W'({partial_high_g5, COUNT_W'(0)}) + SUM_W'(partial_low_g5) +
          (SUM_W'(1) << (32'(lead_g5) + 6));
      lead_g6 <= lead_g5;
      zero_g6 <= zero_g5;
    end
  end

  // STAGE 7: SCALE
  logic [RAW_GAIN_W-1:0] raw_g7;
  logic zero_g7;

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      raw_g7  <= RAW_GAIN_W'(sum_g6 >> (32'(lead_g6) + 7));
      zero_g7 <= zero_g6;
    end
  end

  // STAGE 8: LIMITS
  // The three comparisons run side by side. With gmin above gmax, min(max(raw, gmin), gmax) is
  // gmax whatever raw is, so that case joins the upper clamp.
  logic below_d;
  logic above_d;
  logic crossed_d;

  assign below_d   = raw_g7 < RAW_GAIN_W'(frame_gain_min);
  assign above_d   = raw_g7 > RAW_GAIN_W'(frame_gain_max);
  assign crossed_d = frame_gain_min > frame_gain_max;

  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      if (zero_g7 || above_d || crossed_d) begin
        gain_write_gain_g8 <= frame_gain_max;
      end else if (below_d) begin
        gain_write_gain_g8 <= frame_gain_min;
      end else begin
        gain_write_gain_g8 <= gain_t'(raw_g7);
      end
    end
  end

  assign gain_write_valid_g8 = valid_q[STAGES];
  assign gain_write_zone_g8 = side_q[STAGES].zone;
  assign gain_write_in_grid_g8 = side_q[STAGES].in_grid;
  assign gain_write_last_g8 = side_q[STAGES].last;

endmodule
