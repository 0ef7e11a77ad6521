// Line store with the row phase of the rows above counted forward, against the original.
module harness (
  input logic         clk,
  input logic         rst_n,
  input logic         clear,
  input logic         in_valid,
  input logic [ 33:0] in_px,
  input logic         in_side,
  input logic         in_sof,
  input logic         in_eol,
  input logic         in_store,
  input logic [ 32:0] in_frame
);

  // BOTH COPIES
  // Only the stage 1 register of the wide-concealment flags reads the changed line, and the rest
  // of both copies is the same logic with the same inputs, so the RAMs and outputs are cut out.
  logic [7:0] gold_wide;
  logic [7:0] gate_wide;

  gold u_gold (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .in_valid (in_valid),
    .in_px    (in_px),
    .in_side  (in_side),
    .in_sof   (in_sof),
    .in_eol   (in_eol),
    .in_store (in_store),
    .in_frame (in_frame),
    .wide_s1  (gold_wide)
  );

  gate u_gate (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .in_valid (in_valid),
    .in_px    (in_px),
    .in_side  (in_side),
    .in_sof   (in_sof),
    .in_eol   (in_eol),
    .in_store (in_store),
    .in_frame (in_frame),
    .wide_s1  (gate_wide)
  );

  always_comb assert (gold_wide == gate_wide);

endmodule
