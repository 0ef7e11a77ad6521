// Protected-word decoder for one HDR sample.
module da_prot_dec
  import da_pkg::*;
(
    input  prot_word_t   word,
    output hdr_t         sample,
    output prot_status_t status
);

  localparam int unsigned HEAD_W = EXPONENT_W + 2;
  localparam int unsigned HEAD_CODE_W = secded_width(HEAD_W);
  localparam int unsigned ODD_PARITY_BIT = 22;
  localparam int unsigned EVEN_PARITY_BIT = 23;
  localparam logic [MANTISSA_W-1:0] ODD_MASK = 11'b010_1010_1010;
  localparam logic [MANTISSA_W-1:0] EVEN_MASK = 11'b101_0101_0101;

  logic        [HEAD_CODE_W-1:0] head_code;
  logic        [     HEAD_W-1:0] head;
  ecc_status_t                   head_status;
  logic        [ MANTISSA_W-1:0] mantissa;

  always_comb begin
    for (int unsigned i = 0; i < HEAD_CODE_W; i++) begin
      head_code[i] = word[2*i];
    end
    for (int unsigned i = 0; i < MANTISSA_W; i++) begin
      mantissa[i] = word[2*i+1];
    end
  end

  da_secded_dec #(
      .DATA_W(HEAD_W)
  ) u_head_dec (
      .code  (head_code),
      .data  (head),
      .status(head_status)
  );

  assign sample.cls = px_class_e'(head[HEAD_W-1-:2]);
  assign sample.exponent = head[EXPONENT_W-1:0];
  assign sample.mantissa = mantissa;

  assign status.corrected = head_status.corrected;
  assign status.head_fail = head_status.uncorrectable;
  assign status.mantissa_fail = (^(mantissa & ODD_MASK) ^ word[ODD_PARITY_BIT])
                              || (^(mantissa & EVEN_MASK) ^ word[EVEN_PARITY_BIT]);

endmodule
