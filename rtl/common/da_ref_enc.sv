// Reference-word encoder for one sample and its history count.
module da_ref_enc
  import da_pkg::*;
(
    input  hdr_t                   sample,
    input  logic      [HIST_W-1:0] history,
    output ref_word_t              word
);

  prot_word_t                   prot_word;
  logic       [REF_CHECK_W-1:0] check;

  da_prot_enc u_prot_enc (
      .sample(sample),
      .word  (prot_word)
  );

  // CHECK ROWS
  // Rows 0 and 1 are the parity bits that the protected word already holds.
  always_comb begin
    check = '0;
    for (int unsigned row = 0; row < REF_CHECK_W; row++) begin
      for (int unsigned bit_index = 0; bit_index < MANTISSA_W; bit_index++) begin
        if (REF_MANTISSA_COLUMN[bit_index][row+2]) check[row] ^= sample.mantissa[bit_index];
      end
      for (int unsigned bit_index = 0; bit_index < HIST_W; bit_index++) begin
        if (REF_HISTORY_COLUMN[bit_index][row+2]) check[row] ^= history[bit_index];
      end
    end
  end

  assign word = {check, history, prot_word};

endmodule
