// Protected-word encoder for one HDR sample.
module da_prot_enc
  import da_pkg::*;
(
    input  hdr_t       sample,
    output prot_word_t word
);

  localparam int unsigned HEAD_W = EXPONENT_W + 2;
  localparam int unsigned HEAD_CODE_W = secded_width(HEAD_W);
  localparam int unsigned ODD_PARITY_BIT = 22;
  localparam int unsigned EVEN_PARITY_BIT = 23;
  localparam logic [MANTISSA_W-1:0] ODD_MASK = 11'b010_1010_1010;
  localparam logic [MANTISSA_W-1:0] EVEN_MASK = 11'b101_0101_0101;

  logic [HEAD_CODE_W-1:0] head_code;

  da_secded_enc #(
      .DATA_W(HEAD_W)
  ) u_head_enc (
      .data({sample.cls, sample.exponent}),
      .code(head_code)
  );

  always_comb begin
    word = '0;

    // HEAD ON EVEN BITS
    for (int unsigned i = 0; i < HEAD_CODE_W; i++) begin
      word[2*i] = head_code[i];
    end

    // MANTISSA ON ODD BITS, EVEN AND ODD POSITIONS ALTERNATING
    for (int unsigned i = 0; i < MANTISSA_W; i++) begin
      word[2*i+1] = sample.mantissa[i];
    end

    // PARITY
    word[ODD_PARITY_BIT]  = ^(sample.mantissa & ODD_MASK);
    word[EVEN_PARITY_BIT] = ^(sample.mantissa & EVEN_MASK);
  end

endmodule
