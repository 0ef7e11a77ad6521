// One reference word encoded, hit by up to two flips anywhere, and decoded.
module ref_proof
  import da_pkg::*;
(
    input logic                   clk,      // sampling clock of the bound checker
    input hdr_t                   sample,
    input logic      [HIST_W-1:0] history,
    input logic      [       1:0] flips,    // number of flipped bits
    input logic      [       4:0] first,    // flipped bit positions, distinct for two flips
    input logic      [       4:0] second,
    input ref_word_t              probe     // any stored word, for the decode rule
);

  localparam int unsigned HEAD_W = 6;
  localparam int unsigned HEAD_CODE_W = 11;
  localparam int unsigned CODE_DATA_W = 14;  // m[10:0] in bits 0 to 10, h[2:0] in 11 to 13
  localparam int unsigned CODE_ROWS = 7;  // E, O, then c[0] to c[4]
  localparam ref_word_t HEAD_BITS = 32'h0015_5555;  // S[i] in word bit 2i
  localparam int unsigned ODD_PARITY_BIT = 22;
  localparam int unsigned EVEN_PARITY_BIT = 23;
  localparam int unsigned HISTORY_LSB = 24;
  localparam int unsigned CHECK_LSB = 27;

  // Data bits of each check row, as marked in the table of the specification.
  localparam logic [CODE_ROWS-1:0][CODE_DATA_W-1:0] ROW_DATA = '{
      14'h19B0,  // c[4]: m4 m5 m7 m8 h0 h1
      14'h290E,  // c[3]: m1 m2 m3 m8 h0 h2
      14'h36C4,  // c[2]: m2 m6 m7 m9 m10 h1 h2
      14'h2269,  // c[1]: m0 m3 m5 m6 m9 h2
      14'h1C13,  // c[0]: m0 m1 m4 m10 h0 h1
      14'h02AA,  // O: odd mantissa bits
      14'h0555  // E: even mantissa bits
  };

  typedef logic [CODE_ROWS-1:0] syndrome_t;
  typedef logic [CODE_DATA_W-1:0] code_data_t;

  // ENCODE, FLIP, DECODE
  ref_word_t                word;
  ref_word_t                flip_mask;
  ref_word_t                stored;
  hdr_t                     decoded;
  logic        [HIST_W-1:0] decoded_history;
  ref_status_t              status;
  hdr_t                     probe_decoded;
  logic        [HIST_W-1:0] probe_history;
  ref_status_t              probe_status;

  da_ref_enc u_enc (
      .sample (sample),
      .history(history),
      .word   (word)
  );

  always_comb begin
    flip_mask = '0;
    if (flips != 2'd0) flip_mask[first] = 1'b1;
    if (flips == 2'd2) flip_mask[second] = 1'b1;
  end

  assign stored = word ^ flip_mask;

  da_ref_dec u_dec (
      .word   (stored),
      .sample (decoded),
      .history(decoded_history),
      .status (status)
  );

  da_ref_dec u_probe_dec (
      .word   (probe),
      .sample (probe_decoded),
      .history(probe_history),
      .status (probe_status)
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

  function automatic code_data_t code_data(input ref_word_t value);
    return {value[HISTORY_LSB+:HIST_W], mantissa_bits(value)};
  endfunction

  function automatic syndrome_t stored_checks(input ref_word_t value);
    return {value[CHECK_LSB+:REF_CHECK_W], value[ODD_PARITY_BIT], value[EVEN_PARITY_BIT]};
  endfunction

  // REFERENCE MANTISSA-AND-HISTORY CODE
  function automatic syndrome_t syndrome_of(input ref_word_t value);
    syndrome_t syndrome;
    syndrome = stored_checks(value);
    for (int unsigned row = 0; row < CODE_ROWS; row++) begin
      syndrome[row] ^= ^(code_data(value) & ROW_DATA[row]);
    end
    return syndrome;
  endfunction

  function automatic code_data_t code_repair(input syndrome_t syndrome);
    code_data_t repair;
    syndrome_t  column;
    for (int unsigned data_bit = 0; data_bit < CODE_DATA_W; data_bit++) begin
      for (int unsigned row = 0; row < CODE_ROWS; row++) column[row] = ROW_DATA[row][data_bit];
      repair[data_bit] = syndrome != '0 && syndrome == column;
    end
    return repair;
  endfunction

  function automatic logic check_bit_flip(input syndrome_t syndrome);
    int unsigned ones;
    ones = 0;
    for (int unsigned row = 0; row < CODE_ROWS; row++) ones += 32'(syndrome[row]);
    return ones == 1;
  endfunction

  logic       [HEAD_W-1:0] word_head;
  logic                    word_head_clean;
  code_data_t              word_code_data;
  syndrome_t               word_syndrome;
  logic       [HEAD_W-1:0] probe_head;
  logic                    probe_head_clean;
  logic                    probe_head_single;
  syndrome_t               probe_syndrome;
  code_data_t              probe_code_data;
  logic                    probe_code_single;
  logic                    word_layout;
  logic                    head_exact;
  logic                    code_exact;
  logic                    exact;
  logic                    code_as_read;
  logic       [       1:0] head_flips;
  logic       [       1:0] code_flips;
  logic                    probe_rule;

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
      .DATA_W(HEAD_W),
      .CODE_W(HEAD_CODE_W)
  ) u_probe_head_reference (
      .code          (head_code(probe)),
      .data_read     (),
      .data_corrected(probe_head),
      .clean         (probe_head_clean),
      .single        (probe_head_single)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign probe_syndrome = syndrome_of(probe);
  assign probe_code_data = code_data(probe) ^ code_repair(probe_syndrome);
  assign probe_code_single = (code_repair(probe_syndrome) != '0) || check_bit_flip(probe_syndrome);

  assign word_code_data = code_data(word);
  assign word_syndrome = syndrome_of(word);
  assign word_layout = word_head_clean && word_head == {sample.cls, sample.exponent}
      && word_code_data == {history, sample.mantissa} && word_syndrome == '0;

  // FLIPS BY CODE
  // Even bits 0 to 20 are the head, every other bit belongs to the
  // mantissa-and-history code.
  always_comb begin
    head_flips = '0;
    code_flips = '0;
    for (int unsigned position = 0; position < REF_W; position++) begin
      if (flip_mask[position]) begin
        if (HEAD_BITS[position]) head_flips += 2'd1;
        else code_flips += 2'd1;
      end
    end
  end

  assign head_exact = decoded.cls == sample.cls && decoded.exponent == sample.exponent;
  assign code_exact = decoded.mantissa == sample.mantissa && decoded_history == history;
  assign exact = head_exact && code_exact;
  assign code_as_read = {decoded_history, decoded.mantissa} == code_data(stored);

  assign probe_rule = {probe_decoded.cls, probe_decoded.exponent} == probe_head
      && {probe_history, probe_decoded.mantissa} == probe_code_data
      && probe_status.corrected == (probe_head_single || probe_code_single)
      && probe_status.broken == (!probe_head_single && !probe_head_clean)
      && probe_status.flagged == (probe_syndrome != '0 && !probe_code_single);

`ifdef FORMAL
  // FLIP MODEL
  always_comb begin
    assume (flips <= 2'd2);
    if (flips == 2'd2) assume (first != second);
  end

  // PROPERTIES
  always_comb begin
    encode_layout : assert (word_layout);

    if (flips == 2'd0) begin
      no_flip : assert (exact && status == '0);
    end

    if (flips == 2'd1) begin
      single_corrected : assert (exact && status.corrected && !status.broken && !status.flagged);
    end

    if (head_flips == 2'd1 && code_flips == 2'd1) begin
      double_split_corrected :
      assert (exact && status.corrected && !status.broken && !status.flagged);
    end

    if (head_flips == 2'd2) begin
      double_head_broken :
      assert (code_exact && !status.corrected && status.broken && !status.flagged);
    end

    if (code_flips == 2'd2) begin
      double_code_flagged :
      assert (head_exact && code_as_read && !status.corrected && !status.broken && status.flagged);
    end

    never_silent : assert ((status.broken || head_exact) && (status.flagged || code_exact));

    decode_rule : assert (probe_rule);
  end
`endif

endmodule
