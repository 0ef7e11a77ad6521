// One reference word encoded, hit by a single or adjacent double flip, and decoded.
module ref_proof
  import da_pkg::*;
(
    input logic                   clk,      // sampling clock of the bound checker
    input hdr_t                   sample,
    input logic      [HIST_W-1:0] history,
    input logic      [       1:0] flips,    // number of adjacent flipped bits
    input logic      [       4:0] first,    // lower flipped bit
    input ref_word_t              probe     // any stored word, for the decode rule
);

  localparam int unsigned HEAD_W = 6;
  localparam int unsigned HEAD_CODE_W = 11;
  localparam ref_word_t HEAD_BITS = 32'h0015_5555;  // S[i] in word bit 2i
  localparam ref_word_t SIDE_BITS = 32'h00ea_aaaa;  // mantissa and its parity bits
  localparam ref_word_t HISTORY_BITS = 32'hff00_0000;  // (8,4) code bit i in word bit 24 + i
  localparam int unsigned ODD_PARITY_BIT = 22;
  localparam int unsigned EVEN_PARITY_BIT = 23;

  // ENCODE, FLIP, DECODE
  ref_word_t                 word;
  ref_word_t                 flip_mask;
  ref_word_t                 stored;
  hdr_t                      decoded;
  logic         [HIST_W-1:0] decoded_history;
  prot_status_t              status;
  ecc_status_t               history_status;
  hdr_t                      probe_decoded;
  logic         [HIST_W-1:0] probe_history;
  prot_status_t              probe_status;
  ecc_status_t               probe_history_status;

  da_ref_enc u_enc (
      .sample (sample),
      .history(history),
      .word   (word)
  );

  always_comb begin
    flip_mask = '0;
    if (flips != 2'd0) flip_mask[first] = 1'b1;
    if (flips == 2'd2) flip_mask[first+1'b1] = 1'b1;
  end

  assign stored = word ^ flip_mask;

  da_ref_dec u_dec (
      .word          (stored),
      .sample        (decoded),
      .history       (decoded_history),
      .status        (status),
      .history_status(history_status)
  );

  da_ref_dec u_probe_dec (
      .word          (probe),
      .sample        (probe_decoded),
      .history       (probe_history),
      .status        (probe_status),
      .history_status(probe_history_status)
  );

  // REFERENCE LAYOUT
  // Splits a word by the bit tables of the protected and reference words.
  function automatic logic [HEAD_CODE_W-1:0] head_code(input ref_word_t value);
    logic [HEAD_CODE_W-1:0] code;
    for (int unsigned i = 0; i < HEAD_CODE_W; i++) code[i] = value[2*i];
    return code;
  endfunction

  function automatic logic [MANTISSA_W-1:0] mantissa_bits(input ref_word_t value);
    logic [MANTISSA_W-1:0] mantissa;
    for (int unsigned i = 0; i < 6; i++) mantissa[2*i] = value[1+4*i];
    for (int unsigned i = 0; i < 5; i++) mantissa[2*i+1] = value[3+4*i];
    return mantissa;
  endfunction

  function automatic logic parity_fail(input ref_word_t value);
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

  logic [HEAD_W-1:0] word_head;
  logic              word_head_clean;
  logic [HIST_W-1:0] word_history;
  logic              word_history_clean;
  logic [HEAD_W-1:0] probe_head;
  logic              probe_head_clean;
  logic              probe_head_single;
  logic [HIST_W-1:0] probe_history_rule;
  logic              probe_history_clean;
  logic              probe_history_single;
  logic              word_layout;
  logic              head_exact;
  logic              history_exact;
  logic              head_hit;
  logic              side_hit;
  logic              history_hit;
  logic              probe_rule;

  /* verilator lint_off PINCONNECTEMPTY */  // each side needs only some fields
  secded_reference #(
      .DATA_W(HEAD_W),
      .CODE_W(HEAD_CODE_W)
  ) u_word_head_reference (
      .code          (head_code(word)),
      .data_read     (word_head),
      .data_corrected(),
      .clean         (word_head_clean),
      .single        ()
  );

  secded_reference #(
      .DATA_W(HIST_W),
      .CODE_W(HIST_CODE_W)
  ) u_word_history_reference (
      .code          (word[REF_W-1:PROT_W]),
      .data_read     (word_history),
      .data_corrected(),
      .clean         (word_history_clean),
      .single        ()
  );

  secded_reference #(
      .DATA_W(HEAD_W),
      .CODE_W(HEAD_CODE_W)
  ) u_probe_head_reference (
      .code          (head_code(probe)),
      .data_read     (),
      .data_corrected(probe_head),
      .clean         (probe_head_clean),
      .single        (probe_head_single)
  );

  secded_reference #(
      .DATA_W(HIST_W),
      .CODE_W(HIST_CODE_W)
  ) u_probe_history_reference (
      .code          (probe[REF_W-1:PROT_W]),
      .data_read     (),
      .data_corrected(probe_history_rule),
      .clean         (probe_history_clean),
      .single        (probe_history_single)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign word_layout = word_head_clean && word_head == {sample.cls, sample.exponent}
                    && mantissa_bits(
      word
  ) == sample.mantissa && !parity_fail(
      word
  ) && word_history_clean && word_history == history;
  assign head_exact = decoded.cls == sample.cls && decoded.exponent == sample.exponent;
  assign history_exact = decoded_history == history;
  assign head_hit = (flip_mask & HEAD_BITS) != '0;
  assign side_hit = (flip_mask & SIDE_BITS) != '0;
  assign history_hit = (flip_mask & HISTORY_BITS) != '0;
  assign probe_rule = {probe_decoded.cls, probe_decoded.exponent} == probe_head
                   && probe_decoded.mantissa == mantissa_bits(
      probe
  ) && probe_status.corrected == probe_head_single && probe_status.head_fail ==
      (!probe_head_single && !probe_head_clean) && probe_status.mantissa_fail == parity_fail(
      probe
  ) && probe_history == probe_history_rule && probe_history_status.corrected == probe_history_single
      && probe_history_status.uncorrectable == (!probe_history_single && !probe_history_clean);

`ifdef FORMAL
  // FLIP MODEL
  always_comb begin
    assume (flips <= 2'd2);
    assume (32'(first) + 32'(flips == 2'd2) < REF_W);
  end

  // PROPERTIES
  always_comb begin
    encode_layout : assert (word_layout);

    if (flips == 2'd0) begin
      no_flip : assert (decoded == sample && history_exact && status == '0 && history_status == '0);
    end

    if (flips == 2'd1 && head_hit) begin
      single_head_corrected :
      assert (decoded == sample && history_exact && status.corrected && !status.head_fail
              && !status.mantissa_fail && history_status == '0);
    end

    if (flips == 2'd1 && side_hit) begin
      single_side_flagged :
      assert (head_exact && history_exact && !status.corrected && !status.head_fail
              && status.mantissa_fail && history_status == '0);
    end

    if (flips == 2'd1 && history_hit) begin
      single_history_corrected :
      assert (decoded == sample && history_exact && status == '0
              && history_status.corrected && !history_status.uncorrectable);
    end

    if (flips == 2'd2 && !history_hit) begin
      adjacent_sample_flagged :
      assert (head_exact && history_exact && !status.head_fail && status.mantissa_fail
              && status.corrected == head_hit && history_status == '0);
    end

    if (flips == 2'd2 && side_hit && history_hit) begin
      adjacent_straddle_flagged :
      assert (head_exact && history_exact && !status.corrected && !status.head_fail
              && status.mantissa_fail && history_status.corrected
              && !history_status.uncorrectable);
    end

    if (flips == 2'd2 && !side_hit) begin
      adjacent_history_broken :
      assert (decoded == sample && status == '0 && !history_status.corrected
              && history_status.uncorrectable);
    end

    never_silent :
    assert ((status.head_fail || head_exact)
            && (status.mantissa_fail || decoded.mantissa == sample.mantissa)
            && (history_status.uncorrectable || history_exact));

    decode_rule : assert (probe_rule);
  end
`endif

endmodule
