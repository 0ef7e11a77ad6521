// Tone unit against a reference of the local gain and the curves written from the tone chapter.
module tb_tone;

  timeunit 1ns; timeprecision 1ps;

  import da_pkg::*;

  // SETTINGS FROM PLUSARGS
  int unsigned seed = 1;
  int unsigned gap_percent = 0;  // input cycles left idle
  int unsigned stall_percent = 0;  // output cycles with ready low
  int unsigned hold_percent = 0;  // cycles with stats_tone_ready low outside a build

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n;
  logic ctrl_all_abort = 1'b0;

  always #1 clk = ~clk;

  // An edge on rst_n before the first clock resets every flop.
  initial #0.5 rst_n = 1'b0;

  // DEVICE UNDER TEST
  tone_cfg_t   [            1:0] regs_tone_cfg;
  tone_lut_t   [TABLE_BANKS-1:0] regs_tone_lut;
  tone_lut_t   [TABLE_BANKS-1:0] regs_tone_ir_lut;
  frame_cfg_t  [            1:0] regs_all_frame;
  logic                          ccm_tone_valid = 1'b0;
  rgb_beat_t                     ccm_tone_beat;
  logic                          tone_ccm_ready;
  logic                          tone_out_valid;
  disp_beat_t                    tone_out_beat;
  logic                          out_tone_ready = 1'b0;
  logic                          tone_ctrl_idle;
  logic                          tone_stats_valid;
  rgb_beat_t                     tone_stats_beat;
  logic                          stats_tone_ready = 1'b1;
  logic                          stats_tone_gain_valid = 1'b0;
  zone_t                         stats_tone_gain_zone = '0;
  gain_t                         stats_tone_gain = '0;
  logic                          stats_tone_built = 1'b0;
  logic                          stats_tone_camera = 1'b0;
  ecc_status_t                   tone_regs_buffer;

  da_tone u_tone (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctrl_all_abort       (ctrl_all_abort),
      .tone_ctrl_idle       (tone_ctrl_idle),
      .regs_tone_cfg        (regs_tone_cfg),
      .regs_tone_lut        (regs_tone_lut),
      .regs_tone_ir_lut     (regs_tone_ir_lut),
      .regs_all_frame       (regs_all_frame),
      .ccm_tone_valid       (ccm_tone_valid),
      .ccm_tone_beat        (ccm_tone_beat),
      .tone_ccm_ready       (tone_ccm_ready),
      .tone_out_valid       (tone_out_valid),
      .tone_out_beat        (tone_out_beat),
      .out_tone_ready       (out_tone_ready),
      .tone_stats_valid     (tone_stats_valid),
      .tone_stats_beat      (tone_stats_beat),
      .stats_tone_ready     (stats_tone_ready),
      .stats_tone_gain_valid(stats_tone_gain_valid),
      .stats_tone_gain_zone (stats_tone_gain_zone),
      .stats_tone_gain      (stats_tone_gain),
      .stats_tone_built     (stats_tone_built),
      .stats_tone_camera    (stats_tone_camera),
      .tone_regs_buffer     (tone_regs_buffer)
  );

  // CURVE REFERENCE
  function automatic logic [DISP_W-1:0] curve(input lin_t value, input tone_lut_t nodes,
                                              input logic enable);
    int exponent;
    int lead;
    longint word;
    int segment;
    int fraction;
    int node0;
    int node1;
    if (!enable) return (value >> 6) > 4095 ? 12'd4095 : 12'(value >> 6);
    if (value < 2048) begin
      exponent = 0;
      word = longint'(value);
    end else begin
      lead = 25;
      while (!value[lead]) lead--;
      exponent = lead - 10;
      word = longint'(value) >> (exponent - 1);
    end
    segment = 8 * exponent + int'((word >> 8) & 7);
    fraction = int'(word & 255);
    node0 = int'(nodes[segment]);
    node1 = (segment == 127) ? node0 : int'(nodes[segment+1]);
    return 12'(node0 + (((node1 - node0) * fraction + 128) >>> 8));
  endfunction

  function automatic ir_out_t ir_curve(input ir_lin_t sample, input tone_lut_t nodes,
                                       input logic enable);
    ir_out_t result;
    int y;
    result.valid = sample.valid;
    result.value = '0;
    if (sample.valid) begin
      y = int'(curve(sample.value, nodes, enable));
      result.value = OUT_SAMPLE_W'((y + 2) / 4 > 1023 ? 1023 : (y + 2) / 4);
    end
    return result;
  endfunction

  function automatic tone_lut_t default_table();
    tone_lut_t nodes;
    for (int s = 0; s < TONE_ENTRIES; s++) begin
      nodes[s] = 12'($rtoi(4095.0 * $pow(real'(s) / 127.0, 0.75) + 0.5));
    end
    return nodes;
  endfunction

  // LOCAL GAIN REFERENCE
  typedef struct {
    int zone_log_x;  // a
    int zone_log_y;  // b
    int zones_x;     // NX
    int zones_y;     // NY
  } layout_t;

  function automatic int zone_count(input int size, input int zone_log);
    int count;
    count = (size + (1 << zone_log) - 1) / (1 << zone_log);
    return count > 16 ? 16 : count;
  endfunction

  function automatic layout_t make_layout(input tone_cfg_t tone, input frame_cfg_t frame);
    layout_t layout;
    layout.zone_log_x = 5 + int'(tone.zone_width_code);
    layout.zone_log_y = 5 + int'(tone.zone_height_code);
    layout.zones_x = zone_count(int'(frame.width), layout.zone_log_x);
    layout.zones_y = zone_count(int'(frame.height), layout.zone_log_y);
    return layout;
  endfunction

  // Zone pair and weight of one axis, as the tone chapter writes them.
  function automatic void locate(input int position, input int zone_log, input int zones,
                                 output int first, output int second, output int fraction);
    int size;
    int offset;
    size   = 1 << zone_log;
    offset = position - size / 2;
    if (offset < 0) begin
      first = 0;
      second = 0;
      fraction = 0;
    end else if (offset / size >= zones - 1) begin
      first = zones - 1;
      second = zones - 1;
      fraction = 0;
    end else begin
      first = offset / size;
      second = first + 1;
      fraction = offset % size;
    end
  endfunction

  function automatic int pixel_gain(input int x, input int y, input layout_t layout,
                                    input int grid[ZONES]);
    int i0, i1, fx, j0, j1, fy, width, height, h0, h1;
    width  = 1 << layout.zone_log_x;
    height = 1 << layout.zone_log_y;
    locate(x, layout.zone_log_x, layout.zones_x, i0, i1, fx);
    locate(y, layout.zone_log_y, layout.zones_y, j0, j1, fy);
    h0 = (grid[16*j0+i0] * (width - fx) + grid[16*j0+i1] * fx + width / 2) / width;
    h1 = (grid[16*j1+i0] * (width - fx) + grid[16*j1+i1] * fx + width / 2) / width;
    return (h0 * (height - fy) + h1 * fy + height / 2) / height;
  endfunction

  function automatic lin_t apply_gain(input lin_t value, input int gain);
    longint scaled;
    scaled = (longint'(value) * longint'(gain) + 128) / 256;
    return scaled > longint'(2 ** 26 - 1) ? lin_t'(2 ** 26 - 1) : lin_t'(scaled);
  endfunction

  // STIMULUS VALUES
  // Values spread over every octave, with the segment edges and extremes.
  function automatic lin_t pick_value();
    int octave;
    case ($urandom_range(
        9
    ))
      0: return lin_t'($urandom_range(4095));
      1: begin
        octave = $urandom_range(11, 25);
        return (lin_t'(1) << octave) + lin_t'($urandom_range(2)) - 1;
      end
      2: return ($urandom_range(1) != 0) ? LIN_MAX : '1;
      3: return lin_t'($urandom_range(3));
      default: begin
        octave = $urandom_range(25);
        return lin_t'(1) << octave | (lin_t'($urandom) & ((lin_t'(1) << octave) - 1));
      end
    endcase
  endfunction

  function automatic int pick_gain();
    case ($urandom_range(
        9
    ))
      0: return 0;
      1: return 4095;
      2: return 256;
      3: return $urandom_range(200, 320);
      default: return $urandom_range(4095);
    endcase
  endfunction

  // MODEL STATE
  // Updated at every clock edge from the values the unit samples at that edge.
  rgb_beat_t   sent                                                         [      $];
  disp_beat_t  expected                                                     [      $];

  int          model_next                                                   [CAMERAS] [ZONES];
  int          model_active                                                 [  ZONES];
  logic        model_built                                                  [CAMERAS];
  logic        model_have_last                                              [CAMERAS];
  tone_cfg_t   model_last_tone                                              [CAMERAS];
  frame_cfg_t  model_last_frame                                             [CAMERAS];
  layout_t     model_layout;
  logic        model_unity;
  logic        model_enable;
  table_bank_t model_bank;
  table_bank_t model_ir_bank;
  int          model_column;
  int          model_row;

  int unsigned errors = 0;
  int unsigned beats_out = 0;
  int unsigned stalls = 0;
  int unsigned frames_local = 0;  // frames that took the built grid
  int unsigned frames_unity = 0;
  logic        rate_check = 1'b1;  // count input stalls as failures
  int unsigned ready_run = 0;  // cycles since stats_tone_ready was last low
  int unsigned takes = 0;
  int unsigned ir_samples = 0;  // IR samples that left the unit
  int unsigned ir_top = 0;  // IR samples clipped to 1023

  // IR SAMPLES OF THE STIMULUS
  // With ir_rows set, every beat of every second row carries an IR sample, starting at row
  // ir_phase. The value of a beat without one is random, as it must not reach the output.
  logic        ir_rows = 1'b0;
  int unsigned ir_phase = 0;

  // Latency of the flow table, input handshake to output valid with an empty pipeline.
  // Cycles in which stats_tone_ready holds the first beat in the skid are left out.
  localparam int unsigned LATENCY = 18;
  int unsigned cycle = 0;
  int unsigned first_in_cycle = 0;
  int unsigned first_take_cycle = 0;
  logic first_in_seen = 1'b0;
  logic first_take_seen = 1'b0;
  logic first_out_seen = 1'b0;

  // STATISTICS UNIT STAND-IN
  // Gains go out one zone per cycle from a queue. After the end of frame of an armed frame
  // stats_tone_ready stays low until the queue is empty and built has pulsed.
  typedef struct {
    int zone;
    int gain;
  } gain_write_t;

  gain_write_t gain_queue                                                             [$];
  logic        gains_open = 1'b0;  // the queue may send while the frame streams
  logic        build_armed = 1'b0;
  logic        building = 1'b0;
  logic        scenario_hold = 1'b0;
  logic        built_at_next_take = 1'b0;
  logic        gain_camera = 1'b0;  // camera of the frame whose gains the queue holds

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats_tone_gain_valid <= 1'b0;
      stats_tone_built <= 1'b0;
      stats_tone_ready <= 1'b1;
      building <= 1'b0;
    end else if (ctrl_all_abort) begin
      stats_tone_gain_valid <= 1'b0;
      stats_tone_built <= 1'b0;
      stats_tone_ready <= 1'b0;
      building <= 1'b0;
    end else begin
      logic start_build;
      logic send;
      start_build = tone_stats_valid && tone_stats_beat.mark.eof && build_armed;
      send = (gains_open || building || start_build) && gain_queue.size() != 0 &&
          $urandom_range(3) != 0;
      stats_tone_gain_valid <= send;
      stats_tone_camera <= gain_camera;
      if (send) begin
        gain_write_t item;
        item = gain_queue.pop_front();
        stats_tone_gain_zone <= zone_t'(item.zone);
        stats_tone_gain <= gain_t'(item.gain);
      end
      stats_tone_built <= 1'b0;
      if (start_build) begin
        building <= 1'b1;
        build_armed = 1'b0;
      end else if (building && !send && gain_queue.size() == 0) begin
        building <= 1'b0;
        stats_tone_built <= 1'b1;
      end
      stats_tone_ready <= !(start_build || (building && !stats_tone_built) || scenario_hold)
          && ($urandom_range(
          99
      ) >= hold_percent);
      // Built and ready together in the cycle that takes a waiting start-of-frame beat.
      if (built_at_next_take && sent.size() != 0 && sent[0].mark.sof) begin
        stats_tone_built <= 1'b1;
        stats_tone_ready <= 1'b1;
        built_at_next_take = 1'b0;
        scenario_hold = 1'b0;
      end
    end
  end

  // MODEL
  always @(negedge clk) begin
    out_tone_ready <= ($urandom_range(99) >= stall_percent);
  end

  task automatic model_clear();
    sent.delete();
    expected.delete();
    foreach (model_built[camera]) model_built[camera] = 1'b0;
  endtask

  task automatic model_take(input rgb_beat_t beat);
    disp_beat_t want;
    rgb_beat_t  beat_sent;
    if (sent.size() == 0) begin
      errors++;
      $error("tb_tone: beat taken with none sent");
      return;
    end
    beat_sent = sent.pop_front();
    takes++;
    if (beat !== beat_sent) begin
      errors++;
      $error("tb_tone: statistics beat %h, sent %h", beat, beat_sent);
    end

    // frame start and grid choice
    if (beat.mark.sof) begin
      tone_cfg_t  tone;
      frame_cfg_t frame;
      logic       use_next;
      logic       camera;
      camera = beat.stamp.camera;
      tone = regs_tone_cfg[beat.stamp.ctx];
      frame = regs_all_frame[beat.stamp.ctx];
      use_next = tone.local_enable && model_have_last[camera]
          && (model_built[camera] || (stats_tone_built && stats_tone_camera == camera))
          && frame.width == model_last_frame[camera].width
          && frame.height == model_last_frame[camera].height
          && tone.zone_width_code == model_last_tone[camera].zone_width_code
          && tone.zone_height_code == model_last_tone[camera].zone_height_code;
      model_unity = 1'b1;
      for (int zone = 0; zone < ZONES; zone++) begin
        model_active[zone] = use_next ? model_next[camera][zone] : 256;
        if (model_active[zone] != 256) model_unity = 1'b0;
      end
      if (use_next) frames_local++;
      else frames_unity++;
      model_layout = make_layout(tone, frame);
      model_enable = tone.enable;
      model_bank = table_bank(beat.stamp, TBL_TONE);
      model_ir_bank = table_bank(beat.stamp, TBL_IR);
      model_last_tone[camera] = tone;
      model_last_frame[camera] = frame;
      model_have_last[camera] = 1'b1;
      model_built[camera] = 1'b0;
      model_column = 0;
      model_row = 0;
    end

    want.mark  = beat.mark;
    want.stamp = beat.stamp;
    want.ir    = ir_curve(beat.ir, regs_tone_ir_lut[model_ir_bank], model_enable);
    for (int lane = 0; lane < LANES; lane++) begin
      int gain;
      rgb_lin_t value;
      gain  = pixel_gain(model_column + lane, model_row, model_layout, model_active);
      value = beat.px[lane];
      // A unity grid must give the output of the curve alone.
      if (!model_unity) begin
        value.r = apply_gain(value.r, gain);
        value.g = apply_gain(value.g, gain);
        value.b = apply_gain(value.b, gain);
      end
      want.px[lane].r = curve(value.r, regs_tone_lut[model_bank], model_enable);
      want.px[lane].g = curve(value.g, regs_tone_lut[model_bank], model_enable);
      want.px[lane].b = curve(value.b, regs_tone_lut[model_bank], model_enable);
    end
    expected.push_back(want);

    if (beat.mark.eol) begin
      model_column = 0;
      model_row++;
    end else begin
      model_column += LANES;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n || ctrl_all_abort) begin
      model_clear();
    end else begin
      if (tone_stats_valid && !stats_tone_ready) begin
        errors++;
        $error("tb_tone: beat taken while stats_tone_ready is low");
      end
      // A pulse in the cycle of a take of its camera's start of frame belongs to the frame before.
      if (tone_stats_valid) model_take(tone_stats_beat);
      if (stats_tone_built && !(tone_stats_valid && tone_stats_beat.mark.sof &&
                                tone_stats_beat.stamp.camera == stats_tone_camera)) begin
        model_built[stats_tone_camera] = 1'b1;
      end
      if (stats_tone_gain_valid) begin
        model_next[stats_tone_camera][stats_tone_gain_zone] = int'(stats_tone_gain);
      end
      if (ccm_tone_valid && tone_ccm_ready) sent.push_back(ccm_tone_beat);
      cycle++;
      if (ccm_tone_valid && tone_ccm_ready && !first_in_seen) begin
        first_in_seen  = 1'b1;
        first_in_cycle = cycle;
      end
      if (tone_stats_valid && !first_take_seen) begin
        first_take_seen  = 1'b1;
        first_take_cycle = cycle;
      end
      if (tone_out_valid && !first_out_seen) begin
        int unsigned held;
        first_out_seen = 1'b1;
        held = first_take_cycle - first_in_cycle - 1;
        if (cycle - first_in_cycle - held != LATENCY) begin
          errors++;
          $error("tb_tone: first beat out %0d cycles after it went in, %0d of them held, want %0d",
                 cycle - first_in_cycle, held, LATENCY);
        end
      end
      if (tone_out_valid && out_tone_ready) begin
        if (expected.size() == 0) begin
          errors++;
          $error("tb_tone: output beat with none expected");
        end else begin
          disp_beat_t want;
          want = expected.pop_front();
          if (want.ir.valid) ir_samples++;
          if (want.ir.valid && want.ir.value == 10'd1023) ir_top++;
          if (tone_out_beat !== want) begin
            errors++;
            if (errors < 20) begin
              $error("tb_tone: beat %0d got %h want %h", beats_out, tone_out_beat, want);
            end
          end
        end
        beats_out++;
      end
      ready_run = stats_tone_ready ? ready_run + 1 : 0;
      if (rate_check && ready_run > 4 && ccm_tone_valid && !tone_ccm_ready) stalls++;
    end
  end

  // FRAMES
  task automatic abort_now();
    ccm_tone_valid = 1'b0;
    ctrl_all_abort = 1'b1;
    gain_queue.delete();
    gains_open  = 1'b0;
    build_armed = 1'b0;
    @(negedge clk);
    if (!tone_ctrl_idle) begin
      errors++;
      $error("tb_tone: not idle in the cycle after the abort");
    end
    repeat (3) @(negedge clk);
    ctrl_all_abort = 1'b0;
    @(negedge clk);
  endtask

  // Gains of a random grid inside the layout, in random order.
  function automatic void queue_grid(input layout_t layout, input bit unity_gains);
    gain_write_t order[$];
    for (int zy = 0; zy < layout.zones_y; zy++) begin
      for (int zx = 0; zx < layout.zones_x; zx++) begin
        gain_write_t item;
        item.zone = 16 * zy + zx;
        item.gain = unity_gains ? 256 : pick_gain();
        order.push_back(item);
      end
    end
    order.shuffle();
    gain_queue  = order;
    build_armed = 1'b1;
  endfunction

  // Sends one frame of the context's size. With build set, the frame carries a random
  // grid of gains that the stand-in sends during the frame and completes after its end.
  task automatic send_frame(input stamp_t stamp, input int abort_at, input bit build,
                            input bit unity_gains);
    int width;
    int height;
    int beats;
    int index;
    layout_t layout;
    width  = int'(regs_all_frame[stamp.ctx].width);
    height = int'(regs_all_frame[stamp.ctx].height);
    beats  = width / 2 * height;
    index  = 0;
    layout = make_layout(regs_tone_cfg[stamp.ctx], regs_all_frame[stamp.ctx]);
    for (int row = 0; row < height; row++) begin
      for (int column = 0; column < width / 2; column++) begin
        rgb_beat_t beat;
        while ($urandom_range(
            99
        ) < gap_percent) begin
          ccm_tone_valid = 1'b0;
          @(negedge clk);
        end
        if (index == abort_at) begin
          abort_now();
          return;
        end
        // The stand-in starts once the frame is two rows in, when the build of the frame
        // before has ended.
        if (build && row == 2 && column == 0) begin
          gain_camera = stamp.camera;
          queue_grid(layout, unity_gains);
        end
        gains_open = build && row >= 2;
        beat.mark.sof = (index == 0);
        beat.mark.eol = (column == width / 2 - 1);
        beat.mark.eof = (index == beats - 1);
        beat.stamp = beat.mark.sof ? stamp : stamp_t'($urandom);
        for (int lane = 0; lane < LANES; lane++) begin
          beat.px[lane].r = pick_value();
          beat.px[lane].g = pick_value();
          beat.px[lane].b = pick_value();
        end
        beat.ir.valid = ir_rows && (row % 2 == ir_phase % 2);
        beat.ir.value = pick_value();
        ccm_tone_valid = 1'b1;
        ccm_tone_beat  = beat;
        @(negedge clk);
        while (!tone_ccm_ready) @(negedge clk);
        index++;
      end
    end
    ccm_tone_valid = 1'b0;
    gains_open = 1'b0;
  endtask

  task automatic drain();
    int unsigned waited;
    waited = 0;
    while ((expected.size() != 0 || sent.size() != 0 || !tone_ctrl_idle || building
            || build_armed) && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    if (expected.size() != 0 || sent.size() != 0) begin
      errors++;
      $error("tb_tone: %0d beats never came out", expected.size() + sent.size());
      expected.delete();
      sent.delete();
    end
  endtask

  function automatic stamp_t make_stamp(input logic ctx, input logic bank,
                                        input logic camera = 1'b0);
    stamp_t stamp;
    stamp = stamp_t'($urandom);
    stamp.ctx = ctx;
    stamp.bank[TBL_TONE] = bank;
    stamp.camera = camera;
    return stamp;
  endfunction

  task automatic set_context(input logic ctx, input int width, input int height,
                             input int width_code, input int height_code, input logic local_on);
    regs_all_frame[ctx].width = col_t'(width);
    regs_all_frame[ctx].height = row_t'(height);
    regs_all_frame[ctx].cfa = cfa_e'($urandom_range(3));
    regs_tone_cfg[ctx].zone_width_code = 2'(width_code);
    regs_tone_cfg[ctx].zone_height_code = 2'(height_code);
    regs_tone_cfg[ctx].local_enable = local_on;
    regs_tone_cfg[ctx].target = 12'($urandom);
    regs_tone_cfg[ctx].gain_min = 12'($urandom);
    regs_tone_cfg[ctx].gain_max = 12'($urandom);
    regs_tone_cfg[ctx].awb_level = 16'($urandom);
  endtask

  task automatic expect_choice(input int local_frames, input int unity_frames, input string what);
    if (frames_local != local_frames || frames_unity != unity_frames) begin
      errors++;
      $error("tb_tone: %s: %0d frames on the built grid and %0d on unity, want %0d and %0d", what,
             frames_local, frames_unity, local_frames, unity_frames);
    end
    frames_local = 0;
    frames_unity = 0;
  endtask

  // One layout: a frame that builds, a frame on its grid that builds again, and a third.
  task automatic layout_run(input int width, input int height, input int width_code,
                            input int height_code);
    logic ctx;
    ctx = 1'($urandom);
    set_context(ctx, width, height, width_code, height_code, 1'b1);
    regs_tone_cfg[ctx].enable = 1'($urandom_range(3) != 0);
    send_frame(make_stamp(ctx, 1'($urandom)), -1, 1'b1, 1'b0);
    send_frame(make_stamp(ctx, 1'($urandom)), -1, 1'b1, 1'b0);
    send_frame(make_stamp(ctx, 1'($urandom)), -1, 1'b0, 1'b0);
    drain();
  endtask

  // A unit that stops taking beats would leave the stimulus waiting for ever.
  initial begin
    #20ms;
    $fatal(1, "tb_tone: FAILED, no end after 20 ms");
  end

  initial begin
    tone_lut_t ramp;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("gap=%d", gap_percent));
    void'($value$plusargs("stall=%d", stall_percent));
    void'($value$plusargs("hold=%d", hold_percent));
    void'($urandom(seed));
    rate_check = (gap_percent == 0 && stall_percent == 0 && hold_percent == 0);
    foreach (model_next[camera, zone]) model_next[camera][zone] = 0;
    foreach (model_built[camera]) begin
      model_built[camera] = 1'b0;
      model_have_last[camera] = 1'b0;
    end

    // Bank 0 holds the default curve, bank 1 a random one that need not rise.
    regs_tone_lut[0] = default_table();
    for (int s = 0; s < TONE_ENTRIES; s++) regs_tone_lut[1][s] = 12'($urandom);
    // Camera 1's banks hold curves of their own, so a bank of the wrong camera shows.
    for (int s = 0; s < TONE_ENTRIES; s++) regs_tone_lut[2][s] = 12'($urandom);
    regs_tone_lut[3] = ~default_table();
    // The IR banks differ from the TONE banks and from each other, so a wrong table shows.
    regs_tone_ir_lut[0] = default_table();
    for (int s = 0; s < TONE_ENTRIES; s++) begin
      regs_tone_ir_lut[1][s] = 12'($urandom);
      regs_tone_ir_lut[2][s] = 12'(4095 - 32 * s);
      regs_tone_ir_lut[3][s] = 12'($urandom_range(3900, 4095));
    end
    regs_tone_cfg = '0;
    regs_all_frame = '0;
    set_context(1'b0, 64, 16, 0, 0, 1'b0);
    set_context(1'b1, 64, 16, 0, 0, 1'b0);
    regs_tone_cfg[0].enable = 1'b1;
    regs_tone_cfg[1].enable = 1'b0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // CONTEXTS AND BANKS, BACK TO BACK, GLOBAL CURVE ONLY
    send_frame(make_stamp(1'b0, 1'b0), -1, 1'b0, 1'b0);
    send_frame(make_stamp(1'b0, 1'b1), -1, 1'b0, 1'b0);
    regs_all_frame[1].width = 128;
    send_frame(make_stamp(1'b1, 1'b0), -1, 1'b0, 1'b0);
    regs_all_frame[0].height = 18;
    send_frame(make_stamp(1'b0, 1'b0), -1, 1'b0, 1'b0);
    drain();
    expect_choice(0, 4, "global curve only");

    // EXTREME TABLE
    for (int s = 0; s < TONE_ENTRIES; s++) ramp[s] = s[0] ? 12'd4095 : 12'd0;
    regs_tone_lut[1] = ramp;
    regs_tone_cfg[1].enable = 1'b1;
    regs_all_frame[1].width = 96;
    send_frame(make_stamp(1'b1, 1'b1), -1, 1'b0, 1'b0);
    drain();

    // ABORT IN MID FRAME, THEN A CLEAN FRAME
    regs_all_frame[0].height = 16;
    send_frame(make_stamp(1'b0, 1'b0), 300, 1'b0, 1'b0);
    drain();
    send_frame(make_stamp(1'b1, 1'b1), -1, 1'b0, 1'b0);
    drain();
    frames_local = 0;
    frames_unity = 0;

    // UNITY GRID BUILT AND TAKEN GIVES THE CURVE ALONE
    regs_tone_lut[1] = default_table();
    set_context(1'b0, 160, 48, 0, 0, 1'b1);
    regs_tone_cfg[0].enable = 1'b1;
    send_frame(make_stamp(1'b0, 1'b0), -1, 1'b1, 1'b1);
    send_frame(make_stamp(1'b0, 1'b1), -1, 1'b0, 1'b0);
    drain();
    expect_choice(1, 1, "unity grid");

    // LAYOUTS AT THE GRID LIMITS
    layout_run(64, 560, 0, 0);  // NY clamped from 18 to 16
    layout_run(640, 16, 0, 0);  // NX clamped from 20 to 16, NY of 1
    layout_run(512, 40, 0, 1);  // NX of 16 exactly
    layout_run(64, 300, 1, 3);  // NX of 1
    layout_run(200, 40, 3, 0);  // NX of 1, zone wider than the frame
    layout_run(1000, 100, 2, 2);
    layout_run(66, 17, 0, 0);  // last zones one pixel past a centre
    expect_choice(14, 7, "layouts at the limits");

    // RANDOM LAYOUTS
    for (int run = 0; run < 6; run++) begin
      int width_code;
      int height_code;
      int width;
      int height;
      width_code = $urandom_range(3);
      height_code = $urandom_range(3);
      width = 2 * $urandom_range(32, 400);
      height = $urandom_range(16, 12000 / width + 16);
      layout_run(width, height, width_code, height_code);
    end
    expect_choice(12, 6, "random layouts");

    // LOCAL MAPPING DISABLED IN THE NEXT FRAME'S CONTEXT
    set_context(1'b0, 128, 64, 0, 0, 1'b1);
    set_context(1'b1, 128, 64, 0, 0, 1'b0);
    send_frame(make_stamp(1'b0, 1'b0), -1, 1'b1, 1'b0);
    send_frame(make_stamp(1'b1, 1'b0), -1, 1'b0, 1'b0);
    drain();
    expect_choice(0, 2, "disabled");

    // NO BUILD: GAINS SENT, NO BUILT PULSE
    regs_tone_cfg[1].local_enable = 1'b1;
    send_frame(make_stamp(1'b0, 1'b0), -1, 1'b0, 1'b0);
    for (int zone = 0; zone < 32; zone++) gain_queue.push_back('{zone: zone, gain: pick_gain()});
    gains_open = 1'b1;
    while (gain_queue.size() != 0) @(negedge clk);
    gains_open = 1'b0;
    send_frame(make_stamp(1'b1, 1'b0), -1, 1'b0, 1'b0);
    drain();
    expect_choice(0, 2, "no build");

    // SIZE CHANGE, THEN ZONE CODE CHANGE, THEN THE SAME LAYOUT AGAIN
    send_frame(make_stamp(1'b0, 1'b0), -1, 1'b1, 1'b0);
    regs_all_frame[1].width = 130;
    send_frame(make_stamp(1'b1, 1'b0), -1, 1'b1, 1'b0);
    regs_all_frame[0].width = 130;
    regs_tone_cfg[0].zone_height_code = 1;
    send_frame(make_stamp(1'b0, 1'b0), -1, 1'b1, 1'b0);
    regs_all_frame[1].height = 66;
    send_frame(make_stamp(1'b1, 1'b0), -1, 1'b1, 1'b0);
    regs_all_frame[0].height = 66;
    send_frame(make_stamp(1'b0, 1'b0), -1, 1'b0, 1'b0);
    drain();
    expect_choice(0, 5, "size and layout changes");
    regs_tone_cfg[1].zone_height_code = 1;
    send_frame(make_stamp(1'b0, 1'b0), -1, 1'b1, 1'b0);
    send_frame(make_stamp(1'b1, 1'b0), -1, 1'b0, 1'b0);
    drain();
    expect_choice(1, 1, "same layout in the other context");

    // ABORT BETWEEN THE BUILD AND THE NEXT FRAME
    send_frame(make_stamp(1'b0, 1'b0), -1, 1'b1, 1'b0);
    drain();
    abort_now();
    send_frame(make_stamp(1'b0, 1'b0), -1, 1'b1, 1'b0);
    send_frame(make_stamp(1'b0, 1'b0), -1, 1'b0, 1'b0);
    drain();
    expect_choice(1, 2, "abort between frames");

    // ABORT IN A FRAME THAT WAS TO BUILD
    send_frame(make_stamp(1'b0, 1'b0), 2000, 1'b1, 1'b0);
    drain();
    send_frame(make_stamp(1'b0, 1'b0), -1, 1'b0, 1'b0);
    drain();
    expect_choice(0, 2, "abort in a building frame");

    // BUILT IN THE CYCLE OF THE START-OF-FRAME TAKE
    send_frame(make_stamp(1'b0, 1'b0), -1, 1'b0, 1'b0);
    drain();
    for (int zone = 0; zone < ZONES; zone++)
    gain_queue.push_back('{zone: zone, gain: pick_gain()});
    gains_open = 1'b1;
    while (gain_queue.size() != 0) @(negedge clk);
    gains_open = 1'b0;
    scenario_hold = 1'b1;
    built_at_next_take = 1'b1;
    send_frame(make_stamp(1'b0, 1'b1), -1, 1'b0, 1'b0);
    drain();
    expect_choice(1, 1, "built at the take");

    // START OF FRAME HELD WHILE THE STATISTICS UNIT IS NOT READY
    // The hold starts once the frame before has been taken and built, so that it holds the
    // start-of-frame beat alone.
    send_frame(make_stamp(1'b0, 1'b0), -1, 1'b1, 1'b0);
    while (building || build_armed) @(negedge clk);
    scenario_hold = 1'b1;
    fork
      send_frame(make_stamp(1'b0, 1'b0), -1, 1'b0, 1'b0);
      begin
        int unsigned takes_before;
        takes_before = takes;
        repeat (40) @(negedge clk);
        if (takes != takes_before || tone_ccm_ready || sent.size() != 2 || !sent[0].mark.sof) begin
          errors++;
          $error("tb_tone: held start of frame: %0d takes, ready %b, %0d beats waiting",
                 takes - takes_before, tone_ccm_ready, sent.size());
        end
        scenario_hold = 1'b0;
      end
    join
    drain();
    expect_choice(1, 1, "start of frame held");

    // RESET AFTER A BUILD
    send_frame(make_stamp(1'b0, 1'b0), -1, 1'b1, 1'b0);
    drain();
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    send_frame(make_stamp(1'b0, 1'b0), -1, 1'b1, 1'b0);
    send_frame(make_stamp(1'b0, 1'b1), -1, 1'b0, 1'b0);
    drain();
    expect_choice(1, 2, "reset after a build");

    // TWO CAMERAS
    // Camera 0 runs on context 0 and camera 1 on context 1, both with local mapping, and an
    // abort first forgets every earlier build.
    set_context(1'b0, 128, 64, 0, 0, 1'b1);
    set_context(1'b1, 128, 64, 0, 0, 1'b1);
    regs_tone_cfg[0].enable = 1'b1;
    regs_tone_cfg[1].enable = 1'b1;
    abort_now();

    // A B A B A, every frame with a grid of its own
    for (int frame = 0; frame < 5; frame++) begin
      logic camera;
      camera = 1'(frame % 2);
      send_frame(make_stamp(camera, 1'($urandom), camera), -1, frame < 4, 1'b0);
    end
    drain();
    expect_choice(3, 2, "cameras in turn");

    // A A B A: B's first frame on unity, A's frames on A's grids
    abort_now();
    send_frame(make_stamp(1'b0, 1'b0, 1'b0), -1, 1'b1, 1'b0);
    send_frame(make_stamp(1'b0, 1'b1, 1'b0), -1, 1'b1, 1'b0);
    send_frame(make_stamp(1'b1, 1'b0, 1'b1), -1, 1'b1, 1'b0);
    send_frame(make_stamp(1'b0, 1'b0, 1'b0), -1, 1'b0, 1'b0);
    drain();
    expect_choice(2, 2, "two frames of one camera, then the other");

    // Unity for both cameras after an abort
    send_frame(make_stamp(1'b0, 1'b0, 1'b0), -1, 1'b1, 1'b0);
    send_frame(make_stamp(1'b1, 1'b0, 1'b1), -1, 1'b1, 1'b0);
    drain();
    expect_choice(1, 1, "both cameras built");
    abort_now();
    send_frame(make_stamp(1'b0, 1'b0, 1'b0), -1, 1'b1, 1'b0);
    send_frame(make_stamp(1'b1, 1'b1, 1'b1), -1, 1'b1, 1'b0);
    send_frame(make_stamp(1'b0, 1'b1, 1'b0), -1, 1'b1, 1'b0);
    send_frame(make_stamp(1'b1, 1'b0, 1'b1), -1, 1'b1, 1'b0);
    drain();
    expect_choice(2, 2, "both cameras after an abort");

    // A size change of camera 1 alone, then the same size again
    regs_all_frame[1].height = 66;
    send_frame(make_stamp(1'b0, 1'b0, 1'b0), -1, 1'b1, 1'b0);
    send_frame(make_stamp(1'b1, 1'b0, 1'b1), -1, 1'b1, 1'b0);
    send_frame(make_stamp(1'b0, 1'b0, 1'b0), -1, 1'b1, 1'b0);
    send_frame(make_stamp(1'b1, 1'b0, 1'b1), -1, 1'b0, 1'b0);
    drain();
    expect_choice(3, 1, "size change of one camera");

    // Built pulse of camera 1 in the cycle of a take of camera 0's start of frame. Camera 0
    // stays on unity, and camera 1's next frame, of its previous frame's layout, takes the grid.
    abort_now();
    gain_camera = 1'b1;
    for (int zone = 0; zone < ZONES; zone++)
    gain_queue.push_back('{zone: zone, gain: pick_gain()});
    gains_open = 1'b1;
    while (gain_queue.size() != 0) @(negedge clk);
    gains_open = 1'b0;
    scenario_hold = 1'b1;
    built_at_next_take = 1'b1;
    send_frame(make_stamp(1'b0, 1'b0, 1'b0), -1, 1'b0, 1'b0);
    send_frame(make_stamp(1'b1, 1'b1, 1'b1), -1, 1'b0, 1'b0);
    drain();
    expect_choice(1, 1, "built at a take of the other camera");

    // CURVE BANKS BY CAMERA, GLOBAL CURVE ONLY
    regs_tone_cfg[0].local_enable = 1'b0;
    regs_tone_cfg[1].local_enable = 1'b0;
    for (int bank = 0; bank < 4; bank++) begin
      send_frame(make_stamp(1'(bank % 2), 1'(bank % 2), 1'(bank / 2)), -1, 1'b0, 1'b0);
    end
    drain();
    expect_choice(0, 4, "curve banks by camera");

    // IR CURVE
    // Both IR banks of both cameras with the curve on, then the bypass, each with the TONE bank
    // the other way round. Bayer frames in between carry no IR sample.
    regs_tone_cfg[0].enable = 1'b1;
    regs_tone_cfg[1].enable = 1'b0;
    regs_all_frame[0].width = 96;
    regs_all_frame[0].height = 20;
    regs_all_frame[1].width = 64;
    regs_all_frame[1].height = 17;
    for (int run = 0; run < 8; run++) begin
      stamp_t stamp;
      int unsigned samples_before;
      stamp = make_stamp(1'(run / 4), 1'(~run), 1'(run / 2));
      stamp.bank[TBL_IR] = 1'(run);
      ir_rows = 1'b1;
      ir_phase = $urandom_range(1);
      samples_before = ir_samples;
      send_frame(stamp, -1, 1'b0, 1'b0);
      drain();
      if (ir_samples - samples_before != int'(regs_all_frame[stamp.ctx].width) / 2 *
          ((int'(regs_all_frame[stamp.ctx].height) + 1 - ir_phase) / 2)) begin
        errors++;
        $error("tb_tone: IR frame %0d gave %0d IR samples", run, ir_samples - samples_before);
      end
      ir_rows = 1'b0;
      send_frame(make_stamp(1'(run % 2), 1'($urandom), 1'(run / 2)), -1, 1'b0, 1'b0);
    end
    drain();
    expect_choice(0, 16, "IR curve");
    if (ir_top == 0) begin
      errors++;
      $error("tb_tone: no IR sample reached the top of the IR range");
    end

    // IR samples beside local gains, which must not reach them
    set_context(1'b0, 128, 64, 0, 0, 1'b1);
    regs_tone_cfg[0].enable = 1'b1;
    ir_rows = 1'b1;
    send_frame(make_stamp(1'b0, 1'b0, 1'b0), -1, 1'b1, 1'b0);
    send_frame(make_stamp(1'b0, 1'b1, 1'b0), -1, 1'b0, 1'b0);
    drain();
    ir_rows = 1'b0;
    expect_choice(1, 1, "IR curve beside local gains");

    if (stalls != 0) begin
      errors++;
      $error("tb_tone: input stalled %0d cycles at full rate", stalls);
    end
    $display("tb_tone: seed %0d gap %0d stall %0d hold %0d beats %0d IR samples %0d errors %0d",
             seed, gap_percent, stall_percent, hold_percent, beats_out, ir_samples, errors);
    if (errors != 0) $fatal(1, "tb_tone: FAILED");
    $display("tb_tone: PASSED");
    $finish;
  end

endmodule
