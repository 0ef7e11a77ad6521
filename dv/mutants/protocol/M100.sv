// Merge with the frame's exposure count reset to four, against the original.
module harness (
  input logic          clk,
  input logic          ctrl_all_abort,
  input logic [  65:0] regs_all_frame,
  input logic [ 265:0] regs_merge_cfg,
  input logic [2047:0] regs_merge_ghost,
  input logic          fe_merge_valid,
  input logic [ 362:0] fe_merge_beat,
  input logic          tnr_merge_ready,
  input logic          buffer_room,
  input logic          buffer_idle,
  input logic          buffer_out_valid,
  input logic [  52:0] buffer_out_data,
  input logic          buffer_corrected,
  input logic          buffer_uncorrectable,
  input logic [   1:0] lane_ghost,
  input logic [   1:0][16:0] lane_sample
);

  localparam int unsigned SOF_BIT = 362;  // mark.sof, the top bit of fe_beat_t

  // RESET IN THE FIRST CYCLE
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // BOTH COPIES
  // Both lanes and the output buffer are cut out of both copies and answer both
  // with the same values, which is sound as long as both copies drive them alike.
  logic                       gold_idle;
  logic                       gold_ready;
  logic                       gold_out_valid;
  logic [ 52:0]               gold_out_beat;
  logic [  3:0]               gold_ghost;
  logic [  1:0]               gold_buffer_status;
  logic                       gold_buffer_clear;
  logic                       gold_buffer_reserve;
  logic                       gold_buffer_in_valid;
  logic [ 52:0]               gold_buffer_in_data;
  logic                       gold_buffer_out_ready;
  logic [  1:0]               gold_lane_abort;
  logic [  1:0][ 265:0]       gold_lane_regs_cfg;
  logic [  1:0][2047:0]       gold_lane_regs_ghost;
  logic [  1:0]               gold_lane_valid;
  logic [  1:0][ 171:0]       gold_lane_px;
  logic [  1:0]               gold_lane_ctx;
  logic [  1:0]               gold_lane_four;
  logic [  1:0][ 132:0]       gold_lane_cfg;
  logic [  1:0][   1:0]       gold_lane_bank;

  logic                       gate_idle;
  logic                       gate_ready;
  logic                       gate_out_valid;
  logic [ 52:0]               gate_out_beat;
  logic [  3:0]               gate_ghost;
  logic [  1:0]               gate_buffer_status;
  logic                       gate_buffer_clear;
  logic                       gate_buffer_reserve;
  logic                       gate_buffer_in_valid;
  logic [ 52:0]               gate_buffer_in_data;
  logic                       gate_buffer_out_ready;
  logic [  1:0]               gate_lane_abort;
  logic [  1:0][ 265:0]       gate_lane_regs_cfg;
  logic [  1:0][2047:0]       gate_lane_regs_ghost;
  logic [  1:0]               gate_lane_valid;
  logic [  1:0][ 171:0]       gate_lane_px;
  logic [  1:0]               gate_lane_ctx;
  logic [  1:0]               gate_lane_four;
  logic [  1:0][ 132:0]       gate_lane_cfg;
  logic [  1:0][   1:0]       gate_lane_bank;

  // The front end sends nothing before a frame start, also in the reset cycle.
  logic seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!started) seen <= 1'b0;
    else if (fe_merge_valid && gold_ready) seen <= 1'b1;
  end

  always_comb begin
    if (fe_merge_valid && !seen) assume (fe_merge_beat[SOF_BIT]);
  end

  gold u_gold (
    .clk                                (clk),
    .rst_n                              (started),
    .ctrl_all_abort                     (ctrl_all_abort),
    .merge_ctrl_idle                    (gold_idle),
    .regs_all_frame                     (regs_all_frame),
    .regs_merge_cfg                     (regs_merge_cfg),
    .regs_merge_ghost                   (regs_merge_ghost),
    .fe_merge_valid                     (fe_merge_valid),
    .fe_merge_beat                      (fe_merge_beat),
    .merge_fe_ready                     (gold_ready),
    .merge_tnr_valid                    (gold_out_valid),
    .merge_tnr_beat                     (gold_out_beat),
    .tnr_merge_ready                    (tnr_merge_ready),
    .merge_regs_ghost                   (gold_ghost),
    .merge_regs_buffer                  (gold_buffer_status),
    .\u_buffer.clk                      (),
    .\u_buffer.rst_n                    (),
    .\u_buffer.clear                    (gold_buffer_clear),
    .\u_buffer.reserve                  (gold_buffer_reserve),
    .\u_buffer.room                     (buffer_room),
    .\u_buffer.idle                     (buffer_idle),
    .\u_buffer.in_valid                 (gold_buffer_in_valid),
    .\u_buffer.in_data                  (gold_buffer_in_data),
    .\u_buffer.out_valid                (buffer_out_valid),
    .\u_buffer.out_ready                (gold_buffer_out_ready),
    .\u_buffer.out_data                 (buffer_out_data),
    .\u_buffer.corrected                (buffer_corrected),
    .\u_buffer.uncorrectable            (buffer_uncorrectable),
    .\g_lane[0].u_lane.clk              (),
    .\g_lane[0].u_lane.rst_n            (),
    .\g_lane[0].u_lane.ctrl_all_abort   (gold_lane_abort[0]),
    .\g_lane[0].u_lane.regs_merge_cfg   (gold_lane_regs_cfg[0]),
    .\g_lane[0].u_lane.regs_merge_ghost (gold_lane_regs_ghost[0]),
    .\g_lane[0].u_lane.lane_valid_m1    (gold_lane_valid[0]),
    .\g_lane[0].u_lane.lane_px_m1       (gold_lane_px[0]),
    .\g_lane[0].u_lane.lane_ctx_m1      (gold_lane_ctx[0]),
    .\g_lane[0].u_lane.lane_four_m1     (gold_lane_four[0]),
    .\g_lane[0].u_lane.lane_cfg_m1      (gold_lane_cfg[0]),
    .\g_lane[0].u_lane.lane_bank_m1     (gold_lane_bank[0]),
    .\g_lane[0].u_lane.lane_ghost_m12   (lane_ghost[0]),
    .\g_lane[0].u_lane.lane_sample_m23  (lane_sample[0]),
    .\g_lane[1].u_lane.clk              (),
    .\g_lane[1].u_lane.rst_n            (),
    .\g_lane[1].u_lane.ctrl_all_abort   (gold_lane_abort[1]),
    .\g_lane[1].u_lane.regs_merge_cfg   (gold_lane_regs_cfg[1]),
    .\g_lane[1].u_lane.regs_merge_ghost (gold_lane_regs_ghost[1]),
    .\g_lane[1].u_lane.lane_valid_m1    (gold_lane_valid[1]),
    .\g_lane[1].u_lane.lane_px_m1       (gold_lane_px[1]),
    .\g_lane[1].u_lane.lane_ctx_m1      (gold_lane_ctx[1]),
    .\g_lane[1].u_lane.lane_four_m1     (gold_lane_four[1]),
    .\g_lane[1].u_lane.lane_cfg_m1      (gold_lane_cfg[1]),
    .\g_lane[1].u_lane.lane_bank_m1     (gold_lane_bank[1]),
    .\g_lane[1].u_lane.lane_ghost_m12   (lane_ghost[1]),
    .\g_lane[1].u_lane.lane_sample_m23  (lane_sample[1])
  );

  gate u_gate (
    .clk                                (clk),
    .rst_n                              (started),
    .ctrl_all_abort                     (ctrl_all_abort),
    .merge_ctrl_idle                    (gate_idle),
    .regs_all_frame                     (regs_all_frame),
    .regs_merge_cfg                     (regs_merge_cfg),
    .regs_merge_ghost                   (regs_merge_ghost),
    .fe_merge_valid                     (fe_merge_valid),
    .fe_merge_beat                      (fe_merge_beat),
    .merge_fe_ready                     (gate_ready),
    .merge_tnr_valid                    (gate_out_valid),
    .merge_tnr_beat                     (gate_out_beat),
    .tnr_merge_ready                    (tnr_merge_ready),
    .merge_regs_ghost                   (gate_ghost),
    .merge_regs_buffer                  (gate_buffer_status),
    .\u_buffer.clk                      (),
    .\u_buffer.rst_n                    (),
    .\u_buffer.clear                    (gate_buffer_clear),
    .\u_buffer.reserve                  (gate_buffer_reserve),
    .\u_buffer.room                     (buffer_room),
    .\u_buffer.idle                     (buffer_idle),
    .\u_buffer.in_valid                 (gate_buffer_in_valid),
    .\u_buffer.in_data                  (gate_buffer_in_data),
    .\u_buffer.out_valid                (buffer_out_valid),
    .\u_buffer.out_ready                (gate_buffer_out_ready),
    .\u_buffer.out_data                 (buffer_out_data),
    .\u_buffer.corrected                (buffer_corrected),
    .\u_buffer.uncorrectable            (buffer_uncorrectable),
    .\g_lane[0].u_lane.clk              (),
    .\g_lane[0].u_lane.rst_n            (),
    .\g_lane[0].u_lane.ctrl_all_abort   (gate_lane_abort[0]),
    .\g_lane[0].u_lane.regs_merge_cfg   (gate_lane_regs_cfg[0]),
    .\g_lane[0].u_lane.regs_merge_ghost (gate_lane_regs_ghost[0]),
    .\g_lane[0].u_lane.lane_valid_m1    (gate_lane_valid[0]),
    .\g_lane[0].u_lane.lane_px_m1       (gate_lane_px[0]),
    .\g_lane[0].u_lane.lane_ctx_m1      (gate_lane_ctx[0]),
    .\g_lane[0].u_lane.lane_four_m1     (gate_lane_four[0]),
    .\g_lane[0].u_lane.lane_cfg_m1      (gate_lane_cfg[0]),
    .\g_lane[0].u_lane.lane_bank_m1     (gate_lane_bank[0]),
    .\g_lane[0].u_lane.lane_ghost_m12   (lane_ghost[0]),
    .\g_lane[0].u_lane.lane_sample_m23  (lane_sample[0]),
    .\g_lane[1].u_lane.clk              (),
    .\g_lane[1].u_lane.rst_n            (),
    .\g_lane[1].u_lane.ctrl_all_abort   (gate_lane_abort[1]),
    .\g_lane[1].u_lane.regs_merge_cfg   (gate_lane_regs_cfg[1]),
    .\g_lane[1].u_lane.regs_merge_ghost (gate_lane_regs_ghost[1]),
    .\g_lane[1].u_lane.lane_valid_m1    (gate_lane_valid[1]),
    .\g_lane[1].u_lane.lane_px_m1       (gate_lane_px[1]),
    .\g_lane[1].u_lane.lane_ctx_m1      (gate_lane_ctx[1]),
    .\g_lane[1].u_lane.lane_four_m1     (gate_lane_four[1]),
    .\g_lane[1].u_lane.lane_cfg_m1      (gate_lane_cfg[1]),
    .\g_lane[1].u_lane.lane_bank_m1     (gate_lane_bank[1]),
    .\g_lane[1].u_lane.lane_ghost_m12   (lane_ghost[1]),
    .\g_lane[1].u_lane.lane_sample_m23  (lane_sample[1])
  );

  always_comb begin
    if (started) begin
      assert (gold_idle == gate_idle);
      assert (gold_ready == gate_ready);
      assert (gold_out_valid == gate_out_valid);
      assert (gold_out_beat == gate_out_beat);
      assert (gold_ghost == gate_ghost);
      assert (gold_buffer_status == gate_buffer_status);
      assert (gold_buffer_clear == gate_buffer_clear);
      assert (gold_buffer_reserve == gate_buffer_reserve);
      assert (gold_buffer_in_valid == gate_buffer_in_valid);
      assert (gold_buffer_in_data == gate_buffer_in_data);
      assert (gold_buffer_out_ready == gate_buffer_out_ready);
      assert (gold_lane_abort == gate_lane_abort);
      assert (gold_lane_regs_cfg == gate_lane_regs_cfg);
      assert (gold_lane_regs_ghost == gate_lane_regs_ghost);
      assert (gold_lane_valid == gate_lane_valid);
      assert (gold_lane_px == gate_lane_px);
      assert (gold_lane_ctx == gate_lane_ctx);
      assert (gold_lane_four == gate_lane_four);
      assert (gold_lane_cfg == gate_lane_cfg);
      assert (gold_lane_bank == gate_lane_bank);
    end
  end

endmodule
