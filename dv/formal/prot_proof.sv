// One protected word encoded, hit by a single or adjacent double flip, and decoded.
module prot_proof
  import da_pkg::*;
(
  input logic             clk,     // sampling clock of the bound checker
  input hdr_t             sample,
  input logic       [1:0] flips,   // number of adjacent flipped bits
  input logic       [4:0] first,   // lower flipped bit
  input prot_word_t       probe    // any stored word, for the decode rule
);

  localparam int unsigned HEAD_W = 6;
  localparam int unsigned HEAD_CODE_W = 11;
  localparam prot_word_t HEAD_BITS = 24'h15_5555;  // S[i] in word bit 2i
  localparam int unsigned ODD_PARITY_BIT = 22;
  localparam int unsigned EVEN_PARITY_BIT = 23;

  // ENCODE, FLIP, DECODE
  prot_word_t   word;
  prot_word_t   flip_mask;
  prot_word_t   stored;
  hdr_t         decoded;
  prot_status_t status;
  hdr_t         probe_decoded;
  prot_status_t probe_status;

  da_prot_enc u_enc (
    .sample(sample),
    .word  (word)
  );

  always_comb begin
    flip_mask = '0;
    if (flips != 2'd0) flip_mask[first] = 1'b1;
    if (flips == 2'd2) flip_mask[first+1'b1] = 1'b1;
  end

  assign stored = word ^ flip_mask;

  da_prot_dec u_dec (
    .word  (stored),
    .sample(decoded),
    .status(status)
  );

  da_prot_dec u_probe_dec (
    .word  (probe),
    .sample(probe_decoded),
    .status(probe_status)
  );

  // REFERENCE LAYOUT
  // Splits a word by the bit table of the protected word.
  function automatic logic [HEAD_CODE_W-1:0] head_code(input prot_word_t value);
    logic [HEAD_CODE_W-1:0] code;
    for (int unsigned i = 0; i < HEAD_CODE_W; i++) code[i] = value[2*i];
    return code;
  endfunction

  function automatic logic [MANTISSA_W-1:0] mantissa_bits(input prot_word_t value);
    logic [MANTISSA_W-1:0] mantissa;
    for (int unsigned i = 0; i < 6; i++) mantissa[2*i] = value[1+4*i];
    for (int unsigned i = 0; i < 5; i++) mantissa[2*i+1] = value[3+4*i];
    return mantissa;
  endfunction

  function automatic logic parity_fail(input prot_word_t value);
    logic [MANTISSA_W-1:0] mantissa;
    logic even;
    logic odd;
    mantissa = mantissa_bits(value);
    even = value[EVEN_PARITY_BIT];
    odd = value[ODD_PARITY_BIT];
    for (int unsigned i = 0; i < MANTISSA_W; i++) begin
      if (i % 2 == 0) even ^= mantissa[i];
      else odd ^= mantissa[i];
    end
    return even || odd;
  endfunction

  logic [    HEAD_W-1:0] word_head;
  logic                  word_head_clean;
  logic [    HEAD_W-1:0] probe_head;
  logic                  probe_head_clean;
  logic                  probe_head_single;
  logic [MANTISSA_W-1:0] probe_mantissa;
  logic                  probe_parity_fail;
  logic [MANTISSA_W-1:0] word_mantissa;
  logic                  word_parity_fail;
  logic                  word_layout;
  logic                  head_exact;
  logic                  head_hit;
  logic                  side_hit;

  /* verilator lint_off PINCONNECTEMPTY */  // each side needs only some fields
  secded_reference #(
    .DATA_W(HEAD_W),
    .CODE_W(HEAD_CODE_W)
  ) u_word_reference (
    .code          (head_code(word)),
    .data_read     (word_head),
    .data_corrected(),
    .clean         (word_head_clean),
    .single        ()
  );

  secded_reference #(
    .DATA_W(HEAD_W),
    .CODE_W(HEAD_CODE_W)
  ) u_probe_reference (
    .code          (head_code(probe)),
    .data_read     (),
    .data_corrected(probe_head),
    .clean         (probe_head_clean),
    .single        (probe_head_single)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign probe_mantissa = mantissa_bits(probe);
  assign probe_parity_fail = parity_fail(probe);
  assign word_mantissa = mantissa_bits(word);
  assign word_parity_fail = parity_fail(word);
  assign word_layout = word_head_clean && word_head == {sample.cls, sample.exponent}
                    && word_mantissa == sample.mantissa && !word_parity_fail;
  assign head_exact = decoded.cls == sample.cls && decoded.exponent == sample.exponent;
  assign head_hit = (flip_mask & HEAD_BITS) != '0;
  assign side_hit = (flip_mask & ~HEAD_BITS) != '0;

`ifdef FORMAL
  // FLIP MODEL
  always_comb begin
    assume (flips <= 2'd2);
    assume (32'(first) + 32'(flips == 2'd2) < PROT_W);
  end

  // PROPERTIES
  always_comb begin
    encode_layout : assert (word_layout);

    if (flips == 2'd0) begin
      no_flip : assert (decoded == sample && status == '0);
    end

    if (flips == 2'd1 && head_hit) begin
      single_head_corrected :
      assert (decoded == sample && status.corrected && !status.head_fail && !status.mantissa_fail);
    end

    if (flips == 2'd1 && side_hit) begin
      single_side_flagged :
      assert (head_exact && !status.corrected && !status.head_fail && status.mantissa_fail);
    end

    if (flips == 2'd2) begin
      adjacent_flagged :
      assert (head_exact && !status.head_fail && status.mantissa_fail
              && status.corrected == head_hit);
    end

    never_silent :
    assert ((status.head_fail || head_exact)
            && (status.mantissa_fail || decoded.mantissa == sample.mantissa));

    decode_rule :
    assert ({probe_decoded.cls, probe_decoded.exponent} == probe_head
            && probe_decoded.mantissa == probe_mantissa
            && probe_status.corrected == probe_head_single
            && probe_status.head_fail == (!probe_head_single && !probe_head_clean)
            && probe_status.mantissa_fail == probe_parity_fail);
  end
`endif

endmodule
