// Reference-word decoder: sample and history with head, mantissa and history corrected.
module da_ref_dec
  import da_pkg::*;
(
    input  ref_word_t                word,
    output hdr_t                     sample,
    output logic        [HIST_W-1:0] history,
    output ref_status_t              status
);

  localparam int unsigned HISTORY_LSB = PROT_W;
  localparam int unsigned CHECK_LSB = PROT_W + HIST_W;
  localparam int unsigned ODD_PARITY_BIT = 22;
  localparam int unsigned EVEN_PARITY_BIT = 23;

  hdr_t                          head_sample;
  /* verilator lint_off UNUSEDSIGNAL */  // mantissa parity is part of the syndrome
  prot_status_t                  head_status;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [    HIST_W-1:0] history_read;
  ref_column_t                   syndrome;
  logic         [MANTISSA_W-1:0] mantissa_hit;
  logic         [    HIST_W-1:0] history_hit;
  ref_column_t                   check_hit;
  logic                          code_error;
  logic                          code_corrected;

  da_prot_dec u_prot_dec (
      .word  (word[PROT_W-1:0]),
      .sample(head_sample),
      .status(head_status)
  );

  assign history_read = word[HISTORY_LSB+:HIST_W];

  // SYNDROME
  always_comb begin
    syndrome = '0;
    syndrome[0] = word[EVEN_PARITY_BIT];
    syndrome[1] = word[ODD_PARITY_BIT];
    syndrome[REF_ROWS_W-1:2] = word[CHECK_LSB+:REF_CHECK_W];
    for (int unsigned bit_index = 0; bit_index < MANTISSA_W; bit_index++) begin
      if (head_sample.mantissa[bit_index]) syndrome ^= REF_MANTISSA_COLUMN[bit_index];
    end
    for (int unsigned bit_index = 0; bit_index < HIST_W; bit_index++) begin
      if (history_read[bit_index]) syndrome ^= REF_HISTORY_COLUMN[bit_index];
    end
  end

  // CORRECTION
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < MANTISSA_W; bit_index++) begin
      mantissa_hit[bit_index] = syndrome == REF_MANTISSA_COLUMN[bit_index];
    end
    for (int unsigned bit_index = 0; bit_index < HIST_W; bit_index++) begin
      history_hit[bit_index] = syndrome == REF_HISTORY_COLUMN[bit_index];
    end
    // A syndrome of one bit is a flipped check bit, so the data stands as read.
    for (int unsigned row = 0; row < REF_ROWS_W; row++) begin
      check_hit[row] = syndrome == ref_column_t'(1 << row);
    end
  end

  assign code_error = syndrome != '0;
  assign code_corrected = (|check_hit) || (|mantissa_hit) || (|history_hit);

  assign sample.cls = head_sample.cls;
  assign sample.exponent = head_sample.exponent;
  assign sample.mantissa = head_sample.mantissa ^ mantissa_hit;
  assign history = history_read ^ history_hit;

  assign status.corrected = head_status.corrected || (code_error && code_corrected);
  assign status.broken = head_status.head_fail;
  assign status.flagged = code_error && !code_corrected;

endmodule
