// Log-indexed piecewise-linear tone curve for one channel value.
module da_tone_curve
  import da_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          clear,
    input  logic                          in_valid,
    input  lin_t                          in_value,
    input  logic                          in_enable,
    input  table_bank_t                   in_bank,
    input  tone_lut_t   [TABLE_BANKS-1:0] regs_tone_lut,
    output logic                          out_valid,
    output logic        [     DISP_W-1:0] out_value
);

  localparam int unsigned OCTAVE_W = 4;
  localparam int unsigned STEP_W = 3;
  localparam int unsigned FRACTION_W = 8;
  localparam int unsigned SEGMENT_W = OCTAVE_W + STEP_W;
  localparam int unsigned WORD_W = STEP_W + FRACTION_W;  // bits below the leading one
  localparam int unsigned LOG_BASE = WORD_W;  // leading one of the first octave
  localparam int unsigned HALF_W = SEGMENT_W - 1;
  localparam int unsigned RISE_W = DISP_W + 1;
  localparam int unsigned PRODUCT_W = RISE_W + FRACTION_W;
  localparam int unsigned STAGES = 6;

  typedef logic [DISP_W-1:0] disp_t;
  typedef logic [OCTAVE_W-1:0] octave_t;
  typedef logic [SEGMENT_W-1:0] segment_t;
  typedef logic [FRACTION_W-1:0] fraction_t;
  typedef logic [HALF_W-1:0] half_t;
  typedef logic signed [RISE_W-1:0] rise_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  logic        [STAGES-1:0] valid_q;

  octave_t                  octave_s1;
  lin_t                     value_s1;
  disp_t                    bypass_s1;
  logic                     enable_s1;
  table_bank_t              bank_s1;
  segment_t                 segment_s2;
  fraction_t                fraction_s2;
  disp_t                    bypass_s2;
  logic                     enable_s2;
  table_bank_t              bank_s2;
  tone_lut_t                lut_s2;
  disp_t                    node0_s3;
  disp_t                    node1_s3;
  fraction_t                fraction_s3;
  disp_t                    bypass_s3;
  logic                     enable_s3;
  disp_t                    node0_s4;
  rise_t                    rise_s4;
  fraction_t                fraction_s4;
  disp_t                    bypass_s4;
  logic                     enable_s4;
  disp_t                    node0_s5;
  product_t                 product_s5;
  disp_t                    bypass_s5;
  logic                     enable_s5;

  octave_t                  octave;
  disp_t                    bypass;
  logic        [WORD_W-1:0] below_lead;
  half_t                    even_index;
  half_t                    odd_index;
  disp_t                    even_node;
  disp_t                    odd_node;
  logic                     segment_odd;
  logic                     segment_last;
  product_t                 step;
  disp_t                    interpolated;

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

  // OCTAVE AND BYPASS
  always_comb begin
    octave = '0;
    for (int unsigned bit_index = LOG_BASE; bit_index < LIN_W; bit_index++) begin
      if (in_value[bit_index]) octave = octave_t'(bit_index - LOG_BASE + 1);
    end
  end

  assign bypass = (|in_value[LIN_W-1:LIN_FRAC_W+DISP_W]) ? '1 : in_value[LIN_FRAC_W+:DISP_W];

  always_ff @(posedge clk) begin
    if (in_valid) begin
      octave_s1 <= octave;
      value_s1  <= in_value;
      bypass_s1 <= bypass;
      enable_s1 <= in_enable;
      bank_s1   <= in_bank;
    end
  end

  // SEGMENT AND FRACTION
  assign below_lead = (octave_s1 == '0) ? value_s1[WORD_W-1:0] : WORD_W'(value_s1 >> (octave_s1 - 1'b1));

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      segment_s2  <= {octave_s1, below_lead[FRACTION_W+:STEP_W]};
      fraction_s2 <= below_lead[FRACTION_W-1:0];
      bypass_s2   <= bypass_s1;
      enable_s2   <= enable_s1;
      bank_s2     <= bank_s1;
    end
  end

  // NODE LOOKUP
  // Nodes s and s + 1 always fall one in the even half and one in the odd
  // half of the table, so two 128-way reads serve both nodes. The bank is picked first, in
  // parallel with the index increment, so the four banks add no level to the index path.
  assign lut_s2       = regs_tone_lut[bank_s2];
  assign segment_odd  = segment_s2[0];
  assign segment_last = (segment_s2 == '1);
  assign odd_index    = segment_s2[SEGMENT_W-1:1];
  assign even_index   = (segment_odd && !segment_last) ? odd_index + 1'b1 : odd_index;
  assign even_node    = lut_s2[{even_index, 1'b0}];
  assign odd_node     = lut_s2[{odd_index, 1'b1}];

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      node0_s3    <= segment_odd ? odd_node : even_node;
      node1_s3    <= (segment_odd && !segment_last) ? even_node : odd_node;
      fraction_s3 <= fraction_s2;
      bypass_s3   <= bypass_s2;
      enable_s3   <= enable_s2;
    end
  end

  // SLOPE
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      node0_s4    <= node0_s3;
      rise_s4     <= rise_t'({1'b0, node1_s3}) - rise_t'({1'b0, node0_s3});
      fraction_s4 <= fraction_s3;
      bypass_s4   <= bypass_s3;
      enable_s4   <= enable_s3;
    end
  end

  // PRODUCT
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      node0_s5   <= node0_s4;
      product_s5 <= product_t'(rise_s4) * product_t'($signed({1'b0, fraction_s4}));
      bypass_s5  <= bypass_s4;
      enable_s5  <= enable_s4;
    end
  end

  // INTERPOLATION
  assign step = (product_s5 + product_t'(1 << (FRACTION_W - 1))) >>> FRACTION_W;
  assign interpolated = disp_t'(product_t'({1'b0, node0_s5}) + step);

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      out_value <= enable_s5 ? interpolated : bypass_s5;
    end
  end

  assign out_valid = valid_q[STAGES-1];

endmodule
