// Exact wide and linear values of an HDR sample.
module da_sample_dec
  import da_pkg::*;
  import da_sample_table_pkg::*;
(
    input logic clk,
    input logic advance,

    /* verilator lint_off UNUSEDSIGNAL */  // the class does not enter the value
    input hdr_t in_sample,
    /* verilator lint_on UNUSEDSIGNAL */

    output wide_t out_wide,
    output lin_t  out_lin
);

  localparam int unsigned OFFSET_BITS = 5;  // 0 .. 23 within a segment
  localparam int unsigned PRODUCT_W = OFFSET_BITS + STEP_W;
  localparam int unsigned LINEAR_SHIFT = 7;
  localparam int unsigned EXPONENT_SHIFT = 7;  // W of e = 1 is the significand times 2^8
  localparam int unsigned LOOKUP_W = MANTISSA_W - 3;
  localparam wide_t LIN_HALF = wide_t'(1) << (GUARD_W - 1);

  typedef logic [STEP_W-1:0] step_t;
  typedef logic [OFFSET_BITS-1:0] offset_t;
  typedef logic [PRODUCT_W-1:0] product_t;

  logic     [LOOKUP_W-1:0] lookup_d0;
  wide_t                   base_d0;
  step_t                   step_d0;
  offset_t                 offset_d0;

  wide_t                   base_d1;
  step_t                   step_d1;
  offset_t                 offset_d1;

  wide_t                   base_d2;
  wide_t                   base_half_d2;
  product_t                product_d2;

  wide_t                   wide_d3;
  lin_t                    lin_d3;

  // SEGMENT LOOKUP
  assign lookup_d0 = in_sample.mantissa[MANTISSA_W-1-:LOOKUP_W];

  always_comb begin
    step_d0   = '0;
    offset_d0 = '0;
    if (in_sample.exponent != '0) begin
      base_d0 = (wide_t'({1'b1, in_sample.mantissa}) << EXPONENT_SHIFT) << in_sample.exponent;
    end else if (in_sample.mantissa < MANTISSA_W'(LINEAR_CODES)) begin
      base_d0 = wide_t'(in_sample.mantissa) << LINEAR_SHIFT;
    end else begin
      base_d0   = wide_t'(DECODE_BASE[lookup_d0]);
      step_d0   = DECODE_STEP[lookup_d0];
      offset_d0 = {DECODE_THIRD[lookup_d0], in_sample.mantissa[2:0]};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      base_d1   <= base_d0;
      step_d1   <= step_d0;
      offset_d1 <= offset_d0;
    end
  end

  // OFFSET PRODUCT
  always_ff @(posedge clk) begin
    if (advance) begin
      base_d2      <= base_d1;
      base_half_d2 <= base_d1 + LIN_HALF;
      product_d2   <= product_t'(offset_d1) * product_t'(step_d1);
    end
  end

  // SUMS
  always_ff @(posedge clk) begin
    if (advance) begin
      wide_d3 <= base_d2 + wide_t'(product_d2);
      lin_d3  <= lin_t'((base_half_d2 + wide_t'(product_d2)) >> GUARD_W);
    end
  end

  assign out_wide = wide_d3;
  assign out_lin  = lin_d3;

endmodule
