// Input stream checker: line sequence, line length, flags, gaps and tready.
module da_align_check
  import da_pkg::*;
  import da_align_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // INPUT STREAM
    /* verilator lint_off UNUSEDSIGNAL */  // bits [15:12] and [31:28] carry no pixel
    input  logic [       31:0] s_axis_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [TUSER_W-1:0] s_axis_tuser,
    input  logic               s_axis_tlast,
    input  logic               s_axis_tvalid,
    output logic               s_axis_tready,

    // SETTINGS AND CONTROL
    input  frame_cfg_t [1:0] regs_all_frame,
    input  align_cfg_t [1:0] regs_align_cfg,
    input  logic             ctrl_align_ctx,
    input  logic             ctrl_align_enable,
    input  logic             ctrl_align_hold_start,
    input  logic             ctrl_all_abort,
    output logic             align_ctrl_frame_start,
    output logic             align_ctrl_frame_camera,
    output logic             align_ctrl_frame_accept,
    output fault_t           align_ctrl_fault,
    output logic             check_read_camera,

    // POOL AND READOUT
    input  logic                        pool_check_reserved,
    input  logic                        pool_check_settled,
    input  logic        [EXPOSURES-1:0] pool_check_lines,
    input  logic                        read_check_room,
    output pool_write_t                 check_pool_write
);

  typedef enum logic [1:0] {
    MODE_SEEK  = 2'd0,  // discard until a frame-start beat
    MODE_FRAME = 2'd1,
    MODE_NEXT  = 2'd2,  // frame complete, the next beat must start a frame
    MODE_HALT  = 2'd3   // fault raised, discard until the abort
  } mode_e;

  localparam int unsigned GAP_W = 17;
  localparam exposure_t EXPOSURE_LAST = 2'd3;  // legal in four-exposure frames only

  typedef logic [GAP_W-1:0] gap_t;

  // STATE
  mode_e                       mode_q;
  mode_e                       mode_d;
  logic                        tready_q;
  logic                        tready_d;
  logic                        line_open_q;
  logic                        line_open_d;
  beat_idx_t                   beat_index_q;
  beat_idx_t                   beat_index_d;
  exposure_t                   line_exposure_q;
  exposure_t                   line_exposure_d;
  row_t                        line_number_q;
  row_t                        line_number_d;
  row_t                        period_q;
  row_t                        period_d;
  row_t        [EXPOSURES-1:0] started_q;  // lines begun per exposure
  row_t        [EXPOSURES-1:0] started_d;
  gap_t                        gap_count_q;
  gap_t                        gap_count_d;

  // NEXT EXPECTED LINE
  logic        [          3:0] advance_q;
  logic                        later1_q;
  logic                        later2_q;
  logic                        later3_q;
  logic                        next0_q;
  logic                        next1_q;
  logic                        next2_q;
  logic                        next3_q;
  exposure_t                   expect_exposure_q;
  row_t                        expect_line_q;
  row_t                        expect_period_q;
  logic                        frame_last_q;

  // FRAME SETTINGS
  logic                        frame_camera_q;
  logic                        frame_ctx_q;
  logic                        cfg_load_q;
  logic                        cfg_valid_q;
  beat_idx_t                   last_beat_q;
  row_t                        height_q;
  logic                        four_q;
  logic        [STAGGER_W-1:0] d1_q;
  logic        [STAGGER_W-1:0] d2_q;
  logic        [STAGGER_W-1:0] d3_q;
  logic        [         15:0] gap_limit_q;

  // BEAT DECODE
  logic                        run;
  logic                        take;
  logic                        live;
  logic                        idle;
  logic                        sof;
  exposure_t                   exposure;
  logic                        camera;
  logic                        at_last;
  logic                        frame_begin;
  logic                        start_misplaced;
  logic                        stray_waiting;
  logic        [EXPOSURES-1:0] lines_after_end;
  logic                        pool_settled;
  logic                        gap_hit;
  logic                        line_start;
  fault_t                      fault_d;
  pool_write_t                 write_d;

  assign run = ctrl_align_enable && !ctrl_all_abort;
  assign take = s_axis_tvalid && tready_q;
  assign live = take && run;
  assign idle = tready_q && !s_axis_tvalid;
  assign sof = s_axis_tuser[0];
  assign exposure = s_axis_tuser[2:1];
  assign camera = s_axis_tuser[3];
  assign at_last = cfg_valid_q && (beat_index_q == last_beat_q);
  assign frame_begin = live && sof && (mode_q == MODE_SEEK || mode_q == MODE_NEXT);
  assign start_misplaced = sof && (mode_q == MODE_FRAME || exposure != exposure_t'(0));
  assign stray_waiting = s_axis_tvalid && !tready_q && !sof
      && (mode_q == MODE_SEEK || mode_q == MODE_NEXT);
  assign gap_hit = run && (mode_q == MODE_FRAME) && cfg_valid_q && (gap_limit_q != '0)
      && (gap_count_q > gap_t'(gap_limit_q));

  // FAULTS
  // The idle run behind a gap fault came before the beat of the same cycle, so it wins.
  always_comb begin
    fault_d          = '0;
    fault_d.exposure = line_open_q ? line_exposure_q : expect_exposure_q;
    fault_d.line     = line_open_q ? line_number_q : expect_line_q;
    fault_d.camera   = frame_camera_q;
    if (mode_q != MODE_FRAME) begin
      fault_d.camera   = camera;
      fault_d.exposure = '0;
      fault_d.line     = '0;
    end

    if (gap_hit) begin
      fault_d.valid = 1'b1;
      fault_d.cause = CAUSE_BEAT_GAP;
    end else if (live) begin
      fault_d.valid = 1'b1;
      if (mode_q == MODE_HALT || (mode_q == MODE_SEEK && !sof)) begin
        fault_d.valid = 1'b0;
      end else if ((mode_q == MODE_NEXT && !sof) || start_misplaced) begin
        fault_d.cause = CAUSE_FRAME_START;
      end else if (mode_q == MODE_FRAME && line_open_q) begin
        if (exposure != line_exposure_q) begin
          fault_d.cause = CAUSE_EXPOSURE_INDEX;
        end else if (s_axis_tlast != at_last) begin
          fault_d.cause = CAUSE_LINE_LENGTH;
        end else if (camera != frame_camera_q) begin
          fault_d.cause = CAUSE_CAMERA_INDEX;
        end else begin
          fault_d.valid = 1'b0;
        end
      end else begin
        if (exposure == EXPOSURE_LAST && !four_q) begin
          fault_d.cause = CAUSE_EXPOSURE_INDEX;
        end else if (exposure != (mode_q == MODE_FRAME ? expect_exposure_q : exposure_t'(0))) begin
          fault_d.cause = CAUSE_LINE_ORDER;
        end else if (s_axis_tlast != at_last) begin
          fault_d.cause = CAUSE_LINE_LENGTH;
        end else if (!pool_check_reserved) begin
          fault_d.cause = CAUSE_POOL_OVERFLOW;
        end else if (mode_q == MODE_FRAME && camera != frame_camera_q) begin
          fault_d.cause = CAUSE_CAMERA_INDEX;
        end else begin
          fault_d.valid = 1'b0;
        end
      end
    end
  end

  assign line_start = live && !fault_d.valid
      && (frame_begin || (mode_q == MODE_FRAME && !line_open_q));

  // LINE AND FRAME PROGRESS
  always_comb begin
    mode_d          = mode_q;
    line_open_d     = line_open_q;
    beat_index_d    = beat_index_q;
    line_exposure_d = line_exposure_q;
    line_number_d   = line_number_q;
    period_d        = period_q;
    started_d       = started_q;

    if (!run) begin
      mode_d       = MODE_SEEK;
      line_open_d  = 1'b0;
      beat_index_d = '0;
    end else if (fault_d.valid) begin
      mode_d       = MODE_HALT;
      line_open_d  = 1'b0;
      beat_index_d = '0;
    end else if (frame_begin) begin
      mode_d          = MODE_FRAME;
      line_open_d     = 1'b1;
      beat_index_d    = beat_idx_t'(1);
      line_exposure_d = '0;
      line_number_d   = '0;
      period_d        = '0;
      started_d       = '0;
      started_d[0]    = row_t'(1);
    end else if (live && mode_q == MODE_FRAME) begin
      if (!line_open_q) begin
        line_open_d     = 1'b1;
        beat_index_d    = beat_idx_t'(1);
        line_exposure_d = expect_exposure_q;
        line_number_d   = expect_line_q;
        period_d        = expect_period_q;
        for (int unsigned e = 0; e < EXPOSURES; e++) begin
          if (expect_exposure_q == exposure_t'(e)) started_d[e] = started_q[e] + 1'b1;
        end
      end else if (s_axis_tlast) begin
        line_open_d  = 1'b0;
        beat_index_d = '0;
        if (frame_last_q) mode_d = MODE_NEXT;
      end else begin
        beat_index_d = beat_index_q + 1'b1;
      end
    end
  end

  // IDLE RUN
  always_comb begin
    gap_count_d = '0;
    if (run && mode_q == MODE_FRAME && idle) begin
      gap_count_d = (gap_count_q == '1) ? gap_count_q : gap_count_q + 1'b1;
    end
  end

  // INPUT READY
  // A line or frame start is let in only with a slot reserved for it, or once
  // the pool reports that no slot can come back. The waiting beat is then taken
  // and raises the overflow. A line end taken in this cycle has not reached the
  // pool yet, so its exposure is added here. Where it completes a merged line,
  // the input waits for that readout to free the slots.
  // A beat without the flag where a frame must start needs no slot and no frame
  // record, so it is let in as soon as it shows, to be dropped or to fault.
  always_comb begin
    if (!run || mode_d == MODE_HALT || line_open_d || stray_waiting) begin
      tready_d = 1'b1;
    end else begin
      tready_d = (pool_check_reserved || pool_settled)
          && (mode_d == MODE_FRAME || (!ctrl_align_hold_start && read_check_room));
    end
  end

  assign lines_after_end = pool_check_lines | (EXPOSURES'(1) << line_exposure_q);
  assign pool_settled = pool_check_settled && !(take && s_axis_tlast && (&lines_after_end));

  // BEAT TO THE POOL
  always_comb begin
    write_d          = '0;
    write_d.valid    = live && !fault_d.valid && (frame_begin || mode_q == MODE_FRAME);
    write_d.start    = line_start;
    write_d.last     = s_axis_tlast;
    write_d.exposure = exposure;
    write_d.index    = beat_index_q;
    write_d.px[0]    = s_axis_tdata[11:0];
    write_d.px[1]    = s_axis_tdata[27:16];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q                  <= MODE_SEEK;
      tready_q                <= 1'b0;
      line_open_q             <= 1'b0;
      beat_index_q            <= '0;
      line_exposure_q         <= '0;
      line_number_q           <= '0;
      period_q                <= '0;
      started_q               <= '0;
      gap_count_q             <= '0;
      align_ctrl_frame_start  <= 1'b0;
      align_ctrl_frame_camera <= 1'b0;
      align_ctrl_frame_accept <= 1'b0;
      align_ctrl_fault        <= '0;
      check_pool_write        <= '0;
    end else begin
      mode_q                  <= mode_d;
      tready_q                <= tready_d;
      line_open_q             <= line_open_d;
      beat_index_q            <= beat_index_d;
      line_exposure_q         <= line_exposure_d;
      line_number_q           <= line_number_d;
      period_q                <= period_d;
      started_q               <= started_d;
      gap_count_q             <= gap_count_d;
      align_ctrl_frame_start  <= take && sof && (run || ctrl_all_abort);
      align_ctrl_frame_camera <= take && sof && (run || ctrl_all_abort) && camera;
      align_ctrl_frame_accept <= frame_begin && !fault_d.valid;
      align_ctrl_fault        <= fault_d;
      check_pool_write.valid  <= write_d.valid;
      if (write_d.valid) check_pool_write <= write_d;
    end
  end

  assign s_axis_tready = tready_q;
  assign check_read_camera = frame_camera_q;

  // FRAME SETTINGS
  // The context is filled at the accept pulse, so it is read one cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_camera_q <= 1'b0;
      frame_ctx_q    <= 1'b0;
      cfg_load_q     <= 1'b0;
      cfg_valid_q    <= 1'b0;
      last_beat_q    <= '0;
      height_q       <= '0;
      four_q         <= 1'b0;
      d1_q           <= '0;
      d2_q           <= '0;
      d3_q           <= '0;
      gap_limit_q    <= '0;
    end else begin
      cfg_load_q <= align_ctrl_frame_accept;
      if (frame_begin) frame_camera_q <= camera;
      if (align_ctrl_frame_accept) frame_ctx_q <= ctrl_align_ctx;
      if (!run || frame_begin || mode_d != MODE_FRAME) begin
        cfg_valid_q <= 1'b0;
      end else if (cfg_load_q) begin
        cfg_valid_q <= 1'b1;
      end
      if (cfg_load_q) begin
        last_beat_q <= beat_idx_t'(regs_all_frame[frame_ctx_q].width >> 1) - 1'b1;
        height_q    <= regs_all_frame[frame_ctx_q].height;
        four_q      <= regs_all_frame[frame_ctx_q].four_exposures;
        d1_q        <= regs_align_cfg[frame_ctx_q].d1;
        d2_q        <= regs_align_cfg[frame_ctx_q].d2;
        d3_q        <= regs_align_cfg[frame_ctx_q].d3;
        gap_limit_q <= regs_align_cfg[frame_ctx_q].gap_limit;
      end
    end
  end

  // SUCCESSOR OF THE CURRENT LINE
  // Computed in the fourth and fifth cycles after a line start, once the
  // settings of a new frame are loaded. A line lasts at least 32 beats.
  logic [ROW_W:0] period_next;

  assign period_next = {1'b0, period_q} + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      advance_q         <= '0;
      later1_q          <= 1'b0;
      later2_q          <= 1'b0;
      later3_q          <= 1'b0;
      next0_q           <= 1'b0;
      next1_q           <= 1'b0;
      next2_q           <= 1'b0;
      next3_q           <= 1'b0;
      expect_exposure_q <= '0;
      expect_line_q     <= '0;
      expect_period_q   <= '0;
      frame_last_q      <= 1'b0;
    end else begin
      advance_q <= run ? {advance_q[2:0], line_start} : '0;

      if (advance_q[2]) begin
        later1_q <= (line_exposure_q == exposure_t'(0)) && (period_q >= row_t'(d1_q))
                    && (started_q[1] < height_q);
        later2_q <= (line_exposure_q < exposure_t'(2)) && (period_q >= row_t'(d2_q))
                    && (started_q[2] < height_q);
        later3_q <= four_q && (line_exposure_q != exposure_t'(3)) && (period_q >= row_t'(d3_q))
                    && (started_q[3] < height_q);
        next0_q <= started_q[0] < height_q;
        next1_q <= (period_next >= (ROW_W + 1)'(d1_q)) && (started_q[1] < height_q);
        next2_q <= (period_next >= (ROW_W + 1)'(d2_q)) && (started_q[2] < height_q);
        next3_q <= four_q && (period_next >= (ROW_W + 1)'(d3_q)) && (started_q[3] < height_q);
      end

      if (line_start) begin
        frame_last_q <= 1'b0;
      end else if (advance_q[3]) begin
        frame_last_q <= 1'b0;
        if (later1_q) begin
          expect_exposure_q <= exposure_t'(1);
          expect_line_q     <= started_q[1];
          expect_period_q   <= period_q;
        end else if (later2_q) begin
          expect_exposure_q <= exposure_t'(2);
          expect_line_q     <= started_q[2];
          expect_period_q   <= period_q;
        end else if (later3_q) begin
          expect_exposure_q <= exposure_t'(3);
          expect_line_q     <= started_q[3];
          expect_period_q   <= period_q;
        end else if (next0_q) begin
          expect_exposure_q <= exposure_t'(0);
          expect_line_q     <= started_q[0];
          expect_period_q   <= row_t'(period_next);
        end else if (next1_q) begin
          expect_exposure_q <= exposure_t'(1);
          expect_line_q     <= started_q[1];
          expect_period_q   <= row_t'(period_next);
        end else if (next2_q) begin
          expect_exposure_q <= exposure_t'(2);
          expect_line_q     <= started_q[2];
          expect_period_q   <= row_t'(period_next);
        end else if (next3_q) begin
          expect_exposure_q <= exposure_t'(3);
          expect_line_q     <= started_q[3];
          expect_period_q   <= row_t'(period_next);
        end else begin
          frame_last_q <= 1'b1;
        end
      end
    end
  end

endmodule
