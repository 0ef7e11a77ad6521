// Local gain applied to one channel value, rounded and clipped to 26 bits.
module da_tone_apply
  import da_pkg::*;
(
    input  logic  clk,
    input  logic  in_valid,
    input  lin_t  in_value,
    input  gain_t in_gain,
    input  logic  mid_valid,  // in_valid one cycle later
    output lin_t  out_value
);

  localparam int unsigned HALF_W = LIN_W / 2;
  localparam int unsigned PARTIAL_W = HALF_W + GAIN_W;
  localparam int unsigned GAIN_FRAC_W = 8;
  localparam int unsigned SUM_W = LIN_W + GAIN_W;
  localparam int unsigned SCALED_W = SUM_W - GAIN_FRAC_W;

  typedef logic [PARTIAL_W-1:0] partial_t;
  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [SCALED_W-1:0] scaled_t;

  partial_t partial_high_s1;
  partial_t partial_low_s1;
  sum_t     sum;
  scaled_t  scaled;

  // PARTIAL PRODUCTS
  always_ff @(posedge clk) begin
    if (in_valid) begin
      partial_high_s1 <= partial_t'(in_value[LIN_W-1:HALF_W]) * partial_t'(in_gain);
      partial_low_s1  <= partial_t'(in_value[HALF_W-1:0]) * partial_t'(in_gain);
    end
  end

  // SUM, ROUND AND CLIP
  assign sum    = (sum_t'(partial_high_s1) << HALF_W) + sum_t'(partial_low_s1)
                + sum_t'(1 << (GAIN_FRAC_W - 1));
  assign scaled = scaled_t'(sum >> GAIN_FRAC_W);

  always_ff @(posedge clk) begin
    if (mid_valid) begin
      out_value <= (|scaled[SCALED_W-1:LIN_W]) ? '1 : scaled[LIN_W-1:0];
    end
  end

endmodule
