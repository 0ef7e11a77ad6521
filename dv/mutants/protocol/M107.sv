// RGB-IR demosaic with the ring-8 term of the slot select dropped, against the original.
module harness (
  input logic           clk,
  input logic [   9:0]  stage_valid,
  input logic [  32:0]  frame,
  input logic [1549:0]  tap,
  input logic [   1:0]  row_phase,
  input logic [   1:0]  col_phase,
  input logic [   4:0]  row_outside,
  input logic [   4:0]  col_outside
);

  // BOTH COPIES
  // Stages 4 to 10 are cut out of both copies. They read only the stage 3 registers and
  // stage_valid, so both copies give the same outputs as long as those registers agree.
  logic [647:0] gold_slot;
  logic [ 23:0] gold_slot_used;
  logic [  2:0] gold_full;
  logic [ 26:0] gold_centre;
  logic [  1:0] gold_own;
  logic         gold_rgbir;

  logic [647:0] gate_slot;
  logic [ 23:0] gate_slot_used;
  logic [  2:0] gate_full;
  logic [ 26:0] gate_centre;
  logic [  1:0] gate_own;
  logic         gate_rgbir;

  gold u_gold (
    .clk          (clk),
    .stage_valid  (stage_valid),
    .frame        (frame),
    .tap          (tap),
    .row_phase    (row_phase),
    .col_phase    (col_phase),
    .row_outside  (row_outside),
    .col_outside  (col_outside),
    .slot_s3      (gold_slot),
    .slot_used_s3 (gold_slot_used),
    .full_s3      (gold_full),
    .centre_s3    (gold_centre),
    .own_s3       (gold_own),
    .rgbir_s3     (gold_rgbir)
  );

  gate u_gate (
    .clk          (clk),
    .stage_valid  (stage_valid),
    .frame        (frame),
    .tap          (tap),
    .row_phase    (row_phase),
    .col_phase    (col_phase),
    .row_outside  (row_outside),
    .col_outside  (col_outside),
    .slot_s3      (gate_slot),
    .slot_used_s3 (gate_slot_used),
    .full_s3      (gate_full),
    .centre_s3    (gate_centre),
    .own_s3       (gate_own),
    .rgbir_s3     (gate_rgbir)
  );

  always_comb begin
    assert (gold_slot == gate_slot);
    assert (gold_slot_used == gate_slot_used);
    assert (gold_full == gate_full);
    assert (gold_centre == gate_centre);
    assert (gold_own == gate_own);
    assert (gold_rgbir == gate_rgbir);
  end

endmodule
