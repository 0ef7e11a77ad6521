// Reference-word decoder: sample with its head corrected, and the history count.
module da_ref_dec
  import da_pkg::*;
(
    input  ref_word_t                 word,
    output hdr_t                      sample,
    output logic         [HIST_W-1:0] history,
    output prot_status_t              status,
    output ecc_status_t               history_status
);

  da_prot_dec u_prot_dec (
      .word  (word[PROT_W-1:0]),
      .sample(sample),
      .status(status)
  );

  da_secded_dec #(
      .DATA_W(HIST_W)
  ) u_history_dec (
      .code  (word[REF_W-1:PROT_W]),
      .data  (history),
      .status(history_status)
  );

endmodule
