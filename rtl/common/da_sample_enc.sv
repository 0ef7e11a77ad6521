// Rounding of a u20.14 value to the nearest HDR sample.
module da_sample_enc
  import da_pkg::*;
  import da_sample_table_pkg::*;
(
    input logic clk,
    input logic advance,

    input wide_t     in_value,
    input px_class_e in_cls,

    output hdr_t out_sample
);

  localparam int unsigned CODE_W = EXPONENT_W + MANTISSA_W;
  localparam int unsigned LINEAR_SHIFT = 7;
  localparam int unsigned FLOAT_FIRST_LEAD = SLOT_LAST_LEAD + 1;  // hidden one of e = 1
  localparam int unsigned SEGMENT_VALUE_W = FLOAT_FIRST_LEAD;
  localparam int unsigned PRODUCT_W = OFFSET_W + RECIPROCAL_W;
  localparam int unsigned RECIPROCAL_PART_W = RECIPROCAL_W / 2;
  localparam int unsigned PARTIAL_W = OFFSET_W + RECIPROCAL_PART_W;
  localparam int unsigned SEGMENT_OFFSET_W = 5;
  localparam logic [CODE_W:0] CODE_LIMIT = (CODE_W + 1)'(1) << CODE_W;

  typedef enum logic [1:0] {
    KIND_LINEAR  = 2'd0,
    KIND_SEGMENT = 2'd1,
    KIND_FLOAT   = 2'd2
  } kind_e;

  typedef logic [CODE_W:0] code_t;  // one spare bit shows an overflow past the largest sample
  typedef logic [SEGMENT_W-1:0] segment_t;
  typedef logic [SEGMENT_VALUE_W-1:0] segment_value_t;
  typedef logic [BASE_W-1:0] base_t;
  typedef logic [RECIPROCAL_W-1:0] reciprocal_t;
  typedef logic [SHIFT_W-1:0] shift_t;
  typedef logic [OFFSET_W-1:0] offset_t;
  typedef logic [PRODUCT_W-1:0] product_t;
  typedef logic [PARTIAL_W-1:0] partial_t;

  lead_t                                 lead_e0;

  wide_t                                 value_e1;
  lead_t                                 lead_e1;
  kind_e                                 kind_e1;
  logic           [    SLOT_INDEX_W-1:0] slot_e1;

  segment_value_t                        value_e2;
  kind_e                                 kind_e2;
  lead_t                                 lead_e2;
  code_t                                 linear_code_e2;
  logic           [            WIDE_W:0] float_sum_e2;
  segment_t                              candidate_e2;
  segment_t                              next_e2;
  logic                                  next_taken_e2;
  segment_t                              segment_e2;

  segment_value_t                        value_e3;
  logic                                  direct_e3;
  code_t                                 direct_code_e3;
  segment_t                              segment_e3;
  base_t                                 biased_base_e3;
  base_t                                 up_point_e3;
  reciprocal_t                           reciprocal_e3;
  shift_t                                shift_e3;

  logic                                  direct_e4;
  code_t                                 direct_code_e4;
  segment_t                              segment_e4;
  offset_t                               biased_e4;
  logic                                  up_e4;
  reciprocal_t                           reciprocal_e4;
  shift_t                                shift_e4;

  logic                                  direct_e5;
  code_t                                 direct_code_e5;
  code_t                                 segment_code_e5;
  partial_t                              high_partial_e5;
  partial_t                              low_partial_e5;
  logic                                  up_e5;
  shift_t                                shift_e5;

  logic                                  direct_e6;
  code_t                                 direct_code_e6;
  code_t                                 segment_code_e6;
  product_t                              product_e6;
  logic                                  up_e6;
  shift_t                                shift_e6;

  logic           [SEGMENT_OFFSET_W-1:0] offset_e6;
  code_t                                 code_e6;
  hdr_t                                  sample_e7;

  px_class_e      [                 6:1] cls;

  // CLASS
  always_ff @(posedge clk) begin
    if (advance) begin
      cls <= {cls[5:1], in_cls};
    end
  end

  // LEADING ONE
  always_comb begin
    lead_e0 = '0;
    for (int unsigned bit_index = 1; bit_index < WIDE_W; bit_index++) begin
      if (in_value[bit_index]) lead_e0 = lead_t'(bit_index);
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      value_e1 <= in_value;
      lead_e1  <= lead_e0;
    end
  end

  // CANDIDATE SEGMENT
  // The five bits after the leading one pick a slot narrower than any segment,
  // so the value lies in the slot's first segment or the one after it.
  always_comb begin
    logic [SLOT_BITS-1:0] slot_bits;
    slot_bits = SLOT_BITS'(value_e1 >> (lead_e1 - lead_t'(SLOT_BITS)));
    slot_e1   = {3'(lead_e1 - lead_t'(SLOT_FIRST_LEAD)), slot_bits};
    if (32'(lead_e1) < SLOT_FIRST_LEAD) begin
      kind_e1 = KIND_LINEAR;
    end else if (32'(lead_e1) < FLOAT_FIRST_LEAD) begin
      kind_e1 = KIND_SEGMENT;
    end else begin
      kind_e1 = KIND_FLOAT;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      value_e2 <= segment_value_t'(value_e1);
      kind_e2 <= kind_e1;
      lead_e2 <= lead_e1;
      linear_code_e2 <= code_t'((value_e1 + (wide_t'(1) << (LINEAR_SHIFT - 1))) >> LINEAR_SHIFT);
      float_sum_e2   <= (WIDE_W + 1)'(value_e1) + ((WIDE_W + 1)'(1) << (lead_e1 - lead_t'(MANTISSA_W + 1)));
      candidate_e2 <= CANDIDATE[slot_e1];
    end
  end

  // SEGMENT AND ITS CONSTANTS
  assign next_e2 = (candidate_e2 == segment_t'(SEGMENTS - 1)) ? candidate_e2 : candidate_e2 + 1'b1;
  assign next_taken_e2 = {1'b0, value_e2} >= BASE[candidate_e2+1'b1];
  assign segment_e2 = next_taken_e2 ? next_e2 : candidate_e2;

  always_ff @(posedge clk) begin
    if (advance) begin
      value_e3       <= value_e2;
      segment_e3     <= segment_e2;
      biased_base_e3 <= next_taken_e2 ? BIASED_BASE[next_e2] : BIASED_BASE[candidate_e2];
      up_point_e3    <= next_taken_e2 ? UP_POINT[next_e2] : UP_POINT[candidate_e2];
      reciprocal_e3  <= next_taken_e2 ? RECIPROCAL[next_e2] : RECIPROCAL[candidate_e2];
      shift_e3       <= next_taken_e2 ? SHIFT[next_e2] : SHIFT[candidate_e2];
      direct_e3      <= kind_e2 != KIND_SEGMENT;
      if (kind_e2 == KIND_LINEAR) begin
        direct_code_e3 <= linear_code_e2;
      end else begin
        direct_code_e3 <= code_t'(float_sum_e2 >> (lead_e2 - lead_t'(MANTISSA_W)))
            + ((code_t'(lead_e2) - code_t'(FLOAT_FIRST_LEAD)) << MANTISSA_W);
      end
    end
  end

  // BIASED OFFSET AND UP COMPARE
  // The offset is taken from half a step below the segment base, so the
  // reciprocal product is already the rounded code offset. From the up point
  // on, the value rounds to the first code after the segment instead.
  always_ff @(posedge clk) begin
    if (advance) begin
      direct_e4      <= direct_e3;
      direct_code_e4 <= direct_code_e3;
      segment_e4     <= segment_e3;
      biased_e4      <= offset_t'(base_t'(value_e3) - biased_base_e3);
      up_e4          <= base_t'(value_e3) >= up_point_e3;
      reciprocal_e4  <= reciprocal_e3;
      shift_e4       <= shift_e3;
    end
  end

  // RECIPROCAL PARTIAL PRODUCTS
  // The 15 x 16 product missed 600 MHz in one stage. Each reciprocal byte is
  // multiplied here and the two halves are summed in the next stage.
  always_ff @(posedge clk) begin
    if (advance) begin
      direct_e5 <= direct_e4;
      direct_code_e5 <= direct_code_e4;
      segment_code_e5 <= code_t'(LINEAR_CODES) + (code_t'(segment_e4) << 4) + (code_t'(segment_e4) << 3);
      high_partial_e5 <= partial_t'(biased_e4) * partial_t'(reciprocal_e4[RECIPROCAL_W-1:RECIPROCAL_PART_W]);
      low_partial_e5 <= partial_t'(biased_e4) * partial_t'(reciprocal_e4[RECIPROCAL_PART_W-1:0]);
      up_e5 <= up_e4;
      shift_e5 <= shift_e4;
    end
  end

  // PRODUCT SUM
  always_ff @(posedge clk) begin
    if (advance) begin
      direct_e6 <= direct_e5;
      direct_code_e6 <= direct_code_e5;
      segment_code_e6 <= segment_code_e5;
      product_e6 <= (product_t'(high_partial_e5) << RECIPROCAL_PART_W) + product_t'(low_partial_e5);
      up_e6 <= up_e5;
      shift_e6 <= shift_e5;
    end
  end

  // CODE AND CLAMP
  assign offset_e6 = up_e6 ? SEGMENT_OFFSET_W'(SEGMENT_CODES) : SEGMENT_OFFSET_W'(product_e6 >> shift_e6);
  assign code_e6 = direct_e6 ? direct_code_e6 : segment_code_e6 + code_t'(offset_e6);

  always_ff @(posedge clk) begin
    if (advance) begin
      sample_e7.cls <= cls[6];
      {sample_e7.exponent, sample_e7.mantissa} <= (code_e6 >= CODE_LIMIT) ? '1 : code_e6[CODE_W-1:0];
    end
  end

  assign out_sample = sample_e7;

endmodule
