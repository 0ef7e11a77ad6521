// Two interleaved SEC-DED codewords encoded, hit by a single or adjacent double flip, and decoded.
module ecc_pair_proof #(
  parameter int unsigned DATA_W = 12,
  parameter int unsigned CODE_W = 18
) (
  input logic                        clk,     // sampling clock of the bound checker
  input logic [          DATA_W-1:0] data_a,
  input logic [          DATA_W-1:0] data_b,
  input logic [                 1:0] flips,   // number of adjacent flipped bits
  input logic [$clog2(2*CODE_W)-1:0] first    // lower flipped bit
);

  localparam int unsigned WORD_W = 2 * CODE_W;

  if (CODE_W != da_pkg::secded_width(DATA_W)) begin : gen_bad_width
    $error("ecc_pair_proof: the encoder is not the (%0d,%0d) code", CODE_W, DATA_W);
  end

  // ENCODE, FLIP, DECODE
  logic                [WORD_W-1:0] word;
  logic                [WORD_W-1:0] flip_mask;
  logic                [WORD_W-1:0] stored;
  logic                [DATA_W-1:0] decoded_a;
  logic                [DATA_W-1:0] decoded_b;
  da_pkg::ecc_status_t              status_a;
  da_pkg::ecc_status_t              status_b;

  da_ecc_pair_enc #(
    .DATA_W(DATA_W)
  ) u_enc (
    .data_a(data_a),
    .data_b(data_b),
    .word  (word)
  );

  always_comb begin
    flip_mask = '0;
    if (flips != 2'd0) flip_mask[first] = 1'b1;
    if (flips == 2'd2) flip_mask[first+1'b1] = 1'b1;
  end

  assign stored = word ^ flip_mask;

  da_ecc_pair_dec #(
    .DATA_W(DATA_W)
  ) u_dec (
    .word    (stored),
    .data_a  (decoded_a),
    .data_b  (decoded_b),
    .status_a(status_a),
    .status_b(status_b)
  );

  // REFERENCE
  logic [CODE_W-1:0] code_a;
  logic [CODE_W-1:0] code_b;
  logic [DATA_W-1:0] code_data_a;
  logic [DATA_W-1:0] code_data_b;
  logic              code_clean_a;
  logic              code_clean_b;
  logic              hit_a;
  logic              hit_b;

  always_comb begin
    hit_a = 1'b0;
    hit_b = 1'b0;
    for (int unsigned i = 0; i < CODE_W; i++) begin
      code_a[i] = word[2*i];
      code_b[i] = word[2*i+1];
      hit_a |= flip_mask[2*i];
      hit_b |= flip_mask[2*i+1];
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */  // the encoder side needs no repair
  secded_reference #(
    .DATA_W(DATA_W),
    .CODE_W(CODE_W)
  ) u_reference_a (
    .code          (code_a),
    .data_read     (code_data_a),
    .data_corrected(),
    .clean         (code_clean_a),
    .single        ()
  );

  secded_reference #(
    .DATA_W(DATA_W),
    .CODE_W(CODE_W)
  ) u_reference_b (
    .code          (code_b),
    .data_read     (code_data_b),
    .data_corrected(),
    .clean         (code_clean_b),
    .single        ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

`ifdef FORMAL
  // FLIP MODEL
  always_comb begin
    assume (flips <= 2'd2);
    assume (32'(first) + 32'(flips == 2'd2) < WORD_W);
  end

  // PROPERTIES
  always_comb begin
    encode_layout :
    assert (code_clean_a && code_data_a == data_a && code_clean_b && code_data_b == data_b);

    if (flips == 2'd0) begin
      no_flip :
      assert (decoded_a == data_a && decoded_b == data_b && status_a == '0 && status_b == '0);
    end

    if (flips != 2'd0) begin
      flip_corrected :
      assert (decoded_a == data_a && decoded_b == data_b
              && status_a.corrected == hit_a && !status_a.uncorrectable
              && status_b.corrected == hit_b && !status_b.uncorrectable);
    end
  end
`endif

endmodule
