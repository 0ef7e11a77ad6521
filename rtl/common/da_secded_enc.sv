// SEC-DED encoder with the overall parity in bit 0.
module da_secded_enc #(
    parameter int unsigned DATA_W = 12
) (
    input  logic [                      DATA_W-1:0] data,
    output logic [da_pkg::secded_width(DATA_W)-1:0] code
);

  localparam int unsigned CHECKS = da_pkg::secded_checks(DATA_W);
  localparam int unsigned CODE_W = da_pkg::secded_width(DATA_W);

  localparam int unsigned POSITION_W = $clog2(CODE_W);

  typedef logic [DATA_W-1:0][POSITION_W-1:0] position_table_t;

  // Codeword positions of the data bits, skipping the powers of two. The
  // table is built once, so the loops below unroll only DATA_W times per
  // check bit, which keeps wide codes inside the readers' unroll limits.
  function automatic position_table_t data_positions();
    position_table_t positions;
    int unsigned seen;
    positions = '0;
    seen = 0;
    for (int unsigned candidate = 3; candidate < CODE_W; candidate++) begin
      if ((candidate & (candidate - 1)) != 0) begin
        positions[seen] = POSITION_W'(candidate);
        seen++;
      end
    end
    return positions;
  endfunction

  localparam position_table_t DATA_POSITION = data_positions();

  always_comb begin
    code = '0;

    // DATA BITS
    for (int unsigned i = 0; i < DATA_W; i++) begin
      code[DATA_POSITION[i]] = data[i];
    end

    // CHECK BITS
    for (int unsigned j = 0; j < CHECKS; j++) begin
      for (int unsigned i = 0; i < DATA_W; i++) begin
        if (DATA_POSITION[i][j]) code[1<<j] ^= data[i];
      end
    end

    // OVERALL PARITY
    code[0] = ^code[CODE_W-1:1];
  end

endmodule
