// Two SEC-DED codewords bit-interleaved in one RAM word.
module da_ecc_pair_enc #(
    parameter int unsigned DATA_W = 12
) (
    input  logic [                        DATA_W-1:0] data_a,
    input  logic [                        DATA_W-1:0] data_b,
    output logic [2*da_pkg::secded_width(DATA_W)-1:0] word
);

  localparam int unsigned CODE_W = da_pkg::secded_width(DATA_W);

  logic [CODE_W-1:0] code_a;
  logic [CODE_W-1:0] code_b;

  da_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc_a (
      .data(data_a),
      .code(code_a)
  );

  da_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc_b (
      .data(data_b),
      .code(code_b)
  );

  always_comb begin
    for (int unsigned i = 0; i < CODE_W; i++) begin
      word[2*i]   = code_a[i];
      word[2*i+1] = code_b[i];
    end
  end

endmodule
