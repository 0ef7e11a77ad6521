// Assertions bound into the tone unit.
module da_tone_checker #(
    parameter int unsigned GAIN_STAGES = 7,
    parameter int unsigned IR_STAGES = 7,
    parameter int unsigned STAGES = 15,
    parameter int unsigned LANES = 2,
    parameter int unsigned CHANNELS = 3,
    parameter int unsigned GRID_W = 3072
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      ctrl_all_abort,
    input logic                      skid_valid,
    input logic                      accept,
    input logic                      take_sof,
    input logic                      stats_tone_ready,
    input logic                      tone_stats_valid,
    input logic [        GRID_W-1:0] active_gain,
    input logic                      gain_valid,
    input logic [        STAGES-1:0] valid_q,
    input logic [LANES*CHANNELS-1:0] curve_valid,
    input logic                      ir_curve_valid,
    input logic                      out_ir_valid,
    input logic                      out_ir_zero
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || ctrl_all_abort);

  // TAKE
  assert property (tone_stats_valid == accept)
  else $error("da_tone %m: statistics beat differs from the take");

  assert property (accept |-> skid_valid && stats_tone_ready)
  else $error("da_tone %m: beat taken while the statistics unit was not ready");

  // ACTIVE GRID CHANGES ONLY AT A FRAME START
  assert property (disable iff (!rst_n) !take_sof |=> $stable(active_gain))
  else $error("da_tone %m: active grid changed inside a frame");

  // STAGES IN STEP
  assert property (gain_valid == valid_q[GAIN_STAGES-1])
  else $error("da_tone %m: zone gain out of step with its beat");

  assert property (curve_valid == {(LANES * CHANNELS) {valid_q[STAGES-1]}})
  else $error("da_tone %m: curve outputs out of step with their beat");

  assert property (ir_curve_valid == valid_q[IR_STAGES-1])
  else $error("da_tone %m: IR curve out of step with its beat");

  // IR SAMPLE
  assert property (valid_q[STAGES-1] && !out_ir_valid |-> out_ir_zero)
  else $error("da_tone %m: beat without an IR sample leaves with an IR value");

endmodule

bind da_tone da_tone_checker #(
    .GAIN_STAGES(GAIN_STAGES),
    .IR_STAGES  (IR_STAGES),
    .STAGES     (STAGES),
    .LANES      (LANES),
    .CHANNELS   (CHANNELS),
    .GRID_W     ($bits(active_gain))
) u_tone_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .ctrl_all_abort  (ctrl_all_abort),
    .skid_valid      (skid_valid),
    .accept          (accept),
    .take_sof        (take_sof),
    .stats_tone_ready(stats_tone_ready),
    .tone_stats_valid(tone_stats_valid),
    .active_gain     (active_gain),
    .gain_valid      (gain_valid),
    .valid_q         (valid_q),
    .curve_valid     (curve_valid),
    .ir_curve_valid  (ir_curve_valid),
    .out_ir_valid    (out_beat.ir.valid),
    .out_ir_zero     (out_beat.ir.value == '0)
);
