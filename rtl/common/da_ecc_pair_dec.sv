// Decoder for two bit-interleaved SEC-DED codewords.
module da_ecc_pair_dec #(
    parameter int unsigned DATA_W = 12
) (
    input  logic                [2*da_pkg::secded_width(DATA_W)-1:0] word,
    output logic                [                        DATA_W-1:0] data_a,
    output logic                [                        DATA_W-1:0] data_b,
    output da_pkg::ecc_status_t                                      status_a,
    output da_pkg::ecc_status_t                                      status_b
);

  localparam int unsigned CODE_W = da_pkg::secded_width(DATA_W);

  logic [CODE_W-1:0] code_a;
  logic [CODE_W-1:0] code_b;

  always_comb begin
    for (int unsigned i = 0; i < CODE_W; i++) begin
      code_a[i] = word[2*i];
      code_b[i] = word[2*i+1];
    end
  end

  da_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec_a (
      .code  (code_a),
      .data  (data_a),
      .status(status_a)
  );

  da_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec_b (
      .code  (code_b),
      .data  (data_b),
      .status(status_b)
  );

endmodule
