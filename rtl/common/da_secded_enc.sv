// SEC-DED encoder with the overall parity in bit 0.
module da_secded_enc #(
  parameter int unsigned DATA_W = 12
) (
  input  logic [                      DATA_W-1:0] data,
  output logic [da_pkg::secded_width(DATA_W)-1:0] code
);

  localparam int unsigned CHECKS = da_pkg::secded_checks(DATA_W);
  localparam int unsigned CODE_W = da_pkg::secded_width(DATA_W);

  // Codeword position of data bit `index`, skipping the powers of two.
  function automatic int unsigned data_position(input int unsigned index);
    int unsigned position;
    int unsigned seen;
    position = 0;
    seen = 0;
    for (int unsigned candidate = 3; candidate < CODE_W; candidate++) begin
      if ((candidate & (candidate - 1)) != 0) begin
        if (seen == index) position = candidate;
        seen++;
      end
    end
    return position;
  endfunction

  always_comb begin
    code = '0;

    // DATA BITS
    for (int unsigned i = 0; i < DATA_W; i++) begin
      code[data_position(i)] = data[i];
    end

    // CHECK BITS
    for (int unsigned j = 0; j < CHECKS; j++) begin
      for (int unsigned i = 0; i < DATA_W; i++) begin
        if (((data_position(i) >> j) & 1) != 0) code[1<<j] ^= data[i];
      end
    end

    // OVERALL PARITY
    code[0] = ^code[CODE_W-1:1];
  end

endmodule
