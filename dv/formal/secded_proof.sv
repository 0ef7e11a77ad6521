// One SEC-DED codeword encoded, hit by up to two flips anywhere, and decoded.
module secded_proof #(
  parameter int unsigned DATA_W = 12,
  parameter int unsigned CODE_W = 18
) (
  input logic                      clk,     // sampling clock of the bound checker
  input logic [        DATA_W-1:0] data,
  input logic [               1:0] flips,   // number of flipped bits
  input logic [$clog2(CODE_W)-1:0] first,
  input logic [$clog2(CODE_W)-1:0] second,
  input logic [        CODE_W-1:0] probe    // any stored word, for the decode rule
);

  if (CODE_W != da_pkg::secded_width(DATA_W)) begin : gen_bad_width
    $error("secded_proof: the encoder is not the (%0d,%0d) code", CODE_W, DATA_W);
  end

  // ENCODE, FLIP, DECODE
  logic                [CODE_W-1:0] code;
  logic                [CODE_W-1:0] flip_mask;
  logic                [CODE_W-1:0] stored;
  logic                [DATA_W-1:0] decoded;
  da_pkg::ecc_status_t              status;

  da_secded_enc #(
    .DATA_W(DATA_W)
  ) u_enc (
    .data(data),
    .code(code)
  );

  always_comb begin
    flip_mask = '0;
    if (flips != 2'd0) flip_mask[first] = 1'b1;
    if (flips == 2'd2) flip_mask[second] = 1'b1;
  end

  assign stored = code ^ flip_mask;

  da_secded_dec #(
    .DATA_W(DATA_W)
  ) u_dec (
    .code  (stored),
    .data  (decoded),
    .status(status)
  );

  // REFERENCE
  logic                [DATA_W-1:0] code_data;
  logic                [DATA_W-1:0] stored_data;
  logic                [DATA_W-1:0] probe_expected;
  logic                [DATA_W-1:0] probe_decoded;
  logic                             code_clean;
  logic                             probe_clean;
  logic                             probe_single;
  da_pkg::ecc_status_t              probe_status;

  /* verilator lint_off PINCONNECTEMPTY */  // only the fields each check needs
  secded_reference #(
    .DATA_W(DATA_W),
    .CODE_W(CODE_W)
  ) u_code_reference (
    .code          (code),
    .data_read     (code_data),
    .data_corrected(),
    .clean         (code_clean),
    .single        ()
  );

  secded_reference #(
    .DATA_W(DATA_W),
    .CODE_W(CODE_W)
  ) u_stored_reference (
    .code          (stored),
    .data_read     (stored_data),
    .data_corrected(),
    .clean         (),
    .single        ()
  );

  secded_reference #(
    .DATA_W(DATA_W),
    .CODE_W(CODE_W)
  ) u_probe_reference (
    .code          (probe),
    .data_read     (),
    .data_corrected(probe_expected),
    .clean         (probe_clean),
    .single        (probe_single)
  );

  da_secded_dec #(
    .DATA_W(DATA_W)
  ) u_probe_dec (
    .code  (probe),
    .data  (probe_decoded),
    .status(probe_status)
  );
  /* verilator lint_on PINCONNECTEMPTY */

`ifdef FORMAL
  // FLIP MODEL
  always_comb begin
    assume (flips <= 2'd2);
    assume (32'(first) < CODE_W);
    assume (32'(second) < CODE_W);
    assume (flips != 2'd2 || first != second);
  end

  // PROPERTIES
  always_comb begin
    encode_layout : assert (code_clean && code_data == data);

    if (flips == 2'd0) begin
      no_flip : assert (decoded == data && status == '0);
    end

    if (flips == 2'd1) begin
      single_corrected : assert (decoded == data && status.corrected && !status.uncorrectable);
    end

    if (flips == 2'd2) begin
      double_flagged : assert (decoded == stored_data && !status.corrected && status.uncorrectable);
    end

    decode_rule :
    assert (probe_decoded == probe_expected
            && probe_status.corrected == probe_single
            && probe_status.uncorrectable == (!probe_single && !probe_clean));
  end
`endif

endmodule
