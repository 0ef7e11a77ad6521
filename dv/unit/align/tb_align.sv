`timescale 1ns / 1ps

module tb_align;

  import da_pkg::*;
  import dv_ram_pkg::*;

  localparam int unsigned FAULT_LATENCY_MAX = 4;
  localparam int unsigned ABORT_DELAY = 2;
  localparam int unsigned ABORT_MIN = 16;
  localparam int unsigned SLOTS = da_align_pkg::SLOTS;
  localparam int unsigned DRAIN_TIMEOUT = 200_000;

  // RESULTS
  int unsigned errors = 0;
  int unsigned checks = 0;
  longint unsigned cycle = 0;

  function automatic void expect_true(input string what, input bit condition);
    checks++;
    if (!condition) begin
      errors++;
      if (errors < 40) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  bit verbose = 1'b0;

  // RANDOM
  longint unsigned rng = 64'h2545_f491_4f6c_dd1d;

  function automatic int unsigned urand(input int unsigned range);
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return (range == 0) ? 0 : int'(rng % longint'(range));
  endfunction

  // DUT
  logic                clk = 1'b0;
  logic                rst_n;
  logic         [31:0] s_axis_tdata = '0;
  logic         [ 3:0] s_axis_tuser = '0;
  logic                s_axis_tlast = 1'b0;
  logic                s_axis_tvalid = 1'b0;
  logic                s_axis_tready;
  frame_cfg_t   [ 1:0] regs_all_frame;
  align_cfg_t   [ 1:0] regs_align_cfg;
  stamp_t       [ 1:0] ctrl_align_stamp;
  logic                ctrl_align_enable;
  logic                ctrl_align_hold_start;
  logic                ctrl_all_abort;
  logic                align_ctrl_frame_start;
  logic                align_ctrl_frame_camera;
  logic                align_ctrl_frame_accept;
  fault_t              align_ctrl_fault;
  logic                align_ctrl_idle;
  logic                align_fe_valid;
  raw_beat_t          align_fe_beat;
  logic                fe_align_ready = 1'b0;
  event_count_t        align_regs_corrected;
  event_count_t        align_regs_uncorrectable;

  da_align u_align (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .s_axis_tdata            (s_axis_tdata),
    .s_axis_tuser            (s_axis_tuser),
    .s_axis_tlast            (s_axis_tlast),
    .s_axis_tvalid           (s_axis_tvalid),
    .s_axis_tready           (s_axis_tready),
    .regs_all_frame          (regs_all_frame),
    .regs_align_cfg          (regs_align_cfg),
    .ctrl_align_stamp        (ctrl_align_stamp),
    .ctrl_align_enable       (ctrl_align_enable),
    .ctrl_align_hold_start   (ctrl_align_hold_start),
    .ctrl_all_abort          (ctrl_all_abort),
    .align_ctrl_frame_start  (align_ctrl_frame_start),
    .align_ctrl_frame_camera (align_ctrl_frame_camera),
    .align_ctrl_frame_accept (align_ctrl_frame_accept),
    .align_ctrl_fault        (align_ctrl_fault),
    .align_ctrl_idle         (align_ctrl_idle),
    .align_fe_valid          (align_fe_valid),
    .align_fe_beat           (align_fe_beat),
    .fe_align_ready          (fe_align_ready),
    .align_regs_corrected    (align_regs_corrected),
    .align_regs_uncorrectable(align_regs_uncorrectable)
  );

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // FRAMES
  class frame_c;
    int unsigned        width;
    int unsigned        height;
    int unsigned        d1;
    int unsigned        d2;
    int unsigned        d3;
    bit                 four;
    int unsigned        gap_limit;
    bit                 camera;
    bit                 checked;
    stamp_t             stamp;
    logic        [11:0] pix       [];

    function new(input int unsigned width, input int unsigned height, input int unsigned d1,
                 input int unsigned d2, input int unsigned gap_limit);
      this.width     = width;
      this.height    = height;
      this.d1        = d1;
      this.d2        = d2;
      this.gap_limit = gap_limit;
      this.d3        = 0;
      this.four      = 1'b0;
      this.camera    = 1'b0;
      this.checked   = 1'b1;
      this.stamp     = '0;
      pix            = new[EXPOSURES * height * width];
      foreach (pix[i]) pix[i] = 12'(urand(4096));
    endfunction

    function logic [11:0] px(input int unsigned exposure, input int unsigned y,
                             input int unsigned x);
      return pix[(exposure*height+y)*width+x];
    endfunction

    function int unsigned beats();
      return width / 2;
    endfunction

    function int unsigned lag(input int unsigned exposure);
      return (exposure == 0) ? 0 : (exposure == 1) ? d1 : (exposure == 2) ? d2 : d3;
    endfunction

    function int unsigned exposures();
      return four ? 4 : 3;
    endfunction

    function int unsigned last_lag();
      int unsigned most;
      most = 0;
      for (int unsigned e = 0; e < exposures(); e++) if (lag(e) > most) most = lag(e);
      return most;
    endfunction

    function void make_four(input int unsigned d3);
      this.four = 1'b1;
      this.d3   = d3;
    endfunction
  endclass

  typedef struct {
    int unsigned exposure;
    int unsigned line;
  } line_ref_t;

  typedef struct {
    logic [31:0] data;
    logic [3:0]  user;
    logic        last;
    int unsigned gap;           // idle cycles before the beat
    bit          starts_frame;  // frame-start beat of a frame the testbench expects to be accepted
    bit          ends_frame;    // last beat of that frame
  } beat_t;

  // Line periods t = 0 .. height - 1 + max lag, exposures in order, each where the line exists.
  function automatic void legal_sequence(input frame_c frame, ref line_ref_t seq[$]);
    int unsigned periods;
    seq.delete();
    periods = frame.height + frame.last_lag();
    for (int unsigned t = 0; t < periods; t++) begin
      for (int unsigned e = 0; e < frame.exposures(); e++) begin
        if (t >= frame.lag(e) && t - frame.lag(e) < frame.height) begin
          seq.push_back('{exposure: e, line: t - frame.lag(e)});
        end
      end
    end
  endfunction

  // STREAM MUTATIONS
  typedef enum int unsigned {
    MUT_NONE,
    MUT_SHORT,
    MUT_LONG,
    MUT_DROP,
    MUT_REPEAT,
    MUT_SWAP,
    MUT_INDEX3_START,
    MUT_INDEX3_MID,
    MUT_INDEX_CHANGE,
    MUT_SOF_START,
    MUT_SOF_MID,
    MUT_SOF_MISSING,
    MUT_START_INDEX,
    MUT_GAP_MID,
    MUT_GAP_START,
    MUT_GAP_LIMIT,
    MUT_CAMERA,
    MUT_CAMERA_SHORT,
    MUT_CAMERA_INDEX,
    MUT_CAMERA_SOF
  } mutation_e;

  typedef struct {
    mutation_e   kind;
    int unsigned target;  // index of the line in the legal sequence
    int unsigned beat;    // beat within that line, or the exposure index for MUT_START_INDEX
  } mutation_t;

  localparam mutation_t NO_MUTATION = '{kind: MUT_NONE, target: 0, beat: 0};

  int unsigned max_gap = 0;  // random idle cycles between beats, 0 for full rate

  function automatic beat_t make_beat(input frame_c frame, input line_ref_t line_ref,
                                      input int unsigned index, input bit sof);
    beat_t beat;
    beat.data = {
      4'(urand(16)),
      frame.px(line_ref.exposure, line_ref.line, 2 * index + 1),
      4'(urand(16)),
      frame.px(line_ref.exposure, line_ref.line, 2 * index)
    };
    beat.user = {frame.camera, 2'(line_ref.exposure), sof};
    beat.last = (index == frame.beats() - 1);
    beat.gap = (max_gap == 0) ? 0 : urand(max_gap + 1);
    beat.starts_frame = 1'b0;
    beat.ends_frame = 1'b0;
    return beat;
  endfunction

  function automatic void emit_line(input frame_c frame, input line_ref_t line_ref, input bit sof,
                                    input mutation_t mutation, input bit hit, ref beat_t stream[$],
                                    ref int unsigned gap_beat);
    int unsigned beats;
    beats = frame.beats();
    for (int unsigned index = 0; index < beats; index++) begin
      beat_t beat;
      beat = make_beat(frame, line_ref, index, sof && index == 0);
      if (hit) begin
        case (mutation.kind)
          MUT_SHORT: if (index == mutation.beat) beat.last = 1'b1;
          MUT_LONG: if (index == beats - 1) beat.last = 1'b0;
          MUT_INDEX3_START: if (index == 0) beat.user[2:1] = 2'd3;
          MUT_INDEX3_MID: if (index == mutation.beat) beat.user[2:1] = 2'd3;
          MUT_INDEX_CHANGE:
          if (index == mutation.beat) beat.user[2:1] = 2'((line_ref.exposure + 1) % frame.exposures());
          MUT_SOF_START: if (index == 0) beat.user[0] = 1'b1;
          MUT_START_INDEX: if (index == 0) beat.user[2:1] = 2'(mutation.beat);
          MUT_SOF_MID: if (index == mutation.beat) beat.user[0] = 1'b1;
          MUT_GAP_MID, MUT_GAP_START: begin
            if (index == mutation.beat) begin
              beat.gap = frame.gap_limit + 1;
              gap_beat = stream.size();
            end
          end
          MUT_GAP_LIMIT: if (index == mutation.beat) beat.gap = frame.gap_limit;
          MUT_CAMERA: if (index == mutation.beat) beat.user[3] = !frame.camera;
          MUT_CAMERA_SHORT: begin
            if (index == mutation.beat) begin
              beat.user[3] = !frame.camera;
              beat.last    = 1'b1;
            end
          end
          MUT_CAMERA_INDEX: begin
            if (index == mutation.beat) begin
              beat.user[3]   = !frame.camera;
              beat.user[2:1] = 2'((line_ref.exposure + 1) % frame.exposures());
            end
          end
          MUT_CAMERA_SOF: begin
            if (index == mutation.beat) begin
              beat.user[3] = !frame.camera;
              beat.user[0] = 1'b1;
            end
          end
          default: ;
        endcase
      end
      stream.push_back(beat);
      if (hit && (mutation.kind == MUT_SHORT || mutation.kind == MUT_CAMERA_SHORT)
          && index == mutation.beat) begin
        break;
      end
    end
    if (hit && mutation.kind == MUT_LONG) begin
      stream.push_back(make_beat(frame, line_ref, 0, 1'b0));
    end
  endfunction

  function automatic void build_stream(input frame_c frame, input mutation_t mutation,
                                       input bit with_sof, ref beat_t stream[$],
                                       ref int unsigned gap_beat);
    line_ref_t seq[$];
    int unsigned first;
    legal_sequence(frame, seq);
    first = stream.size();
    for (int unsigned k = 0; k < seq.size(); k++) begin
      bit hit;
      bit sof;
      hit = (mutation.kind == MUT_GAP_LIMIT)
            || ((mutation.kind != MUT_NONE) && (k == mutation.target));
      sof = with_sof && (k == 0);
      if (hit && mutation.kind == MUT_DROP) continue;
      if (hit && mutation.kind == MUT_SWAP) begin
        emit_line(frame, seq[k+1], sof, NO_MUTATION, 1'b0, stream, gap_beat);
        emit_line(frame, seq[k], 1'b0, NO_MUTATION, 1'b0, stream, gap_beat);
        k++;
        continue;
      end
      emit_line(frame, seq[k], sof, mutation, hit, stream, gap_beat);
      if (hit && mutation.kind == MUT_REPEAT) begin
        emit_line(frame, seq[k], 1'b0, NO_MUTATION, 1'b0, stream, gap_beat);
      end
    end
    if (with_sof && (mutation.kind == MUT_NONE || mutation.kind == MUT_GAP_LIMIT)) begin
      stream[first].starts_frame = 1'b1;
      stream[stream.size()-1].ends_frame = 1'b1;
    end else if (with_sof) begin
      stream[first].starts_frame = 1'b1;
    end
  endfunction

  // REFERENCE STREAM CHECK
  // Walks the beats against the legal sequences of the frames they belong to
  // and returns the first beat that breaks a rule of the fault table.
  function automatic void reference_fault(ref beat_t stream[$], ref frame_c frames[$],
                                          output int fault_beat, output fault_t fault);
    line_ref_t seq[$];
    int unsigned frame_index;
    int unsigned pos;
    int unsigned beat_in_line;
    bit expect_frame;
    bit frame_camera;
    fault_beat   = -1;
    fault        = '0;
    frame_index  = 0;
    pos          = 0;
    beat_in_line = 0;
    expect_frame = 1'b1;
    frame_camera = 1'b0;
    for (int unsigned i = 0; i < stream.size(); i++) begin
      logic camera;
      logic sof;
      logic [1:0] exposure;
      int unsigned expect_exposure;
      int unsigned expect_line;
      int unsigned beats;
      cause_e cause;
      bit hit;
      sof = stream[i].user[0];
      exposure = stream[i].user[2:1];
      camera = stream[i].user[3];
      hit = 1'b0;
      cause = CAUSE_LINE_LENGTH;
      if (expect_frame) begin
        if (frame_index >= frames.size()) return;
        legal_sequence(frames[frame_index], seq);
        expect_exposure = 0;
        expect_line = 0;
        beats = frames[frame_index].beats();
        frame_camera = camera;
        if (!sof || exposure != 2'd0) begin
          hit   = 1'b1;
          cause = CAUSE_FRAME_START;
        end
      end else begin
        expect_exposure = seq[pos].exposure;
        expect_line = seq[pos].line;
        beats = frames[frame_index].beats();
        if (sof) begin
          hit   = 1'b1;
          cause = CAUSE_FRAME_START;
        end
      end
      if (!hit) begin
        if (beat_in_line == 0 && exposure == 2'd3 && !frames[frame_index].four) begin
          hit   = 1'b1;
          cause = CAUSE_EXPOSURE_INDEX;
        end else if (beat_in_line == 0 && int'(exposure) != expect_exposure) begin
          hit   = 1'b1;
          cause = CAUSE_LINE_ORDER;
        end else if (int'(exposure) != expect_exposure) begin
          hit   = 1'b1;
          cause = CAUSE_EXPOSURE_INDEX;
        end else if (stream[i].last != (beat_in_line == beats - 1)) begin
          hit   = 1'b1;
          cause = CAUSE_LINE_LENGTH;
        end else if (camera != frame_camera) begin
          hit   = 1'b1;
          cause = CAUSE_CAMERA_INDEX;
        end
      end
      if (hit) begin
        fault_beat     = i;
        fault.valid    = 1'b1;
        fault.cause    = cause;
        fault.camera   = frame_camera;
        fault.exposure = 2'(expect_exposure);
        fault.line     = row_t'(expect_line);
        return;
      end
      expect_frame = 1'b0;
      beat_in_line++;
      if (stream[i].last) begin
        beat_in_line = 0;
        pos++;
        if (pos == seq.size()) begin
          pos = 0;
          frame_index++;
          expect_frame = 1'b1;
        end
      end
    end
  endfunction

  // Position of a beat in the legal sequence, for faults that are not raised by a beat.
  function automatic line_ref_t line_at(input frame_c frame, input int unsigned beat_index);
    line_ref_t seq[$];
    legal_sequence(frame, seq);
    return seq[beat_index/frame.beats()];
  endfunction

  // CONTROL MODEL
  // Fills the context of an accepted frame at the accept pulse, counts frames
  // in flight, and runs the abort after a fault or on request.
  frame_c          pending_frame;
  frame_c          expected                                                   [$];
  stamp_t          stamp_q                                              [2];
  bit              start_cameras                                        [$];
  int unsigned     in_flight = 0;
  bit              enable_q = 1'b0;
  bit              abort_q = 1'b0;
  bit              abort_request = 1'b0;
  bit              auto_abort = 1'b1;
  int unsigned     abort_wait = 0;
  int unsigned     abort_min = ABORT_MIN;
  int unsigned     done_delay = 40;  // cycles from the eof beat to frame done
  int unsigned     abort_cycles = 0;
  int unsigned     aborts_done = 0;
  longint unsigned done_at                                                    [$];
  longint unsigned done_log                                                   [$];
  bit              done_ctx                                                   [$];
  int unsigned     starts_seen = 0;
  int unsigned     starts_accepted = 0;

  assign ctrl_align_stamp[0]   = stamp_q[0];
  assign ctrl_align_stamp[1]   = stamp_q[1];
  assign ctrl_align_enable     = enable_q && !abort_q;
  assign ctrl_all_abort        = abort_q;
  assign ctrl_align_hold_start = (in_flight >= 2);

  // A context that no frame in flight uses holds junk, so early reads show up.
  task automatic garble_context(input bit ctx);
    regs_all_frame[ctx].width     <= 12'(urand(4096));
    regs_all_frame[ctx].height    <= 12'(urand(4096));
    regs_all_frame[ctx].cfa       <= cfa_e'(urand(4));
    regs_all_frame[ctx].four_exposures <= 1'(urand(2));
    regs_align_cfg[ctx].d1        <= 5'(urand(32));
    regs_align_cfg[ctx].d2        <= 5'(urand(32));
    regs_align_cfg[ctx].d3        <= 5'(urand(32));
    regs_align_cfg[ctx].gap_limit <= 16'(urand(3));
  endtask

  // Each camera's entry differs in every field, so a stamp taken from the wrong one shows.
  task automatic next_stamps(input bit ctx, input logic [FRAME_TAG_W-1:0] tag);
    for (int unsigned c = 0; c < CAMERAS; c++) begin
      stamp_q[c].camera     <= 1'(c);
      stamp_q[c].tag        <= tag;
      stamp_q[c].ctx        <= ctx;
      stamp_q[c].bank       <= 5'(urand(32));
      stamp_q[c].ref_read   <= 1'(urand(2));
      stamp_q[c].ref_write  <= 1'(urand(2));
      stamp_q[c].no_history <= 1'(urand(2));
    end
  endtask

  always @(posedge clk) begin
    int unsigned flight_next;
    flight_next = in_flight;
    if (!rst_n) begin
      garble_context(1'b0);
      garble_context(1'b1);
      next_stamps(1'b0, '0);
      start_cameras.delete();
    end
    if (rst_n && align_ctrl_frame_start) begin
      starts_seen++;
      if (start_cameras.size() == 0) begin
        expect_true("frame start pulse with no flagged beat taken", 1'b0);
      end else begin
        bit want;
        want = start_cameras.pop_front();
        expect_true($sformatf("frame camera %0d, start beat camera %0d", align_ctrl_frame_camera,
                              want), align_ctrl_frame_camera == want);
      end
    end else if (rst_n) begin
      expect_true("frame camera pulse without a frame start", !align_ctrl_frame_camera);
    end
    if (verbose && align_ctrl_frame_start) begin
      $display("cycle %0d: frame start, accept %b", cycle, align_ctrl_frame_accept);
    end
    if (rst_n && align_ctrl_frame_start && align_ctrl_frame_accept) begin
      starts_accepted++;
      if (pending_frame == null) begin
        expect_true("frame accepted without a frame sent", 1'b0);
      end else begin
        stamp_t taken;
        taken = stamp_q[align_ctrl_frame_camera];
        expect_true($sformatf("accepted frame of camera %0d, sent camera %0d",
                              align_ctrl_frame_camera, pending_frame.camera),
                    align_ctrl_frame_camera == pending_frame.camera);
        pending_frame.stamp = taken;
        regs_all_frame[taken.ctx].width     <= 12'(pending_frame.width);
        regs_all_frame[taken.ctx].height    <= 12'(pending_frame.height);
        regs_align_cfg[taken.ctx].d1        <= 5'(pending_frame.d1);
        regs_align_cfg[taken.ctx].d2        <= 5'(pending_frame.d2);
        regs_align_cfg[taken.ctx].d3        <= pending_frame.four ? 5'(pending_frame.d3) : 5'(urand(32));
        regs_all_frame[taken.ctx].four_exposures <= pending_frame.four;
        regs_align_cfg[taken.ctx].gap_limit <= 16'(pending_frame.gap_limit);
        expected.push_back(pending_frame);
        pending_frame = null;
      end
      next_stamps(!stamp_q[0].ctx, stamp_q[0].tag + 1'b1);
      flight_next++;
    end

    while (done_at.size() != 0 && done_at[0] <= cycle) begin
      void'(done_at.pop_front());
      done_log.push_back(cycle);
      garble_context(done_ctx.pop_front());
      if (flight_next != 0) flight_next--;
    end

    if (rst_n && !abort_q && auto_abort && align_ctrl_fault.valid && abort_wait == 0) begin
      abort_wait = ABORT_DELAY;
    end
    if (!abort_q && abort_request) abort_wait = 1;
    if (abort_wait != 0) begin
      abort_wait--;
      if (abort_wait == 0) begin
        abort_q <= 1'b1;
        abort_cycles = 0;
      end
    end
    if (abort_q) begin
      abort_cycles++;
      if (abort_cycles >= abort_min && align_ctrl_idle) begin
        abort_q <= 1'b0;
        aborts_done++;
        flight_next = 0;
        expected.delete();
        done_at.delete();
        done_ctx.delete();
      end
    end
    in_flight <= flight_next;
  end

  // STREAM DRIVER
  // Shows the queued beats in order, each after its idle cycles, and logs the
  // cycle of every handshake since reset.
  beat_t           tx_q                   [$];
  beat_t           tx_shown;
  int unsigned     tx_idle = 0;
  int unsigned     tx_pushed = 0;
  longint unsigned tx_cycle               [$];
  logic            tx_starts_frame = 1'b0;
  logic            tx_ends_frame = 1'b0;
  int unsigned     starts_expected = 0;
  longint unsigned first_handshake = 0;

  always @(posedge clk) begin
    bit taken;
    taken = rst_n && s_axis_tvalid && s_axis_tready;
    if (taken) begin
      tx_cycle.push_back(cycle);
      if (first_handshake == 0) first_handshake = cycle;
      if (tx_shown.user[0] && (ctrl_align_enable || ctrl_all_abort)) begin
        starts_expected++;
        start_cameras.push_back(tx_shown.user[3]);
      end
    end
    if (taken || !s_axis_tvalid) begin
      if (tx_q.size() != 0 && tx_idle >= tx_q[0].gap) begin
        tx_shown = tx_q.pop_front();
        tx_idle  = 0;
        s_axis_tvalid   <= 1'b1;
        s_axis_tdata    <= tx_shown.data;
        s_axis_tuser    <= tx_shown.user;
        s_axis_tlast    <= tx_shown.last;
        tx_starts_frame <= tx_shown.starts_frame;
        tx_ends_frame   <= tx_shown.ends_frame;
      end else begin
        if (tx_q.size() != 0) tx_idle++;
        s_axis_tvalid   <= 1'b0;
        tx_starts_frame <= 1'b0;
        tx_ends_frame   <= 1'b0;
      end
    end
  end

  // Returns with a few beats still queued, so the next stream follows without a gap.
  task automatic send_stream(ref beat_t stream[$], output int unsigned base);
    base = tx_pushed;
    foreach (stream[i]) tx_q.push_back(stream[i]);
    tx_pushed += stream.size();
    while (tx_q.size() > 4) @(posedge clk);
  endtask

  task automatic wait_sent();
    while (tx_cycle.size() < tx_pushed) @(posedge clk);
  endtask

  // INPUT MONITOR
  // Counts idle cycles inside frames and cycles with tready low.
  bit              in_frame = 1'b0;
  int unsigned     idle_run = 0;
  int unsigned     gap_limit_now = 0;
  longint unsigned gap_violation = 0;
  int unsigned     tready_low = 0;
  bit              watch_tready = 1'b0;

  always @(posedge clk) begin
    if (rst_n && watch_tready && !s_axis_tready) tready_low++;
    if (abort_q) begin
      in_frame = 1'b0;
      idle_run = 0;
    end else if (s_axis_tvalid && s_axis_tready) begin
      idle_run = 0;
      if (tx_starts_frame) in_frame = 1'b1;
      if (tx_ends_frame) in_frame = 1'b0;
    end else if (in_frame && s_axis_tready && !s_axis_tvalid) begin
      idle_run++;
      if (gap_limit_now != 0 && idle_run == gap_limit_now + 1 && gap_violation == 0) begin
        gap_violation = cycle;
      end
    end else begin
      idle_run = 0;
    end
  end

  // FAULT MONITOR
  fault_t          faults                  [$];
  longint unsigned fault_cycles            [$];
  int unsigned     tready_low_at_fault = 0;

  always @(posedge clk) begin
    if (rst_n && align_ctrl_fault.valid) begin
      if (verbose) begin
        $display("cycle %0d: fault cause %0d exposure %0d line %0d", cycle, align_ctrl_fault.cause,
                 align_ctrl_fault.exposure, align_ctrl_fault.line);
      end
      if (faults.size() == 0) tready_low_at_fault = tready_low;
      faults.push_back(align_ctrl_fault);
      fault_cycles.push_back(cycle);
    end
  end

  // POOL OCCUPANCY
  // Read from inside the aligner for the budget figures only, never for an expected value.
  int unsigned held_now;
  int unsigned held_peak = 0;

  assign held_now = SLOTS - $countones(u_align.pool_free_mask) - 32'(u_align.pool_reserve_valid);

  always @(posedge clk) begin
    if (held_now > held_peak) held_peak = held_now;
  end

  // OUTPUT SCOREBOARD
  int unsigned     ready_percent = 100;
  int unsigned     ready_hold_low = 0;
  int unsigned     out_line = 0;
  int unsigned     out_beat = 0;
  int unsigned     beats_out = 0;
  int unsigned     frames_out = 0;
  longint unsigned corrected_total = 0;
  longint unsigned lost_total = 0;
  int              lost_beat = -1;  // beat whose lane 0 may carry an uncorrectable flip
  int unsigned     lost_seen = 0;
  int unsigned     lost_by_exposure[EXPOSURES];

  always @(posedge clk) begin
    if (rst_n) begin
      corrected_total += 64'(align_regs_corrected);
      lost_total += 64'(align_regs_uncorrectable);
    end

    if (rst_n && align_fe_valid && fe_align_ready) begin
      beats_out++;
      if (expected.size() == 0) begin
        expect_true("merged beat with no frame expected", 1'b0);
      end else begin
        frame_c frame;
        bit last_beat;
        bit last_line;
        frame     = expected[0];
        last_beat = (out_beat == frame.beats() - 1);
        last_line = (out_line == frame.height - 1);
        if (frame.checked) begin
          expect_true($sformatf("sof at line %0d beat %0d", out_line, out_beat),
                      align_fe_beat.mark.sof == (out_line == 0 && out_beat == 0));
          expect_true($sformatf("eol at line %0d beat %0d", out_line, out_beat),
                      align_fe_beat.mark.eol == last_beat);
          expect_true($sformatf("eof at line %0d beat %0d", out_line, out_beat),
                      align_fe_beat.mark.eof == (last_beat && last_line));
          expect_true($sformatf("stamp %h, expected %h", align_fe_beat.stamp, frame.stamp),
                      align_fe_beat.stamp == frame.stamp);
          for (int unsigned e = 0; e < EXPOSURES; e++) begin
            for (int unsigned lane = 0; lane < LANES; lane++) begin
              raw_px_t got;
              logic [11:0] want;
              got  = align_fe_beat.px[e][lane];
              want = (e < frame.exposures()) ? frame.px(e, out_line, 2 * out_beat + lane) : '0;
              if (got.flag && lane == 0 && int'(out_beat) == lost_beat
                  && got.value == (want ^ 12'h3)) begin
                lost_seen++;
                lost_by_exposure[e]++;
              end else begin
                expect_true($sformatf(
                            "line %0d beat %0d exposure %0d lane %0d: %b/%h, expected %h",
                            out_line,
                            out_beat,
                            e,
                            lane,
                            got.flag,
                            got.value,
                            want
                            ), !got.flag && got.value == want);
              end
            end
          end
        end
        if (verbose && align_fe_beat.mark.eol) begin
          $display("cycle %0d: merged line %0d of %0d out, marks %b", cycle, out_line,
                   frame.height, align_fe_beat.mark);
        end
        out_beat++;
        if (last_beat) begin
          out_beat = 0;
          out_line++;
          if (last_line || align_fe_beat.mark.eof) begin
            out_line = 0;
            frames_out++;
            done_at.push_back(cycle + 64'(done_delay));
            done_ctx.push_back(frame.stamp.ctx);
            void'(expected.pop_front());
          end
        end
      end
    end
    if (abort_q) begin
      out_line = 0;
      out_beat = 0;
    end

    if (ready_hold_low != 0) begin
      ready_hold_low--;
      fe_align_ready <= 1'b0;
    end else begin
      fe_align_ready <= (urand(100) < ready_percent);
    end
  end

  // SEQUENCES
  // The first assignment is an edge, so the asynchronous reset acts at time 0.
  task automatic reset_dut();
    rst_n = 1'b0;
    enable_q <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    enable_q <= 1'b1;
    @(posedge clk);
  endtask

  // Sends frames back to back: the next frame's context is filled at its accept.
  task automatic send_frame(input frame_c frame, input mutation_t mutation, input bit with_sof);
    beat_t stream[$];
    int unsigned gap_beat;
    int unsigned base;
    build_stream(frame, mutation, with_sof, stream, gap_beat);
    pending_frame = frame;
    gap_limit_now = frame.gap_limit;
    send_stream(stream, base);
  endtask

  task automatic drain(input string what);
    int unsigned waited;
    waited = 0;
    while ((expected.size() != 0 || in_flight != 0 || abort_q || !align_ctrl_idle)
           && waited < DRAIN_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    expect_true(
      $sformatf(
      "%s: drained (%0d frames still expected, %0d in flight)", what, expected.size(), in_flight),
      waited < DRAIN_TIMEOUT);
  endtask

  task automatic wait_abort_done(input int unsigned aborts_earlier);
    int unsigned waited;
    waited = 0;
    while (aborts_done == aborts_earlier && waited < DRAIN_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    expect_true("abort completed", waited < DRAIN_TIMEOUT);
    repeat (4) @(posedge clk);
  endtask

  task automatic expect_no_faults(input string what);
    expect_true($sformatf(
                "%s: %0d unexpected faults (first cause %0d)",
                what,
                faults.size(),
                (faults.size() != 0) ? faults[0].cause : 0
                ), faults.size() == 0);
  endtask

  task automatic clean_frame(input string what);
    frame_c frame;
    frame = new(64, 16, 1, 3, 0);
    send_frame(frame, NO_MUTATION, 1'b1);
    wait_sent();
    drain(what);
    expect_no_faults(what);
  endtask

  // Every D2 from 0 to 16 with D1 at 0, D2 / 2 and D2.
  task automatic test_stagger(input bit full_rate);
    int unsigned frames;
    frames = 0;
    max_gap = full_rate ? 0 : 3;
    ready_percent = full_rate ? 100 : 70;
    watch_tready = full_rate;
    for (int unsigned d2 = 0; d2 <= MAX_STAGGER; d2++) begin
      int unsigned lags[$];
      lags = '{0, d2 / 2, d2};
      for (int unsigned i = 0; i < lags.size(); i++) begin
        frame_c frame;
        if (i != 0 && lags[i] == lags[i-1]) continue;
        frame = new(64 + 16 * urand(3), 16 + 2 * urand(3), lags[i], d2, full_rate ? 0 : 8);
        held_peak = 0;
        send_frame(frame, NO_MUTATION, 1'b1);
        if (full_rate) begin
          wait_sent();
          $display(
            "d1 %2d d2 %2d width %0d height %0d: %0d lines held at peak, 2 * d2 - d1 + 4 = %0d",
            lags[i], d2, frame.width, frame.height, held_peak, 2 * d2 - lags[i] + 4);
        end
        frames++;
      end
    end
    wait_sent();
    watch_tready = 1'b0;
    drain("stagger sweep");
    expect_no_faults("stagger sweep");
    expect_true($sformatf("%0d of %0d frames out", frames_out, frames), frames_out == frames);
    if (full_rate) begin
      expect_true($sformatf("tready low for %0d cycles at full rate", tready_low), tready_low == 0);
    end
    $display("stagger sweep: %0d frames, %0d beats out, tready low %0d cycles", frames, beats_out,
             tready_low);
  endtask

  // Full rate at 3840 wide with D2 = 16: tready must stay high from the first beat to the last.
  task automatic test_throughput();
    int unsigned lags[3] = '{0, 8, 16};
    longint unsigned last_handshake;
    max_gap = 0;
    ready_percent = 100;
    first_handshake = 0;
    watch_tready = 1'b1;
    for (int unsigned i = 0; i < 3; i++) begin
      held_peak = 0;
      for (int unsigned copy = 0; copy < 2; copy++) begin
        frame_c frame;
        frame = new(3840, 40, lags[i], 16, 0);
        send_frame(frame, NO_MUTATION, 1'b1);
      end
      wait_sent();
      $display("throughput d1 %2d d2 16: %0d lines held at peak", lags[i], held_peak);
    end
    wait_sent();
    watch_tready   = 1'b0;
    last_handshake = tx_cycle[tx_cycle.size()-1];
    drain("throughput");
    expect_no_faults("throughput");
    expect_true($sformatf("%0d frames out", frames_out), frames_out == 6);
    expect_true($sformatf("tready low for %0d cycles", tready_low), tready_low == 0);
    $display("throughput: %0d beats in over %0d cycles, tready low %0d cycles", 6 * 120 * 1920,
             last_handshake - first_handshake + 1, tready_low);
  endtask

  // Frames that finish late hold the third frame start off with tready low.
  task automatic test_hold();
    frame_c frames[3];
    longint unsigned done_cycle;
    longint unsigned start_cycle;
    max_gap = 0;
    ready_percent = 100;
    done_delay = 3000;
    watch_tready = 1'b1;
    tready_low = 0;
    foreach (frames[i]) begin
      frames[i] = new(64, 16, 0, 2, 0);
      send_frame(frames[i], NO_MUTATION, 1'b1);
    end
    wait_sent();
    watch_tready = 1'b0;
    drain("hold");
    done_delay = 40;
    expect_no_faults("hold");
    expect_true($sformatf("%0d frames out", frames_out), frames_out == 3);
    start_cycle = tx_cycle[2*frames[0].beats()*frames[0].exposures()*frames[0].height];
    done_cycle  = done_log[0];
    expect_true(
      $sformatf(
      "third frame start taken at cycle %0d, first frame done at %0d", start_cycle, done_cycle),
      start_cycle > done_cycle);
    expect_true($sformatf("tready low for %0d cycles while two frames were in flight", tready_low),
                tready_low > 0);
    $display("hold: third frame start waited %0d cycles", tready_low);
  endtask

  // A line without the flag after the last beat of the second frame in flight
  // is not held back with the frame starts. It is taken at once and faults.
  task automatic test_hold_stray();
    frame_c frames[2];
    beat_t stream[$];
    int unsigned base;
    int unsigned aborts_before;
    int unsigned accepts_before;
    longint unsigned last_cycle;
    longint unsigned stray_cycle;
    max_gap = 0;
    ready_percent = 100;
    done_delay = 3000;
    faults.delete();
    fault_cycles.delete();
    done_log.delete();
    aborts_before  = aborts_done;
    accepts_before = starts_accepted;
    foreach (frames[i]) begin
      frames[i] = new(64, 16, 0, 2, 0);
      send_frame(frames[i], NO_MUTATION, 1'b1);
    end
    for (int unsigned index = 0; index < frames[0].beats(); index++) begin
      stream.push_back(make_beat(frames[0], '{exposure: 0, line: 0}, index, 1'b0));
    end
    send_stream(stream, base);
    wait_abort_done(aborts_before);
    wait_sent();
    done_delay  = 40;

    last_cycle  = tx_cycle[base-1];
    stray_cycle = tx_cycle[base];
    expect_true($sformatf("hold stray: %0d frames accepted", starts_accepted - accepts_before),
                starts_accepted - accepts_before == 2);
    expect_true($sformatf(
                "hold stray: stray beat taken %0d cycles after the last frame beat",
                stray_cycle - last_cycle
                ), stray_cycle - last_cycle <= 2);
    expect_true($sformatf(
                "hold stray: stray beat taken at cycle %0d, first frame done at %0d",
                stray_cycle,
                (done_log.size() != 0) ? done_log[0] : 0
                ), done_log.size() == 0 || done_log[0] > stray_cycle);
    expect_true($sformatf("hold stray: %0d faults raised", faults.size()), faults.size() == 1);
    if (faults.size() != 0) begin
      expect_true($sformatf(
                  "hold stray: cause %0d exposure %0d line %0d",
                  faults[0].cause,
                  faults[0].exposure,
                  faults[0].line
                  ),
                  faults[0].cause == CAUSE_FRAME_START && faults[0].exposure == '0
                  && faults[0].line == '0);
      expect_true($sformatf(
                  "hold stray: fault %0d cycles after the stray beat", fault_cycles[0] - stray_cycle
                  ), fault_cycles[0] == stray_cycle + 1);
    end
    $display("hold stray: taken %0d cycles after the last frame beat, fault latency %0d",
             stray_cycle - last_cycle,
             (fault_cycles.size() != 0) ? fault_cycles[0] - stray_cycle : 0);
    faults.delete();
    starts_seen = starts_expected;
    clean_frame("after the stray line");
  endtask

  // A downstream stall at full rate, 3840 wide, at the pool's peak: D1 = 0 and D2 = 16 with three
  // exposures, D1 = D2 = 0 and D3 = 16 with four. It shows how long the spare slots last.
  task automatic test_stall(input int unsigned stall, input bit four);
    frame_c frame;
    string name;
    name = four ? "four-exposure stall" : "stall";
    max_gap = 0;
    ready_percent = 100;
    watch_tready = 1'b1;
    tready_low = 0;
    if (four) frame = four_frame(3840, 40, 0, 0, 16, 0);
    else frame = new(3840, 40, 0, 16, 0);
    fork
      begin
        send_frame(frame, NO_MUTATION, 1'b1);
        wait_sent();
      end
      begin
        // Stall from the first beat of merged line 20, the worst point.
        while (!(align_fe_valid && fe_align_ready && out_line == 20)) @(posedge clk);
        ready_hold_low = stall;
      end
    join
    watch_tready = 1'b0;
    drain(name);
    expect_no_faults(name);
    expect_true($sformatf("%0d frames out", frames_out), frames_out == 1);
    $display("%s of %0d cycles: tready low %0d cycles", name, stall, tready_low);
  endtask

  // The output held off until the pool is full: tready must drop and nothing may be lost.
  task automatic test_backpressure();
    frame_c frame;
    int unsigned low_before;
    max_gap = 1;
    ready_percent = 100;
    watch_tready = 1'b1;
    frame = new(64, 48, 0, 16, 0);
    fork
      begin
        send_frame(frame, NO_MUTATION, 1'b1);
        wait_sent();
      end
      begin
        repeat (3000) @(posedge clk);
        ready_hold_low = 6000;
      end
    join
    drain("backpressure hold");
    low_before = tready_low;
    expect_true($sformatf("tready low for %0d cycles while the output was held", tready_low),
                tready_low > 0);
    ready_percent = 20;
    frame = new(128, 32, 4, 16, 0);
    send_frame(frame, NO_MUTATION, 1'b1);
    frame = new(64, 32, 16, 16, 0);
    send_frame(frame, NO_MUTATION, 1'b1);
    wait_sent();
    drain("backpressure random");
    watch_tready = 1'b0;
    expect_no_faults("backpressure");
    expect_true($sformatf("%0d frames out", frames_out), frames_out == 3);
    $display("backpressure: tready low %0d cycles in the hold, %0d in the random run", low_before,
             tready_low - low_before);
  endtask

  bit lead_other_camera = 1'b0;  // leading frame of the other camera than the faulty one
  bit lead_other_mode = 1'b0;  // leading frame of the other exposure mode

  // Runs one stream with a planted error, checks the fault, the abort and a clean restart.
  task automatic fault_case(input string name, input frame_c frame, input mutation_t mutation,
                            input bit leading_frame, input fault_t want_fault, input int want_beat,
                            input bit gap_fault);
    frame_c frames[$];
    int unsigned gap_beat;
    int unsigned aborts_before;
    int unsigned starts_before;
    int unsigned accepts_before;
    int unsigned accepts_want;
    int unsigned mutated_first;
    longint unsigned reference;
    fault_t ref_fault;
    int ref_beat;
    frame_c lead;
    beat_t stream[$];
    int unsigned base;

    faults.delete();
    fault_cycles.delete();
    gap_violation  = 0;
    aborts_before  = aborts_done;
    starts_before  = starts_expected;
    accepts_before = starts_accepted;
    accepts_want   = 0;
    if (leading_frame) begin
      lead = new(frame.width, frame.height, frame.d1, frame.d2, frame.gap_limit);
      lead.camera = lead_other_camera ? !frame.camera : frame.camera;
      if (frame.four != lead_other_mode) lead.make_four(frame.four ? frame.d3 : frame.d2 + 2);
      build_stream(lead, NO_MUTATION, 1'b1, stream, gap_beat);
      frames.push_back(lead);
      accepts_want++;
    end
    mutated_first = stream.size();
    build_stream(frame, mutation, mutation.kind != MUT_SOF_MISSING, stream, gap_beat);
    frames.push_back(frame);
    frame.checked = 1'b0;

    if (!gap_fault && want_beat < 0) begin
      reference_fault(stream, frames, ref_beat, ref_fault);
    end else begin
      ref_beat  = want_beat;
      ref_fault = want_fault;
    end
    if (gap_fault) begin
      line_ref_t at;
      at = line_at(frame, gap_beat - (leading_frame ? lead.beats() * lead.exposures() * lead.height : 0));
      ref_fault.valid = 1'b1;
      ref_fault.cause = CAUSE_BEAT_GAP;
      ref_fault.camera = frame.camera;
      ref_fault.exposure = 2'(at.exposure);
      ref_fault.line = row_t'(at.line);
    end
    expect_true($sformatf("%s: the reference finds a fault", name), ref_fault.valid);
    if (mutation.kind != MUT_SOF_MISSING && (gap_fault || ref_beat != int'(mutated_first))) begin
      accepts_want++;
    end

    if (leading_frame) pending_frame = lead;
    else pending_frame = frame;
    gap_limit_now = frame.gap_limit;
    fork
      send_stream(stream, base);
      begin
        if (leading_frame) begin
          while (starts_accepted == accepts_before) @(posedge clk);
          @(posedge clk);
          pending_frame = frame;
        end
      end
    join
    wait_abort_done(aborts_before);
    wait_sent();

    expect_true($sformatf("%s: one fault raised, saw %0d", name, faults.size()),
                faults.size() == 1);
    if (faults.size() != 0) begin
      expect_true($sformatf(
                  "%s: cause %0d exposure %0d line %0d camera %0d, expected %0d %0d %0d %0d",
                  name,
                  faults[0].cause,
                  faults[0].exposure,
                  faults[0].line,
                  faults[0].camera,
                  ref_fault.cause,
                  ref_fault.exposure,
                  ref_fault.line,
                  ref_fault.camera
                  ),
                  faults[0].cause == ref_fault.cause && faults[0].exposure == ref_fault.exposure
                  && faults[0].line == ref_fault.line && faults[0].camera == ref_fault.camera);
      reference = gap_fault ? gap_violation : tx_cycle[base+ref_beat];
      expect_true($sformatf(
                  "%s: fault %0d cycles after the offending %s",
                  name,
                  fault_cycles[0] - reference,
                  gap_fault ? "idle cycle" : "beat"
                  ),
                  reference != 0 && fault_cycles[0] > reference
                  && fault_cycles[0] - reference <= 64'(FAULT_LATENCY_MAX));
      $display("%s: cause %0d exposure %0d line %0d latency %0d", name, faults[0].cause,
               faults[0].exposure, faults[0].line, fault_cycles[0] - reference);
    end
    expect_true($sformatf(
                "%s: %0d frame starts reported, %0d sent",
                name,
                starts_seen - starts_before,
                starts_expected - starts_before
                ), starts_seen - starts_before == starts_expected - starts_before);
    expect_true(
      $sformatf(
      "%s: %0d frames accepted, expected %0d", name, starts_accepted - accepts_before, accepts_want
      ), starts_accepted - accepts_before == accepts_want);
    starts_seen = starts_expected;
    faults.delete();
    clean_frame({name, " restart"});
  endtask

  task automatic test_faults();
    frame_c frame;
    line_ref_t seq[$];
    ready_percent = 100;

    // Idle runs of exactly the limit, inside lines and between them, are legal.
    max_gap = 0;
    for (int unsigned limit = 1; limit <= 12; limit += 11) begin
      for (int unsigned beat = 0; beat <= 1; beat++) begin
        frame = new(64, 16, 2, 5, limit);
        send_frame(frame, '{kind: MUT_GAP_LIMIT, target: 0, beat: beat}, 1'b1);
        wait_sent();
        drain($sformatf("idle runs of %0d", limit));
        expect_no_faults($sformatf("idle runs of %0d at beat %0d", limit, beat));
      end
    end

    // The settings of the first line are loaded a few beats into it.
    frame = new(64, 16, 2, 5, 1);
    fault_case("short first line", frame, '{kind: MUT_SHORT, target: 0, beat: 1}, 1'b0, '0, -1,
               1'b0);
    frame = new(64, 16, 2, 5, 1);
    fault_case("gap after frame start", frame, '{kind: MUT_GAP_MID, target: 0, beat: 1}, 1'b0,
               '0, 0, 1'b1);

    max_gap = 2;
    for (int unsigned e = 0; e < 3; e++) begin
      int unsigned target;
      int unsigned swap_target;
      mutation_e kinds[] = '{
        MUT_SHORT,
        MUT_LONG,
        MUT_DROP,
        MUT_REPEAT,
        MUT_INDEX3_START,
        MUT_INDEX3_MID,
        MUT_INDEX_CHANGE,
        MUT_SOF_START,
        MUT_SOF_MID
      };
      string names[] = '{
        "short line",
        "long line",
        "dropped line",
        "repeated line",
        "index 3 at line start",
        "index 3 in line",
        "index change in line",
        "frame start at line start",
        "frame start in line"
      };
      frame = new(64, 16, 2, 5, 12);
      legal_sequence(frame, seq);
      target = 0;
      for (int unsigned k = 0; k < seq.size(); k++) begin
        if (seq[k].exposure == e && seq[k].line == 7) target = k;
      end
      foreach (kinds[i]) begin
        frame = new(64, 16, 2, 5, 12);
        fault_case($sformatf("%s e%0d", names[i], e), frame,
                   '{kind: kinds[i], target: target, beat: 5 + urand(20)}, 1'b0, '0, -1, 1'b0);
      end

      frame = new(64, 16, 2, 5, 12);
      fault_case($sformatf("one-beat line e%0d", e), frame,
                 '{kind: MUT_SHORT, target: target, beat: 0}, 1'b0, '0, -1, 1'b0);

      // Swap the line with the one after it, so the expected exposure arrives late.
      frame = new(64, 16, 2, 5, 12);
      swap_target = target;
      fault_case($sformatf("swapped lines e%0d", e), frame,
                 '{kind: MUT_SWAP, target: swap_target, beat: 0}, 1'b0, '0, -1, 1'b0);

      frame = new(64, 16, 2, 5, 12);
      fault_case($sformatf("gap in line e%0d", e), frame,
                 '{kind: MUT_GAP_MID, target: target, beat: 3 + urand(20)}, 1'b0, '0, 0, 1'b1);
      frame = new(64, 16, 2, 5, 12);
      fault_case($sformatf("gap before line e%0d", e), frame,
                 '{kind: MUT_GAP_START, target: target, beat: 0}, 1'b0, '0, 0, 1'b1);
    end

    frame = new(64, 16, 2, 5, 12);
    fault_case("missing frame start", frame, '{kind: MUT_SOF_MISSING, target: 0, beat: 0}, 1'b1,
               '0, -1, 1'b0);
    frame = new(64, 16, 0, 0, 12);
    fault_case("frame start with index 1", frame, '{kind: MUT_INDEX_CHANGE, target: 0, beat: 0},
               1'b0, '0, -1, 1'b0);

    // A flagged beat of exposure 1, 2 or 3 where a frame must start, first
    // before any frame and then after the last beat of one.
    for (int unsigned lead = 0; lead <= 1; lead++) begin
      for (int unsigned index = 1; index <= 3; index++) begin
        fault_t want;
        int unsigned want_beat;
        string where;
        if (lead != 0) where = "after a frame";
        else where = "first frame";
        want       = '0;
        want.valid = 1'b1;
        want.cause = CAUSE_FRAME_START;
        frame      = new(64, 16, 1, 3, 12);
        want_beat  = lead * frame.exposures() * frame.height * frame.beats();
        fault_case($sformatf("misplaced frame start, index %0d, %s", index, where), frame,
                   '{kind: MUT_START_INDEX, target: 0, beat: index}, lead != 0, want, want_beat,
                   1'b0);
      end
    end
  endtask

  // Frames of camera 1 first, then of cameras 0, 1, 0 back to back, each with its own stamp.
  task automatic test_camera_stamps();
    bit order[] = '{1'b1, 1'b0, 1'b1, 1'b0, 1'b0, 1'b1, 1'b1};
    frame_c sent[$];
    max_gap = 1;
    ready_percent = 80;
    foreach (order[i]) begin
      frame_c frame;
      frame = new(64, 12 + urand(8), urand(3), 3 + urand(4), 0);
      frame.camera = order[i];
      sent.push_back(frame);
      send_frame(frame, NO_MUTATION, 1'b1);
    end
    wait_sent();
    drain("camera stamps");
    expect_no_faults("camera stamps");
    expect_true($sformatf("camera stamps: %0d of %0d frames out", frames_out, order.size()),
                frames_out == order.size());
    foreach (sent[i]) begin
      expect_true($sformatf("frame %0d of camera %0d took the stamp of camera %0d", i,
                            sent[i].camera, sent[i].stamp.camera),
                  sent[i].stamp.camera == sent[i].camera);
    end
    $display("camera stamps: %0d frames, %0d beats out", frames_out, beats_out);
  endtask

  // A beat whose camera differs from its frame's, alone and together with another fault.
  typedef struct {
    string       name;
    bit          camera;
    int unsigned d1;
    int unsigned d2;
    mutation_t   mutation;
    bit          leading_frame;  // a clean frame of the other camera goes first
    fault_t      want_fault;
    int          want_beat;
    bit          gap_fault;
  } camera_case_t;

  task automatic test_camera_faults();
    camera_case_t cases[$];
    bit switch_order[] = '{1'b0, 1'b1, 1'b1, 1'b0};
    frame_c frame;
    line_ref_t seq[$];
    ready_percent = 100;
    max_gap = 2;

    for (int unsigned camera = 0; camera < CAMERAS; camera++) begin
      frame = new(64, 16, 2, 5, 12);
      legal_sequence(frame, seq);
      for (int unsigned e = 0; e < 3; e++) begin
        int unsigned target;
        string tail;
        target = 0;
        for (int unsigned k = 0; k < seq.size(); k++) begin
          if (seq[k].exposure == e && seq[k].line == 7) target = k;
        end
        tail = $sformatf("e%0d camera %0d", e, camera);
        cases.push_back('{{"camera change in line ", tail}, camera, 2, 5,
                          '{MUT_CAMERA, target, 5 + urand(20)}, 0, '0, -1, 0});
        cases.push_back('{{"camera change at line end ", tail}, camera, 2, 5,
                          '{MUT_CAMERA, target, 31}, 0, '0, -1, 0});
        cases.push_back('{{"camera change at line start ", tail}, camera, 2, 5,
                          '{MUT_CAMERA, target, 0}, 0, '0, -1, 0});
        cases.push_back('{{"camera change on a short line end ", tail}, camera, 2, 5,
                          '{MUT_CAMERA_SHORT, target, 5 + urand(20)}, 0, '0, -1, 0});
        cases.push_back('{{"camera and exposure change in line ", tail}, camera, 2, 5,
                          '{MUT_CAMERA_INDEX, target, 5 + urand(20)}, 0, '0, -1, 0});
        cases.push_back('{{"camera and exposure change at line start ", tail}, camera, 2, 5,
                          '{MUT_CAMERA_INDEX, target, 0}, 0, '0, -1, 0});
        cases.push_back('{{"frame start of the other camera in line ", tail}, camera, 2, 5,
                          '{MUT_CAMERA_SOF, target, 5 + urand(20)}, 0, '0, -1, 0});

        // Faults of other causes still name the frame's camera.
        cases.push_back('{{"short line ", tail}, camera, 2, 5,
                          '{MUT_SHORT, target, 5 + urand(20)}, 0, '0, -1, 0});
        cases.push_back('{{"gap in line ", tail}, camera, 2, 5,
                          '{MUT_GAP_MID, target, 3 + urand(20)}, 0, '0, 0, 1});
      end
      cases.push_back('{$sformatf("camera change on the second beat, camera %0d", camera), camera,
                        0, 0, '{MUT_CAMERA, 0, 1}, 0, '0, -1, 0});
    end

    // Without a frame being received, a fault names the camera of its beat.
    for (int unsigned lead = 0; lead <= 1; lead++) begin
      for (int unsigned camera = 0; camera < CAMERAS; camera++) begin
        fault_t want;
        want        = '0;
        want.valid  = 1'b1;
        want.cause  = CAUSE_FRAME_START;
        want.camera = 1'(camera);
        cases.push_back('{$sformatf("misplaced frame start of camera %0d, %s", camera,
                                    (lead != 0) ? "after a frame of the other camera" :
                                    "first frame"), camera, 1, 3,
                          '{MUT_START_INDEX, 0, 2}, lead != 0, want,
                          lead * 3 * 16 * 32, 0});
      end
    end

    foreach (cases[i]) begin
      frame = new(64, 16, cases[i].d1, cases[i].d2, 12);
      frame.camera = cases[i].camera;
      lead_other_camera = 1'b1;
      fault_case(cases[i].name, frame, cases[i].mutation, cases[i].leading_frame,
                 cases[i].want_fault, cases[i].want_beat, cases[i].gap_fault);
      lead_other_camera = 1'b0;
    end

    // A frame of the other camera follows without a gap and is accepted.
    foreach (switch_order[k]) begin
      frame = new(64, 16, 1, 3, 12);
      frame.camera = switch_order[k];
      send_frame(frame, NO_MUTATION, 1'b1);
    end
    wait_sent();
    drain("camera switch between frames");
    expect_no_faults("camera switch between frames");
  endtask

  // The short exposure lags beyond the stagger depth: the pool fills with no
  // merged line to read, and the line start that needs the 58th slot overflows.
  task automatic test_deep_stagger();
    int unsigned cases[3][2] = '{'{0, 31}, '{1, 31}, '{2, 30}};
    max_gap = 1;
    ready_percent = 100;
    for (int unsigned i = 0; i < 3; i++) begin
      frame_c frame;
      line_ref_t seq[$];
      fault_t want;
      int unsigned beat_index;
      frame = new(64, 32, cases[i][0], cases[i][1], 0);
      legal_sequence(frame, seq);
      for (int unsigned k = 0; k < SLOTS; k++) begin
        expect_true("no exposure 2 line before the overflow", seq[k].exposure != 2);
      end
      want          = '0;
      want.valid    = 1'b1;
      want.cause    = CAUSE_POOL_OVERFLOW;
      want.exposure = 2'(seq[SLOTS].exposure);
      want.line     = row_t'(seq[SLOTS].line);
      beat_index    = SLOTS * frame.beats();
      watch_tready  = 1'b1;
      tready_low    = 0;
      fault_case($sformatf("overflow d1 %0d d2 %0d", cases[i][0], cases[i][1]), frame, NO_MUTATION,
                 1'b0, want, beat_index, 1'b0);
      watch_tready = 1'b0;
      // No merged line can be read, so no cycle is lost before the overflowing beat.
      expect_true($sformatf(
                  "overflow d1 %0d d2 %0d: tready low for %0d cycles before the fault",
                  cases[i][0],
                  cases[i][1],
                  tready_low_at_fault
                  ), tready_low_at_fault == 0);
    end

    // With D1 = 0 and D2 = 27 the 57th line is exposure 2 line 0, whose end makes
    // merged line 0 ready. From then on every line start without a slot finds a
    // readout ready or running, so the input waits and nothing overflows.
    begin
      frame_c frame;
      faults.delete();
      watch_tready = 1'b1;
      tready_low = 0;
      frame = new(64, 32, 0, 27, 0);
      send_frame(frame, NO_MUTATION, 1'b1);
      wait_sent();
      watch_tready = 1'b0;
      drain("full pool with a merged line ready");
      expect_no_faults("full pool with a merged line ready");
      expect_true($sformatf("tready low for %0d cycles with the pool full", tready_low),
                  tready_low > 0);
      $display("full pool, d1 0 d2 27: no fault, tready low %0d cycles", tready_low);
    end
  endtask

  // Flips in pool words: single and adjacent doubles are corrected and counted,
  // two flips in one codeword pass the pixel on flagged, as read.
  task automatic test_flips();
    frame_c frame;
    int unsigned addr[4];
    int armed;
    longint unsigned flipped;
    max_gap = 1;
    ready_percent = 90;
    dv_ram_clear();
    addr[0] = 1 + urand(8);
    addr[1] = 10 + urand(8);
    addr[2] = 20 + urand(4);
    addr[3] = 26 + urand(4);
    armed   = 0;
    armed += dv_ram_inject("u_align.g_slot[", addr[0], urand(36));
    armed += dv_ram_inject("u_align.g_slot[", addr[1], 2 * 7);
    armed += dv_ram_inject("u_align.g_slot[", addr[1], 2 * 7 + 1);
    armed += dv_ram_inject("u_align.g_slot[", addr[2], 2 * 4 + 1);
    armed += dv_ram_inject("u_align.g_slot[", addr[2], 2 * 5);
    armed += dv_ram_inject("u_align.g_slot[", addr[3], 0);
    expect_true($sformatf("flips armed in %0d macros", armed), armed == 6 * SLOTS);
    frame = new(64, 24, 2, 4, 0);
    send_frame(frame, NO_MUTATION, 1'b1);
    wait_sent();
    drain("correctable flips");
    flipped = dv_ram_flipped_bits();
    expect_true($sformatf("%0d bits flipped", flipped), flipped >= 6);
    expect_true($sformatf("%0d pixels corrected for %0d flipped bits", corrected_total, flipped),
                corrected_total == flipped);
    expect_true($sformatf("%0d pixels uncorrectable", lost_total), lost_total == 0);
    $display("flips: %0d bits flipped, %0d pixels corrected", flipped, corrected_total);

    // Codeword A positions 3 and 5 hold data bits 0 and 1.
    dv_ram_clear();
    corrected_total = 0;
    lost_beat = 13;
    void'(dv_ram_inject("u_align.g_slot[", lost_beat, 2 * 3));
    void'(dv_ram_inject("u_align.g_slot[", lost_beat, 2 * 5));
    frame = new(64, 24, 0, 6, 0);
    send_frame(frame, NO_MUTATION, 1'b1);
    wait_sent();
    drain("uncorrectable flips");
    flipped = dv_ram_flipped_bits();
    expect_true($sformatf("%0d pairs flipped", flipped / 2), flipped >= 2 && flipped % 2 == 0);
    expect_true($sformatf("%0d flagged pixels seen, %0d counted", lost_seen, lost_total),
                64'(lost_seen) == lost_total && lost_total == flipped / 2);
    expect_true($sformatf("%0d pixels corrected", corrected_total), corrected_total == 0);
    $display("flips: %0d double flips in one codeword, %0d pixels flagged", flipped / 2, lost_seen);
    lost_beat = -1;
    dv_ram_clear();
    expect_no_faults("flips");
  endtask

  // Abort in mid-frame, frame starts during the abort, and a disabled stream.
  task automatic test_abort();
    frame_c frame;
    int unsigned aborts_before;
    int unsigned accepts_before;
    int unsigned out_before;
    beat_t stream[$];
    int unsigned gap_beat;
    int unsigned base;
    max_gap = 1;
    ready_percent = 100;

    aborts_before = aborts_done;
    accepts_before = starts_accepted;
    frame = new(64, 16, 2, 6, 0);
    frame.checked = 1'b0;
    stream.delete();
    build_stream(frame, NO_MUTATION, 1'b1, stream, gap_beat);
    pending_frame = frame;
    fork
      begin
        send_stream(stream, base);
        wait_sent();
      end
      begin
        repeat (800) @(posedge clk);
        abort_request <= 1'b1;
        @(posedge clk);
        while (!abort_q) @(posedge clk);
        abort_request <= 1'b0;
        repeat (3) @(posedge clk);
        expect_true("tready high during abort", s_axis_tready);
      end
    join
    wait_abort_done(aborts_before);
    expect_true("idle after abort", align_ctrl_idle);
    expect_true("one frame accepted before the abort", starts_accepted - accepts_before == 1);

    // Frame-start beats during an abort are reported and never accepted.
    aborts_before = aborts_done;
    accepts_before = starts_accepted;
    abort_min = 64;
    abort_request <= 1'b1;
    while (!abort_q) @(posedge clk);
    abort_request <= 1'b0;
    frame = new(64, 16, 0, 2, 0);
    pending_frame = frame;
    stream.delete();
    for (int unsigned i = 0; i < 6; i++) begin
      stream.push_back(make_beat(frame, '{exposure: 0, line: 0}, 0, 1'b1));
    end
    send_stream(stream, base);
    wait_sent();
    wait_abort_done(aborts_before);
    abort_min = ABORT_MIN;
    expect_true($sformatf(
                "%0d frame starts reported during the abort, %0d sent", starts_seen, starts_expected
                ), starts_seen == starts_expected);
    expect_true("no frame accepted during the abort", starts_accepted == accepts_before);
    pending_frame = null;

    // The tail of a frame after the abort is discarded without a fault.
    stream.delete();
    build_stream(frame, NO_MUTATION, 1'b0, stream, gap_beat);
    send_stream(stream, base);
    wait_sent();
    repeat (20) @(posedge clk);
    expect_no_faults("tail after abort");
    clean_frame("after abort");

    // Disabled: everything is discarded, tready stays high, nothing is reported.
    enable_q <= 1'b0;
    @(posedge clk);
    out_before = beats_out;
    accepts_before = starts_accepted;
    watch_tready = 1'b1;
    tready_low = 0;
    frame = new(64, 16, 1, 3, 0);
    stream.delete();
    build_stream(frame, NO_MUTATION, 1'b1, stream, gap_beat);
    send_stream(stream, base);
    wait_sent();
    repeat (200) @(posedge clk);
    watch_tready = 1'b0;
    expect_true("tready high while disabled", tready_low == 0);
    expect_true("no beats out while disabled", beats_out == out_before);
    expect_true("no frame start while disabled", starts_accepted == accepts_before);
    expect_true(
      $sformatf(
      "frame starts while disabled: %0d reported, %0d expected", starts_seen, starts_expected),
      starts_seen == starts_expected);
    expect_no_faults("disabled");
    enable_q <= 1'b1;
    @(posedge clk);
    clean_frame("enabled again");
  endtask

  // FOUR EXPOSURES
  function automatic frame_c four_frame(input int unsigned width, input int unsigned height,
                                        input int unsigned d1, input int unsigned d2,
                                        input int unsigned d3, input int unsigned gap_limit);
    frame_c frame;
    frame = new(width, height, d1, d2, gap_limit);
    frame.make_four(d3);
    return frame;
  endfunction

  // Stagger patterns up to D3 = 16 at full rate, each frame's peak against 3 * D3 - D1 - D2 + 6.
  task automatic test_four_stagger();
    int unsigned frames;
    int unsigned worst;
    frames = 0;
    worst = 0;
    max_gap = 0;
    ready_percent = 100;
    watch_tready = 1'b1;
    tready_low = 0;
    for (int unsigned d3 = 0; d3 <= MAX_STAGGER; d3 += 2) begin
      int unsigned lags[4][2];
      lags = '{'{0, 0}, '{d3 / 4, d3 / 2}, '{d3 / 2, d3 / 2}, '{d3, d3}};
      for (int unsigned i = 0; i < 4; i++) begin
        frame_c frame;
        int unsigned budget;
        if (i != 0 && lags[i] == lags[i-1]) continue;
        frame = four_frame(64 + 16 * urand(3), d3 + 8 + 2 * urand(3), lags[i][0], lags[i][1], d3,
                           0);
        frame.camera = 1'(urand(2));
        held_peak = 0;
        send_frame(frame, NO_MUTATION, 1'b1);
        wait_sent();
        budget = 3 * d3 - lags[i][0] - lags[i][1] + 6;
        $display("d1 %2d d2 %2d d3 %2d width %0d height %0d: %0d lines held at peak, %0d allowed",
                 lags[i][0], lags[i][1], d3, frame.width, frame.height, held_peak, budget);
        expect_true($sformatf("d1 %0d d2 %0d d3 %0d: %0d lines held, %0d allowed", lags[i][0],
                              lags[i][1], d3, held_peak, budget), held_peak <= budget);
        if (held_peak > worst) worst = held_peak;
        frames++;
      end
    end
    wait_sent();
    watch_tready = 1'b0;
    drain("four-exposure stagger");
    expect_no_faults("four-exposure stagger");
    expect_true($sformatf("%0d of %0d frames out", frames_out, frames), frames_out == frames);
    expect_true($sformatf("tready low for %0d cycles at full rate", tready_low), tready_low == 0);
    $display("four-exposure stagger: %0d frames, %0d beats out, peak %0d lines, tready low %0d",
             frames, beats_out, worst, tready_low);
  endtask

  // The pool peak, D1 = D2 = 0 and D3 = 16, at full rate and then with the output held off.
  task automatic test_four_peak();
    frame_c frame;
    int unsigned low_before;
    max_gap = 0;
    ready_percent = 100;
    watch_tready = 1'b1;
    tready_low = 0;
    held_peak = 0;
    frame = four_frame(64, 40, 0, 0, 16, 0);
    send_frame(frame, NO_MUTATION, 1'b1);
    wait_sent();
    drain("four-exposure peak");
    expect_true($sformatf("peak of %0d lines, 54 allowed", held_peak), held_peak <= 54);
    expect_true($sformatf("tready low for %0d cycles at full rate", tready_low), tready_low == 0);
    $display("four-exposure peak: %0d lines held, tready low %0d cycles", held_peak, tready_low);

    max_gap = 1;
    held_peak = 0;
    frame = four_frame(64, 48, 0, 0, 16, 0);
    fork
      begin
        send_frame(frame, NO_MUTATION, 1'b1);
        wait_sent();
      end
      begin
        repeat (3000) @(posedge clk);
        ready_hold_low = 6000;
      end
    join
    drain("four-exposure backpressure hold");
    low_before = tready_low;
    expect_true($sformatf("tready low for %0d cycles while the output was held", tready_low),
                tready_low > 0);
    ready_percent = 20;
    frame = four_frame(96, 32, 0, 0, 16, 0);
    send_frame(frame, NO_MUTATION, 1'b1);
    frame = four_frame(64, 32, 2, 9, 16, 0);
    send_frame(frame, NO_MUTATION, 1'b1);
    wait_sent();
    drain("four-exposure backpressure random");
    watch_tready = 1'b0;
    expect_no_faults("four-exposure peak");
    expect_true($sformatf("%0d frames out", frames_out), frames_out == 4);
    expect_true($sformatf("pool peak of %0d lines under backpressure, %0d slots", held_peak, SLOTS),
                held_peak <= SLOTS);
    $display("four-exposure backpressure: tready low %0d cycles in the hold, %0d in the random run",
             low_before, tready_low - low_before);
  endtask

  // Frames of both modes back to back, each switch with lines of the frame before still held.
  int unsigned switches_held = 0;
  int unsigned switches_seen = 0;
  bit          mode_before = 1'b0;
  bit          mode_known = 1'b0;

  always @(posedge clk) begin
    if (rst_n && align_ctrl_frame_start && align_ctrl_frame_accept && pending_frame != null) begin
      if (mode_known && pending_frame.four != mode_before) begin
        switches_seen++;
        if (held_now != 0) switches_held++;
      end
      mode_before = pending_frame.four;
      mode_known  = 1'b1;
    end
  end

  task automatic test_four_switch();
    bit modes[] = '{1'b1, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1};
    int unsigned aborts_before;
    int unsigned accepts_before;
    beat_t stream[$];
    int unsigned gap_beat;
    int unsigned base;
    frame_c frame;
    max_gap = 1;
    ready_percent = 45;
    foreach (modes[i]) begin
      frame = new(64 + 16 * urand(2), 16 + 2 * urand(4), urand(3), 3 + urand(4), 0);
      if (modes[i]) frame.make_four(frame.d2 + urand(17 - frame.d2));
      frame.camera = 1'(urand(2));
      send_frame(frame, NO_MUTATION, 1'b1);
    end
    wait_sent();
    drain("mode switches");
    expect_no_faults("mode switches");
    expect_true($sformatf("mode switches: %0d of %0d frames out", frames_out, modes.size()),
                frames_out == modes.size());
    expect_true($sformatf("%0d of %0d mode switches with lines held", switches_held,
                          switches_seen), switches_held == switches_seen && switches_seen == 6);
    $display("mode switches: %0d frames, %0d switches, %0d with lines held", modes.size(),
             switches_seen, switches_held);

    // Abort in the middle of a four-exposure frame, then a clean frame of each mode.
    max_gap = 1;
    ready_percent = 100;
    aborts_before = aborts_done;
    accepts_before = starts_accepted;
    frame = four_frame(64, 24, 1, 4, 9, 0);
    frame.checked = 1'b0;
    build_stream(frame, NO_MUTATION, 1'b1, stream, gap_beat);
    pending_frame = frame;
    fork
      begin
        send_stream(stream, base);
        wait_sent();
      end
      begin
        repeat (1500) @(posedge clk);
        abort_request <= 1'b1;
        @(posedge clk);
        while (!abort_q) @(posedge clk);
        abort_request <= 1'b0;
      end
    join
    wait_abort_done(aborts_before);
    expect_true("idle after the abort of a four-exposure frame", align_ctrl_idle);
    expect_true("one frame accepted before the abort", starts_accepted - accepts_before == 1);
    expect_no_faults("abort of a four-exposure frame");
    frame = four_frame(64, 16, 0, 2, 7, 0);
    send_frame(frame, NO_MUTATION, 1'b1);
    wait_sent();
    drain("four-exposure frame after the abort");
    clean_frame("three-exposure frame after the abort");
    expect_no_faults("after the abort");
  endtask

  // Every fault kind on exposure 3 lines, index 3 in each mode, and the overflow on exposure 3.
  task automatic test_four_faults();
    frame_c frame;
    line_ref_t seq[$];
    int unsigned target;
    mutation_e kinds[] = '{
      MUT_SHORT,
      MUT_LONG,
      MUT_DROP,
      MUT_REPEAT,
      MUT_SWAP,
      MUT_INDEX_CHANGE,
      MUT_SOF_START,
      MUT_SOF_MID,
      MUT_CAMERA,
      MUT_CAMERA_SHORT,
      MUT_CAMERA_INDEX
    };
    string names[] = '{
      "short line",
      "long line",
      "dropped line",
      "repeated line",
      "swapped lines",
      "index change in line",
      "frame start at line start",
      "frame start in line",
      "camera change in line",
      "camera change on a short line end",
      "camera and exposure change in line"
    };
    ready_percent = 100;
    max_gap = 2;

    for (int unsigned e = 0; e < 4; e++) begin
      frame = four_frame(64, 16, 1, 3, 5, 12);
      legal_sequence(frame, seq);
      target = 0;
      for (int unsigned k = 0; k < seq.size(); k++) begin
        if (seq[k].exposure == e && seq[k].line == 7) target = k;
      end
      if (e == 3) begin
        foreach (kinds[i]) begin
          frame = four_frame(64, 16, 1, 3, 5, 12);
          fault_case($sformatf("four: %s e3", names[i]), frame,
                     '{kind: kinds[i], target: target, beat: 5 + urand(20)}, 1'b0, '0, -1, 1'b0);
        end
        frame = four_frame(64, 16, 1, 3, 5, 12);
        fault_case("four: one-beat line e3", frame, '{kind: MUT_SHORT, target: target, beat: 0},
                   1'b0, '0, -1, 1'b0);
        frame = four_frame(64, 16, 1, 3, 5, 12);
        fault_case("four: gap in line e3", frame,
                   '{kind: MUT_GAP_MID, target: target, beat: 3 + urand(20)}, 1'b0, '0, 0, 1'b1);
        frame = four_frame(64, 16, 1, 3, 5, 12);
        fault_case("four: gap before line e3", frame,
                   '{kind: MUT_GAP_START, target: target, beat: 0}, 1'b0, '0, 0, 1'b1);
      end else begin
        // Index 3 on the first beat of another exposure's line is a line out of order.
        frame = four_frame(64, 16, 1, 3, 5, 12);
        fault_case($sformatf("four: index 3 at line start e%0d", e), frame,
                   '{kind: MUT_INDEX3_START, target: target, beat: 0}, 1'b0, '0, -1, 1'b0);
        frame = four_frame(64, 16, 1, 3, 5, 12);
        fault_case($sformatf("four: index change to 3 in line e%0d", e), frame,
                   '{kind: MUT_INDEX3_MID, target: target, beat: 5 + urand(20)}, 1'b0, '0, -1,
                   1'b0);
        frame = four_frame(64, 16, 1, 3, 5, 12);
        fault_case($sformatf("four: swapped lines e%0d", e), frame,
                   '{kind: MUT_SWAP, target: target, beat: 0}, 1'b0, '0, -1, 1'b0);
      end
    end

    // The mode is the frame's own: index 3 faults in a three-exposure frame
    // after a four-exposure one, and a four-exposure frame after a
    // three-exposure one checks exposure 3 lines.
    lead_other_mode = 1'b1;
    frame = new(64, 16, 1, 3, 12);
    legal_sequence(frame, seq);
    fault_case("three after four: index 3 at line start", frame,
               '{kind: MUT_INDEX3_START, target: 9, beat: 0}, 1'b1, '0, -1, 1'b0);
    frame = four_frame(64, 16, 1, 3, 5, 12);
    legal_sequence(frame, seq);
    target = 0;
    for (int unsigned k = 0; k < seq.size(); k++) begin
      if (seq[k].exposure == 3 && seq[k].line == 2) target = k;
    end
    fault_case("four after three: short line e3", frame,
               '{kind: MUT_SHORT, target: target, beat: 7}, 1'b1, '0, -1, 1'b0);
    lead_other_mode = 1'b0;

    // A flagged exposure 3 beat where a frame must start.
    for (int unsigned lead = 0; lead <= 1; lead++) begin
      fault_t want;
      want       = '0;
      want.valid = 1'b1;
      want.cause = CAUSE_FRAME_START;
      frame      = four_frame(64, 16, 1, 3, 5, 12);
      fault_case($sformatf("four: frame start on exposure 3, %s",
                           (lead != 0) ? "after a frame" : "first frame"), frame,
                 '{kind: MUT_START_INDEX, target: 0, beat: 3}, lead != 0, want,
                 lead * 4 * frame.height * frame.beats(), 1'b0);
    end

    // D3 of 18 with D1 = D2 = 0: the 58th line is exposure 3 line 0 and finds no slot.
    begin
      fault_t want;
      frame = four_frame(64, 32, 0, 0, 18, 0);
      legal_sequence(frame, seq);
      for (int unsigned k = 0; k < SLOTS; k++) begin
        expect_true("no exposure 3 line before the overflow", seq[k].exposure != 3);
      end
      want          = '0;
      want.valid    = 1'b1;
      want.cause    = CAUSE_POOL_OVERFLOW;
      want.exposure = 2'(seq[SLOTS].exposure);
      want.line     = row_t'(seq[SLOTS].line);
      expect_true("overflow on exposure 3", seq[SLOTS].exposure == 3);
      max_gap       = 1;
      watch_tready  = 1'b1;
      tready_low    = 0;
      fault_case("four: overflow d3 18", frame, NO_MUTATION, 1'b0, want, SLOTS * frame.beats(),
                 1'b0);
      watch_tready = 1'b0;
      expect_true($sformatf("four: tready low for %0d cycles before the overflow",
                            tready_low_at_fault), tready_low_at_fault == 0);
    end
  endtask

  // Flips in the pool words of four-exposure frames, exposure 3 included.
  task automatic test_four_flips();
    frame_c frame;
    longint unsigned flipped;
    max_gap = 1;
    ready_percent = 90;
    dv_ram_clear();
    corrected_total = 0;
    lost_total = 0;
    void'(dv_ram_inject("u_align.g_slot[", 3 + urand(8), urand(36)));
    void'(dv_ram_inject("u_align.g_slot[", 14 + urand(8), 2 * 6));
    void'(dv_ram_inject("u_align.g_slot[", 14 + urand(8), 2 * 6 + 1));
    frame = four_frame(64, 20, 1, 2, 6, 0);
    send_frame(frame, NO_MUTATION, 1'b1);
    wait_sent();
    drain("four-exposure correctable flips");
    flipped = dv_ram_flipped_bits();
    expect_true($sformatf("four: %0d pixels corrected for %0d flipped bits", corrected_total,
                          flipped), corrected_total == flipped && flipped >= 4);
    expect_true($sformatf("four: %0d pixels uncorrectable", lost_total), lost_total == 0);

    dv_ram_clear();
    corrected_total = 0;
    lost_seen = 0;
    foreach (lost_by_exposure[e]) lost_by_exposure[e] = 0;
    lost_beat = 9;
    void'(dv_ram_inject("u_align.g_slot[", lost_beat, 2 * 3));
    void'(dv_ram_inject("u_align.g_slot[", lost_beat, 2 * 5));
    frame = four_frame(64, 20, 0, 3, 4, 0);
    send_frame(frame, NO_MUTATION, 1'b1);
    wait_sent();
    drain("four-exposure uncorrectable flips");
    flipped = dv_ram_flipped_bits();
    expect_true($sformatf("four: %0d flagged pixels seen, %0d counted, %0d pairs flipped",
                          lost_seen, lost_total, flipped / 2),
                64'(lost_seen) == lost_total && lost_total == flipped / 2);
    expect_true($sformatf("four: %0d flagged pixels of exposure 3", lost_by_exposure[3]),
                lost_by_exposure[3] != 0);
    expect_true($sformatf("four: %0d pixels corrected", corrected_total), corrected_total == 0);
    $display("four-exposure flips: %0d flagged pixels, %0d of exposure 3", lost_seen,
             lost_by_exposure[3]);
    lost_beat = -1;
    dv_ram_clear();
    expect_no_faults("four-exposure flips");
  endtask

  // MAIN
  initial begin
    string test;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test)) test = "stagger";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    rng = rng ^ (64'(seed) * 64'h9e37_79b9_7f4a_7c15);
    void'(urand(1));
    reset_dut();
    case (test)
      "stagger": test_stagger(1'b1);
      "stagger_random": test_stagger(1'b0);
      "throughput": test_throughput();
      "backpressure": test_backpressure();
      "faults": test_faults();
      "deep_stagger": test_deep_stagger();
      "flips": begin
        test_flips();
        test_four_flips();
      end
      "four_stagger": test_four_stagger();
      "four_peak": test_four_peak();
      "four_switch": test_four_switch();
      "four_faults": test_four_faults();
      "four_stall": begin
        int unsigned stall;
        if (!$value$plusargs("stall=%d", stall)) stall = 7600;
        test_stall(stall, 1'b1);
        expect_true("no tready drop for the stall", tready_low == 0);
      end
      "abort": test_abort();
      "cameras": begin
        test_camera_stamps();
        test_camera_faults();
      end
      "hold": begin
        test_hold();
        test_hold_stray();
      end
      "stall": begin
        int unsigned stall;
        if (!$value$plusargs("stall=%d", stall)) stall = 7600;
        test_stall(stall, 1'b0);
        expect_true("no tready drop for the stall", tready_low == 0);
      end
      default: expect_true({"unknown test ", test}, 1'b0);
    endcase
    repeat (10) @(posedge clk);
    $display("tb_align %s seed %0d: %0d checks, %0d errors, %0d cycles", test, seed, checks,
             errors, cycle);
    if (errors != 0) $fatal(1, "tb_align %s: FAILED", test);
    $display("tb_align %s: PASSED", test);
    $finish;
  end

  initial begin
    #20_000_000;
    $fatal(1, "tb_align: timeout");
  end

endmodule
