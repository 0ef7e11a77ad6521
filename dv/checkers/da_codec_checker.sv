// Flip properties of the storage codes, bound into the proof wrappers for simulation.

/* verilator lint_off DECLFILENAME */  // the codec checkers and their binds stay together

// SEC-DED CODEWORD ALONE
module da_secded_flip_checker #(
  parameter int unsigned DATA_W = 12
) (
  input logic                             clk,
  input logic                [DATA_W-1:0] data,
  input logic                [       1:0] flips,
  input logic                [DATA_W-1:0] decoded,
  input da_pkg::ecc_status_t              status,
  input logic                             code_clean,
  input logic                [DATA_W-1:0] code_data,
  input logic                [DATA_W-1:0] stored_data,
  input logic                [DATA_W-1:0] probe_decoded,
  input da_pkg::ecc_status_t              probe_status,
  input logic                [DATA_W-1:0] probe_expected,
  input logic                             probe_clean,
  input logic                             probe_single
);

  default clocking @(posedge clk);
  endclocking

  encode_layout :
  assert property (code_clean && code_data == data)
  else $error("da_secded %m: data %h does not encode to a valid codeword", data);

  no_flip :
  assert property (flips == 2'd0 |-> decoded == data && status == '0)
  else $error("da_secded %m: clean word %h decoded as %h status %b", data, decoded, status);

  single_corrected :
  assert property (flips == 2'd1 |-> decoded == data && status.corrected && !status.uncorrectable)
  else $error("da_secded %m: single flip of %h decoded as %h status %b", data, decoded, status);

  double_flagged :
  assert property (flips == 2'd2 |->
                   decoded == stored_data && !status.corrected && status.uncorrectable)
  else $error("da_secded %m: double flip of %h decoded as %h status %b", data, decoded, status);

  decode_rule :
  assert property (probe_decoded == probe_expected
                   && probe_status.corrected == probe_single
                   && probe_status.uncorrectable == (!probe_single && !probe_clean))
  else $error("da_secded %m: %h status %b, rule %h", probe_decoded, probe_status, probe_expected);

endmodule

// INTERLEAVED PAIR
module da_ecc_pair_flip_checker #(
  parameter int unsigned DATA_W = 12
) (
  input logic                             clk,
  input logic                [DATA_W-1:0] data_a,
  input logic                [DATA_W-1:0] data_b,
  input logic                [       1:0] flips,
  input logic                [DATA_W-1:0] decoded_a,
  input logic                [DATA_W-1:0] decoded_b,
  input da_pkg::ecc_status_t              status_a,
  input da_pkg::ecc_status_t              status_b,
  input logic                             code_clean_a,
  input logic                             code_clean_b,
  input logic                [DATA_W-1:0] code_data_a,
  input logic                [DATA_W-1:0] code_data_b,
  input logic                             hit_a,
  input logic                             hit_b
);

  default clocking @(posedge clk);
  endclocking

  encode_layout :
  assert property (code_clean_a && code_data_a == data_a && code_clean_b && code_data_b == data_b)
  else $error("da_ecc_pair %m: pair %h %h does not encode to two valid codewords", data_a, data_b);

  no_flip :
  assert property (flips == 2'd0 |->
                   decoded_a == data_a && decoded_b == data_b && status_a == '0 && status_b == '0)
  else $error("da_ecc_pair %m: %h %h decoded as %h %h", data_a, data_b, decoded_a, decoded_b);

  flip_corrected :
  assert property (flips != 2'd0 |->
                   decoded_a == data_a && decoded_b == data_b
                   && status_a.corrected == hit_a && !status_a.uncorrectable
                   && status_b.corrected == hit_b && !status_b.uncorrectable)
  else $error("da_ecc_pair %m: %h %h decoded as %h %h", data_a, data_b, decoded_a, decoded_b);

endmodule

// PROTECTED WORD
module da_prot_flip_checker
  import da_pkg::*;
