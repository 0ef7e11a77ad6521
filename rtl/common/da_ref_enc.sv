// Reference-word encoder for one sample and its history count.
module da_ref_enc
  import da_pkg::*;
(
    input  hdr_t                   sample,
    input  logic      [HIST_W-1:0] history,
    output ref_word_t              word
);

  prot_word_t                   prot_word;
  logic       [HIST_CODE_W-1:0] history_code;

  da_prot_enc u_prot_enc (
      .sample(sample),
      .word  (prot_word)
  );

  da_secded_enc #(
      .DATA_W(HIST_W)
  ) u_history_enc (
      .data(history),
      .code(history_code)
  );

  assign word = {history_code, prot_word};

endmodule
