// Assertions bound into the statistics unit.
module da_stats_checker
  import da_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          ctrl_all_abort,
    input logic                          tone_stats_valid,
    input rgb_beat_t                     tone_stats_beat,
    input logic                          stats_tone_ready,
    input logic                          stats_tone_gain_valid,
    input logic                          stats_tone_built,
    input logic                          stats_tone_camera,
    input logic                          stats_ctrl_frame_done,
    input table_req_t                    regs_stats_req,
    input result_rsp_t                   stats_regs_rsp,
    input logic        [    CAMERAS-1:0] visible_bank_q,
    input logic        [TABLE_BANKS-1:0] check_copy_write,
    input logic        [TABLE_BANKS-1:0] check_read,
    input logic                          check_building
);

  // Frames whose last beat was taken and whose statistics are not yet stored
  logic [1:0] ended_q;
  logic       eof_taken;
  logic       sof_taken;
  logic       sof_camera_q;  // camera of the last frame started

  assign eof_taken = tone_stats_valid && stats_tone_ready && !ctrl_all_abort &&
      tone_stats_beat.mark.eof;
  assign sof_taken = tone_stats_valid && stats_tone_ready && !ctrl_all_abort &&
      tone_stats_beat.mark.sof;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sof_camera_q <= 1'b0;
    end else if (sof_taken) begin
      sof_camera_q <= tone_stats_beat.stamp.camera;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended_q <= '0;
    end else if (ctrl_all_abort) begin
      ended_q <= '0;
    end else begin
      ended_q <= ended_q + 2'(eof_taken) - 2'(stats_ctrl_frame_done);
    end
  end

  // HANDSHAKE
  assert property (@(posedge clk) disable iff (!rst_n) tone_stats_valid |-> stats_tone_ready)
  else $error("da_stats %m: beat taken while ready is low");

  assert property (@(posedge clk) disable iff (!rst_n) ctrl_all_abort |=> !stats_tone_ready)
  else $error("da_stats %m: ready high after an abort cycle");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {stats_tone_ready, stats_tone_gain_valid, stats_tone_camera, stats_ctrl_frame_done}
  ))
  else $error("da_stats %m: unknown control output");

  // FRAME DONE
  assert property (@(posedge clk) disable iff (!rst_n) stats_ctrl_frame_done |-> ended_q != '0)
  else $error("da_stats %m: frame done without a frame that reached its end");

  // The sequencer drops a pulse that an abort meets, which can only be in its first cycle.
  assert property (@(posedge clk) disable iff (!rst_n)
                   stats_ctrl_frame_done && ctrl_all_abort |-> $rose(
      ctrl_all_abort
  ))
  else $error("da_stats %m: frame done after the first cycle of an abort");

  assert property (@(posedge clk) disable iff (!rst_n)
                   sof_taken |-> ended_q == '0 || (ended_q == 2'd1 && stats_ctrl_frame_done))
  else $error("da_stats %m: a frame started before the previous frame was stored");

  // RESULT BANKS
  for (genvar camera = 0; camera < CAMERAS; camera++) begin : gen_camera
    assert property (@(posedge clk) disable iff (!rst_n) !check_copy_write[{
      1'(camera), visible_bank_q[camera]
    }])
    else $error("da_stats %m: copy writes the visible bank of camera %0d", camera);
  end

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(check_copy_write))
  else $error("da_stats %m: copy writes two banks at once");

  assert property (@(posedge clk) disable iff (!rst_n) (check_copy_write & check_read) == '0)
  else $error("da_stats %m: window read and copy on one RAM in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
                   stats_regs_rsp.ready |-> regs_stats_req.valid)
  else $error("da_stats %m: window response without a request");

  // GAINS
  assert property (@(posedge clk) disable iff (!rst_n) stats_tone_gain_valid |-> check_building)
  else $error("da_stats %m: zone gain outside a gain build");

  assert property (@(posedge clk) disable iff (!rst_n)
                   stats_tone_gain_valid || stats_tone_built |-> stats_tone_camera == sof_camera_q)
  else $error("da_stats %m: gains carry a camera other than their frame's");

endmodule

bind da_stats da_stats_checker u_stats_checker (.*);
