// Tone unit with the frame's zone grid reset to ones, against the original.
module harness (
  input logic          clk,
  input logic          ctrl_all_abort,
  input logic [ 115:0] regs_tone_cfg,
  input logic [6143:0] regs_tone_lut,
  input logic [6143:0] regs_tone_ir_lut,
  input logic [  65:0] regs_all_frame,
  input logic          ccm_tone_valid,
  input logic [ 201:0] ccm_tone_beat,
  input logic          out_tone_ready,
  input logic          stats_tone_ready,
  input logic          stats_tone_gain_valid,
  input logic [   7:0] stats_tone_gain_zone,
  input logic [  11:0] stats_tone_gain,
  input logic          stats_tone_built,
  input logic          stats_tone_camera,
  input logic          skid_in_ready,
  input logic          skid_out_valid,
  input logic [ 201:0] skid_out_data,
  input logic [3071:0] grid_active_gain,
  input logic          interp_out_valid,
  input logic [  71:0] interp_out_gain,
  input logic          buffer_room,
  input logic          buffer_idle,
  input logic          buffer_out_valid,
  input logic [ 101:0] buffer_out_data,
  input logic          buffer_corrected,
  input logic          buffer_uncorrectable,
  input logic [   4:0] frame_held
);

  localparam int unsigned SOF_BIT = 201;  // mark.sof, the top bit of rgb_beat_t

  // RESET IN THE FIRST CYCLE
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // BOTH COPIES
  // The input skid, the grid, the interpolator and the output buffer are cut
  // out of both copies and answer both with the same values, which is sound as
  // long as both copies drive them alike.
  // The registers of the frame's enable and table banks are cut the same way.
  // Otherwise the side stages of the two copies never merge, and PDR has to
  // prove each of their registers equal.
  logic          gold_idle;
  logic          gold_ready;
  logic          gold_out_valid;
  logic [ 101:0] gold_out_beat;
  logic          gold_stats_valid;
  logic [ 201:0] gold_stats_beat;
  logic [   1:0] gold_buffer_status;
  logic [   4:0] gold_frame;
  logic [  11:0] gold_frame_grid;
  logic [  11:0] gold_column;
  logic [  11:0] gold_row;
  logic [  15:0] gold_row_zone;
  logic          gold_skid_clear;
  logic          gold_skid_in_valid;
  logic [ 201:0] gold_skid_in_data;
  logic          gold_skid_out_ready;
  logic          gold_grid_abort;
  logic          gold_grid_take_sof;
  logic          gold_grid_camera;
  logic          gold_grid_local;
  logic [  11:0] gold_grid_width;
  logic [  11:0] gold_grid_height;
  logic [   1:0] gold_grid_width_code;
  logic [   1:0] gold_grid_height_code;
  logic          gold_grid_gain_valid;
  logic [   7:0] gold_grid_gain_zone;
  logic [  11:0] gold_grid_gain;
  logic          gold_grid_built;
  logic          gold_grid_built_camera;
  logic          gold_interp_clear;
  logic [   1:0] gold_interp_width_code;
  logic [   1:0] gold_interp_height_code;
  logic [   3:0] gold_interp_last_x;
  logic          gold_interp_in_valid;
  logic [  11:0] gold_interp_column;
  logic [   3:0] gold_interp_row_first;
  logic [   3:0] gold_interp_row_second;
  logic [   7:0] gold_interp_row_fraction;
  logic          gold_buffer_clear;
  logic          gold_buffer_reserve;
  logic          gold_buffer_in_valid;
  logic [ 101:0] gold_buffer_in_data;
  logic          gold_buffer_out_ready;

  logic          gate_idle;
  logic          gate_ready;
  logic          gate_out_valid;
  logic [ 101:0] gate_out_beat;
  logic          gate_stats_valid;
  logic [ 201:0] gate_stats_beat;
  logic [   1:0] gate_buffer_status;
  logic [   4:0] gate_frame;
  logic [  11:0] gate_frame_grid;
  logic [  11:0] gate_column;
  logic [  11:0] gate_row;
  logic [  15:0] gate_row_zone;
  logic          gate_skid_clear;
  logic          gate_skid_in_valid;
  logic [ 201:0] gate_skid_in_data;
  logic          gate_skid_out_ready;
  logic          gate_grid_abort;
  logic          gate_grid_take_sof;
  logic          gate_grid_camera;
  logic          gate_grid_local;
  logic [  11:0] gate_grid_width;
  logic [  11:0] gate_grid_height;
  logic [   1:0] gate_grid_width_code;
  logic [   1:0] gate_grid_height_code;
  logic          gate_grid_gain_valid;
  logic [   7:0] gate_grid_gain_zone;
  logic [  11:0] gate_grid_gain;
  logic          gate_grid_built;
  logic          gate_grid_built_camera;
  logic          gate_interp_clear;
  logic [   1:0] gate_interp_width_code;
  logic [   1:0] gate_interp_height_code;
  logic [   3:0] gate_interp_last_x;
  logic          gate_interp_in_valid;
  logic [  11:0] gate_interp_column;
  logic [   3:0] gate_interp_row_first;
  logic [   3:0] gate_interp_row_second;
  logic [   7:0] gate_interp_row_fraction;
  logic          gate_buffer_clear;
  logic          gate_buffer_reserve;
  logic          gate_buffer_in_valid;
  logic [ 101:0] gate_buffer_in_data;
  logic          gate_buffer_out_ready;

  // After reset and after an abort the colour matrix passes nothing before a
  // frame start. The skid is cleared by the abort, so the first beat that it
  // hands on after either is a frame start too.
  logic seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!started || ctrl_all_abort) seen <= 1'b0;
    else if (skid_out_valid && gold_skid_out_ready) seen <= 1'b1;
  end

  always_comb begin
    if (started && skid_out_valid && gold_skid_out_ready && !seen) assume (skid_out_data[SOF_BIT]);
  end

  gold u_gold (
    .clk                                (clk),
    .rst_n                              (started),
    .ctrl_all_abort                     (ctrl_all_abort),
    .tone_ctrl_idle                     (gold_idle),
    .regs_tone_cfg                      (regs_tone_cfg),
    .regs_tone_lut                      (regs_tone_lut),
    .regs_tone_ir_lut                   (regs_tone_ir_lut),
    .regs_all_frame                     (regs_all_frame),
    .ccm_tone_valid                     (ccm_tone_valid),
    .ccm_tone_beat                      (ccm_tone_beat),
    .tone_ccm_ready                     (gold_ready),
    .tone_out_valid                     (gold_out_valid),
    .tone_out_beat                      (gold_out_beat),
    .out_tone_ready                     (out_tone_ready),
    .tone_stats_valid                   (gold_stats_valid),
    .tone_stats_beat                    (gold_stats_beat),
    .stats_tone_ready                   (stats_tone_ready),
    .stats_tone_gain_valid              (stats_tone_gain_valid),
    .stats_tone_gain_zone               (stats_tone_gain_zone),
    .stats_tone_gain                    (stats_tone_gain),
    .stats_tone_built                   (stats_tone_built),
    .stats_tone_camera                  (stats_tone_camera),
    .tone_regs_buffer                   (gold_buffer_status),
    .frame_enable                       (gold_frame[4]),
    .frame_bank                         (gold_frame[3:2]),
    .frame_ir_bank                      (gold_frame[1:0]),
    .\frame_enable.i                    (frame_held[4]),
    .\frame_bank.i                      (frame_held[3:2]),
    .\frame_ir_bank.i                   (frame_held[1:0]),
    .frame_grid                         (gold_frame_grid),
    .column_q                           (gold_column),
    .row_q                              (gold_row),
    .row_first_q                        (gold_row_zone[15:12]),
    .row_second_q                       (gold_row_zone[11:8]),
    .row_fraction_q                     (gold_row_zone[7:0]),
    .\u_skid.clk                        (),
    .\u_skid.rst_n                      (),
    .\u_skid.clear                      (gold_skid_clear),
    .\u_skid.in_valid                   (gold_skid_in_valid),
    .\u_skid.in_ready                   (skid_in_ready),
    .\u_skid.in_data                    (gold_skid_in_data),
    .\u_skid.out_valid                  (skid_out_valid),
    .\u_skid.out_ready                  (gold_skid_out_ready),
    .\u_skid.out_data                   (skid_out_data),
    .\u_grid.clk                        (),
    .\u_grid.rst_n                      (),
    .\u_grid.ctrl_all_abort             (gold_grid_abort),
    .\u_grid.take_sof                   (gold_grid_take_sof),
    .\u_grid.frame_camera               (gold_grid_camera),
    .\u_grid.frame_local                (gold_grid_local),
    .\u_grid.frame_width                (gold_grid_width),
    .\u_grid.frame_height               (gold_grid_height),
    .\u_grid.zone_width_code            (gold_grid_width_code),
    .\u_grid.zone_height_code           (gold_grid_height_code),
    .\u_grid.stats_tone_gain_valid      (gold_grid_gain_valid),
    .\u_grid.stats_tone_gain_zone       (gold_grid_gain_zone),
    .\u_grid.stats_tone_gain            (gold_grid_gain),
    .\u_grid.stats_tone_built           (gold_grid_built),
    .\u_grid.stats_tone_camera          (gold_grid_built_camera),
    .\u_grid.active_gain                (grid_active_gain),
    .\u_interp.clk                      (),
    .\u_interp.rst_n                    (),
    .\u_interp.clear                    (gold_interp_clear),
    .\u_interp.zone_width_code          (gold_interp_width_code),
    .\u_interp.zone_height_code         (gold_interp_height_code),
    .\u_interp.zone_last_x              (gold_interp_last_x),
    .\u_interp.active_gain              (),
    .\u_interp.in_valid                 (gold_interp_in_valid),
    .\u_interp.in_column                (gold_interp_column),
    .\u_interp.in_row_first             (gold_interp_row_first),
    .\u_interp.in_row_second            (gold_interp_row_second),
    .\u_interp.in_row_fraction          (gold_interp_row_fraction),
    .\u_interp.out_valid                (interp_out_valid),
    .\u_interp.out_gain                 (interp_out_gain),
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
    .\u_buffer.uncorrectable            (buffer_uncorrectable)
  );

  gate u_gate (
    .clk                                (clk),
    .rst_n                              (started),
    .ctrl_all_abort                     (ctrl_all_abort),
    .tone_ctrl_idle                     (gate_idle),
    .regs_tone_cfg                      (regs_tone_cfg),
    .regs_tone_lut                      (regs_tone_lut),
    .regs_tone_ir_lut                   (regs_tone_ir_lut),
    .regs_all_frame                     (regs_all_frame),
    .ccm_tone_valid                     (ccm_tone_valid),
    .ccm_tone_beat                      (ccm_tone_beat),
    .tone_ccm_ready                     (gate_ready),
    .tone_out_valid                     (gate_out_valid),
    .tone_out_beat                      (gate_out_beat),
    .out_tone_ready                     (out_tone_ready),
    .tone_stats_valid                   (gate_stats_valid),
    .tone_stats_beat                    (gate_stats_beat),
    .stats_tone_ready                   (stats_tone_ready),
    .stats_tone_gain_valid              (stats_tone_gain_valid),
    .stats_tone_gain_zone               (stats_tone_gain_zone),
    .stats_tone_gain                    (stats_tone_gain),
    .stats_tone_built                   (stats_tone_built),
    .stats_tone_camera                  (stats_tone_camera),
    .tone_regs_buffer                   (gate_buffer_status),
    .frame_enable                       (gate_frame[4]),
    .frame_bank                         (gate_frame[3:2]),
    .frame_ir_bank                      (gate_frame[1:0]),
    .\frame_enable.i                    (frame_held[4]),
    .\frame_bank.i                      (frame_held[3:2]),
    .\frame_ir_bank.i                   (frame_held[1:0]),
    .frame_grid                         (gate_frame_grid),
    .column_q                           (gate_column),
    .row_q                              (gate_row),
    .row_first_q                        (gate_row_zone[15:12]),
    .row_second_q                       (gate_row_zone[11:8]),
    .row_fraction_q                     (gate_row_zone[7:0]),
    .\u_skid.clk                        (),
    .\u_skid.rst_n                      (),
    .\u_skid.clear                      (gate_skid_clear),
    .\u_skid.in_valid                   (gate_skid_in_valid),
    .\u_skid.in_ready                   (skid_in_ready),
    .\u_skid.in_data                    (gate_skid_in_data),
    .\u_skid.out_valid                  (skid_out_valid),
    .\u_skid.out_ready                  (gate_skid_out_ready),
    .\u_skid.out_data                   (skid_out_data),
    .\u_grid.clk                        (),
    .\u_grid.rst_n                      (),
    .\u_grid.ctrl_all_abort             (gate_grid_abort),
    .\u_grid.take_sof                   (gate_grid_take_sof),
    .\u_grid.frame_camera               (gate_grid_camera),
    .\u_grid.frame_local                (gate_grid_local),
    .\u_grid.frame_width                (gate_grid_width),
    .\u_grid.frame_height               (gate_grid_height),
    .\u_grid.zone_width_code            (gate_grid_width_code),
    .\u_grid.zone_height_code           (gate_grid_height_code),
    .\u_grid.stats_tone_gain_valid      (gate_grid_gain_valid),
    .\u_grid.stats_tone_gain_zone       (gate_grid_gain_zone),
    .\u_grid.stats_tone_gain            (gate_grid_gain),
    .\u_grid.stats_tone_built           (gate_grid_built),
    .\u_grid.stats_tone_camera          (gate_grid_built_camera),
    .\u_grid.active_gain                (grid_active_gain),
    .\u_interp.clk                      (),
    .\u_interp.rst_n                    (),
    .\u_interp.clear                    (gate_interp_clear),
    .\u_interp.zone_width_code          (gate_interp_width_code),
    .\u_interp.zone_height_code         (gate_interp_height_code),
    .\u_interp.zone_last_x              (gate_interp_last_x),
    .\u_interp.active_gain              (),
    .\u_interp.in_valid                 (gate_interp_in_valid),
    .\u_interp.in_column                (gate_interp_column),
    .\u_interp.in_row_first             (gate_interp_row_first),
    .\u_interp.in_row_second            (gate_interp_row_second),
    .\u_interp.in_row_fraction          (gate_interp_row_fraction),
    .\u_interp.out_valid                (interp_out_valid),
    .\u_interp.out_gain                 (interp_out_gain),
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
    .\u_buffer.uncorrectable            (buffer_uncorrectable)
  );

  // LEMMAS
  // The frame registers and the row position are brought out of both copies,
  // and the lemmas below make the property inductive for PDR. The zone grid
  // keeps its reset value until the first frame start, and from then on both
  // copies hold the same grid.
  logic framed = 1'b0;

  always_ff @(posedge clk) begin
    if (started && gold_grid_take_sof) framed <= 1'b1;
  end

  // The interpolator reads the grid fields only into the stage that the beat
  // taken in the cycle before loads, so they are compared in that cycle alone.
  // Before the first frame start the two copies hold different fields.
  logic interp_load = 1'b0;

  always_ff @(posedge clk) interp_load <= started && !ctrl_all_abort && gold_interp_in_valid;

  always_comb begin
    if (started) begin
      assert (gold_idle == gate_idle);
      assert (gold_ready == gate_ready);
      assert (gold_out_valid == gate_out_valid);
      assert (!gold_out_valid || gold_out_beat == gate_out_beat);
      assert (gold_stats_valid == gate_stats_valid);
      assert (!gold_stats_valid || gold_stats_beat == gate_stats_beat);
      assert (gold_buffer_status == gate_buffer_status);

      assert (framed || !seen);
      assert (framed || (gold_frame_grid == '0 && gate_frame_grid == '1));
      assert (!framed || gold_frame_grid == gate_frame_grid);
      assert (gold_frame == gate_frame);
      assert (gold_column == gate_column);
      assert (gold_row == gate_row);
      assert (gold_row_zone == gate_row_zone);

      assert (gold_skid_clear == gate_skid_clear);
      assert (gold_skid_in_valid == gate_skid_in_valid);
      assert (!gold_skid_in_valid || gold_skid_in_data == gate_skid_in_data);
      assert (gold_skid_out_ready == gate_skid_out_ready);

      assert (gold_grid_abort == gate_grid_abort);
      assert (gold_grid_take_sof == gate_grid_take_sof);
      assert ({gold_grid_camera, gold_grid_local, gold_grid_width,
          gold_grid_height, gold_grid_width_code, gold_grid_height_code}
          == {gate_grid_camera, gate_grid_local, gate_grid_width,
          gate_grid_height, gate_grid_width_code, gate_grid_height_code});
      assert ({gold_grid_gain_valid, gold_grid_gain_zone, gold_grid_gain, gold_grid_built,
          gold_grid_built_camera} == {gate_grid_gain_valid, gate_grid_gain_zone,
          gate_grid_gain, gate_grid_built, gate_grid_built_camera});

      assert (gold_interp_clear == gate_interp_clear);
      assert (gold_interp_in_valid == gate_interp_in_valid);
      assert (!gold_interp_in_valid || {gold_interp_column, gold_interp_row_first,
          gold_interp_row_second, gold_interp_row_fraction} == {gate_interp_column,
          gate_interp_row_first, gate_interp_row_second, gate_interp_row_fraction});
      assert (!interp_load || {gold_interp_width_code, gold_interp_height_code,
          gold_interp_last_x} == {gate_interp_width_code, gate_interp_height_code,
          gate_interp_last_x});

      assert (gold_buffer_clear == gate_buffer_clear);
      assert (gold_buffer_reserve == gate_buffer_reserve);
      assert (gold_buffer_in_valid == gate_buffer_in_valid);
      assert (!gold_buffer_in_valid || gold_buffer_in_data == gate_buffer_in_data);
      assert (gold_buffer_out_ready == gate_buffer_out_ready);
    end
  end

endmodule