(
  input logic                          clk,
  input hdr_t                          sample,
  input logic         [           1:0] flips,
  input hdr_t                          decoded,
  input prot_status_t                  status,
  input logic                          word_layout,
  input logic                          head_exact,
  input logic                          head_hit,
  input logic                          side_hit,
  input hdr_t                          probe_decoded,
  input prot_status_t                  probe_status,
  input logic         [           5:0] probe_head,
  input logic                          probe_head_clean,
  input logic                          probe_head_single,
  input logic         [MANTISSA_W-1:0] probe_mantissa,
  input logic                          probe_parity_fail
);

  default clocking @(posedge clk);
  endclocking

  encode_layout :
  assert property (word_layout)
  else $error("da_prot %m: sample %h is not stored by the word layout", sample);

  no_flip :
  assert property (flips == 2'd0 |-> decoded == sample && status == '0)
  else $error("da_prot %m: clean sample %h decoded as %h status %b", sample, decoded, status);

  single_head_corrected :
  assert property (flips == 2'd1 && head_hit |->
                   decoded == sample && status.corrected
                   && !status.head_fail && !status.mantissa_fail)
  else $error("da_prot %m: head flip of %h decoded as %h status %b", sample, decoded, status);

  single_side_flagged :
  assert property (flips == 2'd1 && side_hit |->
                   head_exact && !status.corrected && !status.head_fail && status.mantissa_fail)
  else $error("da_prot %m: mantissa flip of %h decoded as %h status %b", sample, decoded, status);

  adjacent_flagged :
  assert property (flips == 2'd2 |->
                   head_exact && !status.head_fail && status.mantissa_fail
                   && status.corrected == head_hit)
  else $error("da_prot %m: adjacent flip of %h decoded as %h status %b", sample, decoded, status);

  never_silent :
  assert property ((status.head_fail || head_exact)
                   && (status.mantissa_fail || decoded.mantissa == sample.mantissa))
  else $error("da_prot %m: sample %h changed to %h unflagged, status %b", sample, decoded, status);

  decode_rule :
  assert property ({probe_decoded.cls, probe_decoded.exponent} == probe_head
                   && probe_decoded.mantissa == probe_mantissa
                   && probe_status.corrected == probe_head_single
                   && probe_status.head_fail == (!probe_head_single && !probe_head_clean)
                   && probe_status.mantissa_fail == probe_parity_fail)
  else $error("da_prot %m: decoded %h status %b", probe_decoded, probe_status);

endmodule

// REFERENCE WORD
module da_ref_flip_checker
  import da_pkg::*;
(
  input logic                     clk,
  input hdr_t                     sample,
  input logic        [HIST_W-1:0] history,
  input logic        [       1:0] flips,
  input hdr_t                     decoded,
  input ref_status_t              status,
  input logic                     word_layout,
  input logic                     head_exact,
  input logic                     code_exact,
  input logic                     exact,
  input logic                     code_as_read,
  input logic        [       1:0] head_flips,
  input logic        [       1:0] code_flips,
  input logic                     probe_rule
);

  default clocking @(posedge clk);
  endclocking

  encode_layout :
  assert property (word_layout)
  else $error("da_ref %m: sample %h history %h is not stored by the word layout", sample, history);

  no_flip :
  assert property (flips == 2'd0 |-> exact && status == '0)
  else $error("da_ref %m: clean sample %h decoded as %h status %b", sample, decoded, status);

  single_corrected :
  assert property (flips == 2'd1 |->
                   exact && status.corrected && !status.broken && !status.flagged)
  else $error("da_ref %m: single flip of %h decoded as %h status %b", sample, decoded, status);

  double_split_corrected :
  assert property (head_flips == 2'd1 && code_flips == 2'd1 |->
                   exact && status.corrected && !status.broken && !status.flagged)
  else $error("da_ref %m: head and code flip of %h decoded as %h status %b", sample, decoded,
              status);

  double_head_broken :
  assert property (head_flips == 2'd2 |->
                   code_exact && !status.corrected && status.broken && !status.flagged)
  else $error("da_ref %m: double head flip of %h status %b", sample, status);

  double_code_flagged :
  assert property (code_flips == 2'd2 |->
                   head_exact && code_as_read && !status.corrected && !status.broken
                   && status.flagged)
  else $error("da_ref %m: double code flip of %h history %h status %b", sample, history, status);

  never_silent :
  assert property ((status.broken || head_exact) && (status.flagged || code_exact))
  else $error("da_ref %m: sample %h changed to %h unflagged, status %b", sample, decoded, status);

  decode_rule :
  assert property (probe_rule)
  else $error("da_ref %m: a stored word does not decode by the rule");

endmodule

bind secded_proof da_secded_flip_checker #(.DATA_W(DATA_W)) u_flip_checker (.*);
bind ecc_pair_proof da_ecc_pair_flip_checker #(.DATA_W(DATA_W)) u_flip_checker (.*);
bind prot_proof da_prot_flip_checker u_flip_checker (.*);
bind ref_proof da_ref_flip_checker u_flip_checker (.*);
