// SEC-DED decoder that corrects one error and flags two.
module da_secded_dec #(
    parameter int unsigned DATA_W = 12
) (
    input  logic                [da_pkg::secded_width(DATA_W)-1:0] code,
    output logic                [                      DATA_W-1:0] data,
    output da_pkg::ecc_status_t                                    status
);

  localparam int unsigned CHECKS = da_pkg::secded_checks(DATA_W);
  localparam int unsigned CODE_W = da_pkg::secded_width(DATA_W);

  typedef logic [CHECKS-1:0] syndrome_t;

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

  syndrome_t syndrome;
  logic      parity;
  logic      single;

  // SYNDROME
  always_comb begin
    syndrome = '0;
    for (int unsigned position = 1; position < CODE_W; position++) begin
      if (code[position]) syndrome ^= syndrome_t'(position);
    end
  end

  assign parity = ^code;
  assign single = parity && (32'(syndrome) < CODE_W);

  // CORRECTION
  always_comb begin
    for (int unsigned i = 0; i < DATA_W; i++) begin
      data[i] = code[data_position(i)] ^ (single && (32'(syndrome) == data_position(i)));
    end
  end

  assign status.corrected     = single;
  assign status.uncorrectable = !single && (parity || (syndrome != '0));

endmodule
