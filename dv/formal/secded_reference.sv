// SEC-DED decode rule written from the code's definition, for the proofs.
module secded_reference #(
  parameter int unsigned DATA_W = 12,
  parameter int unsigned CODE_W = 18
) (
  input  logic [CODE_W-1:0] code,
  output logic [DATA_W-1:0] data_read,       // data positions as stored
  output logic [DATA_W-1:0] data_corrected,  // after the single-error repair
  output logic              clean,
  output logic              single
);

  localparam int unsigned POSITION_W = $clog2(CODE_W);

  typedef logic [POSITION_W-1:0] position_t;

  // CODE GEOMETRY
  function automatic int unsigned check_count();
    int unsigned checks;
    checks = 0;
    while ((1 << checks) < DATA_W + checks + 1) checks++;
    return checks;
  endfunction

  if (CODE_W != DATA_W + check_count() + 1) begin : gen_bad_width
    $error("secded_reference: (%0d,%0d) is not a SEC-DED code", CODE_W, DATA_W);
  end

  function automatic logic [DATA_W-1:0] extract(input logic [CODE_W-1:0] word);
    logic [DATA_W-1:0] bits;
    int unsigned next;
    bits = '0;
    next = 0;
    for (int unsigned position = 1; position < CODE_W; position++) begin
      if ((position & (position - 1)) != 0) begin
        bits[next] = word[position];
        next++;
      end
    end
    return bits;
  endfunction

  // SYNDROME AND PARITY
  position_t              syndrome;
  logic                   parity;
  logic      [CODE_W-1:0] repair;

  always_comb begin
    syndrome = '0;
    for (int unsigned position = 1; position < CODE_W; position++) begin
      if (code[position]) syndrome ^= position_t'(position);
    end
  end

  assign parity = ^code;
  assign clean  = !parity && syndrome == '0;
  assign single = parity && 32'(syndrome) < CODE_W;

  // REPAIR
  always_comb begin
    repair = '0;
    if (single) repair[syndrome] = 1'b1;
  end

  assign data_read = extract(code);
  assign data_corrected = extract(code ^ repair);

endmodule
