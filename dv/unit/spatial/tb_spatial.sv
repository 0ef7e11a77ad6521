// Spatial denoiser, demosaic and colour matrix in a chain against the reference.
module tb_spatial;

  timeunit 1ns; timeprecision 1ps;

  import da_pkg::*;
  import tb_spatial_ref::*;

  // SETTINGS FROM PLUSARGS
  int unsigned seed = 1;
  int unsigned gap_percent = 0;  // input cycles left idle
  int unsigned stall_percent = 0;  // output cycles with ready low
  int unsigned frames_per_cfa = 2;
  bit          with_flips = 0;

  // CLOCK AND RESET
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        ctrl_all_abort = 1'b0;

  always #1 clk = ~clk;

  // CONTEXTS
  frame_cfg_t    [1:0] regs_all_frame;
  sdn_cfg_t      [1:0] regs_sdn_cfg;
  sdn_lut_t      [TABLE_BANKS-1:0] regs_sdn_lut;  // physical bank 2 * camera + bank
  ccm_cfg_t      [1:0] regs_ccm_cfg;

  // CHAIN
  logic                tnr_sdn_valid = 1'b0;
  hdr_beat_t           tnr_sdn_beat;
  logic                sdn_tnr_ready;
  logic                sdn_dms_valid;
  hdr_beat_t           sdn_dms_beat;
  logic                dms_sdn_ready;
  logic                dms_ccm_valid;
  rgbi_beat_t          dms_ccm_beat;
  logic                ccm_dms_ready;
  logic                ccm_tone_valid;
  rgb_beat_t           ccm_tone_beat;
  logic                tone_ccm_ready = 1'b0;
  logic                sdn_ctrl_idle;
  logic                dms_ctrl_idle;
  logic                ccm_ctrl_idle;
  store_events_t       sdn_regs_store;
  store_events_t       dms_regs_store;
  ecc_status_t         sdn_regs_buffer;
  ecc_status_t         dms_regs_buffer;
  ecc_status_t         ccm_regs_buffer;

  da_sdn u_sdn (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl_all_abort (ctrl_all_abort),
      .sdn_ctrl_idle  (sdn_ctrl_idle),
      .regs_all_frame (regs_all_frame),
      .regs_sdn_cfg   (regs_sdn_cfg),
      .regs_sdn_lut   (regs_sdn_lut),
      .tnr_sdn_valid  (tnr_sdn_valid),
      .tnr_sdn_beat   (tnr_sdn_beat),
      .sdn_tnr_ready  (sdn_tnr_ready),
      .sdn_dms_valid  (sdn_dms_valid),
      .sdn_dms_beat   (sdn_dms_beat),
      .dms_sdn_ready  (dms_sdn_ready),
      .sdn_regs_store (sdn_regs_store),
      .sdn_regs_buffer(sdn_regs_buffer)
  );

  da_demosaic u_demosaic (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl_all_abort (ctrl_all_abort),
      .dms_ctrl_idle  (dms_ctrl_idle),
      .regs_all_frame (regs_all_frame),
      .sdn_dms_valid  (sdn_dms_valid),
      .sdn_dms_beat   (sdn_dms_beat),
      .dms_sdn_ready  (dms_sdn_ready),
      .dms_ccm_valid  (dms_ccm_valid),
      .dms_ccm_beat   (dms_ccm_beat),
      .ccm_dms_ready  (ccm_dms_ready),
      .dms_regs_store (dms_regs_store),
      .dms_regs_buffer(dms_regs_buffer)
  );

  da_ccm u_ccm (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl_all_abort (ctrl_all_abort),
      .ccm_ctrl_idle  (ccm_ctrl_idle),
      .regs_ccm_cfg   (regs_ccm_cfg),
      .dms_ccm_valid  (dms_ccm_valid),
      .dms_ccm_beat   (dms_ccm_beat),
      .ccm_dms_ready  (ccm_dms_ready),
      .ccm_tone_valid (ccm_tone_valid),
      .ccm_tone_beat  (ccm_tone_beat),
      .tone_ccm_ready (tone_ccm_ready),
      .ccm_regs_buffer(ccm_regs_buffer)
  );

  // BOOKKEEPING
  int unsigned errors = 0;
  int unsigned frames_sent = 0;
  int unsigned frames_done = 0;
  int unsigned frames_checked[3] = '{0, 0, 0};
  int unsigned input_stalls = 0;
  int unsigned input_beats = 0;
  longint unsigned store_events[2][3];  // [sdn, demosaic][corrected, concealed, invalid]
  bit class_blind = 0;  // denoiser class may differ after a mantissa flip
  int unsigned class_changes = 0;

  frame_settings settings_q[3][$];  // settings of frames in flight, per checked unit
  hdr_frame sent_q[$];  // frames at the denoiser input
  hdr_frame denoised_q[$];  // frames captured at the denoiser output
  rgb_frame demosaiced_q[$];  // frames captured at the demosaic output

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("%0t ERROR %s", $time, what);
  endfunction

  // OUTPUT SINK
  always @(negedge clk) begin
    tone_ccm_ready <= ($urandom_range(99) >= stall_percent);
  end

  // STALL COUNT AT THE INPUT
  always @(posedge clk) begin
    if (rst_n && tnr_sdn_valid) begin
      input_beats += 32'(sdn_tnr_ready);
      input_stalls += 32'(!sdn_tnr_ready);
    end
  end

  // CREDIT STALLS
  // Cycles in which a windowed unit had a beat waiting, every FIFO credit was
  // taken and yet its FIFO was nearly empty, so the credits sat in the
  // pipeline. This means the FIFO is shallower than the credit loop.
  int unsigned credit_stalls[3] = '{0, 0, 0};

  always @(posedge clk) begin
    if (rst_n && !ctrl_all_abort) begin
      credit_stalls[0] += 32'(u_sdn.u_window.skid_valid && !u_sdn.u_window.flushing
                              && !u_sdn.u_window.gap && !u_sdn.u_window.can_issue
                              && u_sdn.u_buffer.count <= 1);
      credit_stalls[1] += 32'(u_demosaic.u_window.skid_valid && !u_demosaic.u_window.flushing
                              && !u_demosaic.u_window.gap && !u_demosaic.u_window.can_issue
                              && u_demosaic.u_buffer.count <= 1);
      credit_stalls[2] += 32'(u_ccm.skid_valid && !u_ccm.skid_ready && u_ccm.u_buffer.count <= 1);
    end
  end

  // STORE EVENTS
  always @(posedge clk) begin
    if (rst_n) begin
      store_events[0][0] += longint'(sdn_regs_store.corrected);
      store_events[0][1] += longint'(sdn_regs_store.concealed);
      store_events[0][2] += longint'(sdn_regs_store.invalid);
      store_events[1][0] += longint'(dms_regs_store.corrected);
      store_events[1][1] += longint'(dms_regs_store.concealed);
      store_events[1][2] += longint'(dms_regs_store.invalid);
    end
  end

  // MARK CHECKS
  function automatic void check_marks(string unit, mark_t mark, stamp_t stamp,
                                      frame_settings settings, int unsigned beat);
    int unsigned beats_per_row;
    int unsigned beats;
    beats_per_row = settings.width / 2;
    beats = beats_per_row * settings.height;
    if (mark.sof != (beat == 0)) fail($sformatf("%s beat %0d: sof %0b", unit, beat, mark.sof));
    if (mark.eol != (beat % beats_per_row == beats_per_row - 1)) begin
      fail($sformatf("%s beat %0d: eol %0b", unit, beat, mark.eol));
    end
    if (mark.eof != (beat == beats - 1))
      fail($sformatf("%s beat %0d: eof %0b", unit, beat, mark.eof));
    if (mark.sof && stamp != settings.stamp) begin
      fail($sformatf("%s: stamp %h, expected %h", unit, stamp, settings.stamp));
    end
  endfunction

  // DENOISER OUTPUT
  hdr_frame    denoised;
  int unsigned denoised_beat;

  always @(posedge clk) begin
    if (rst_n && !ctrl_all_abort && sdn_dms_valid && dms_sdn_ready) begin
      frame_settings settings;
      if (denoised == null) begin
        if (settings_q[0].size() == 0) begin
          fail("denoiser output without a frame");
        end else begin
          settings = settings_q[0][0];
          denoised = new(settings.width, settings.height);
          denoised.stamp = sdn_dms_beat.stamp;
          denoised_beat = 0;
        end
      end
      if (denoised != null) begin
        settings = settings_q[0][0];
        check_marks("sdn", sdn_dms_beat.mark, sdn_dms_beat.stamp, settings, denoised_beat);
        denoised.px[2*denoised_beat]   = sdn_dms_beat.px[0];
        denoised.px[2*denoised_beat+1] = sdn_dms_beat.px[1];
        denoised_beat++;
        if (denoised_beat == settings.width * settings.height / 2) begin
          check_denoised(sent_q.pop_front(), denoised, settings_q[0].pop_front());
          denoised_q.push_back(denoised);
          denoised = null;
        end
      end
    end
  end

  function automatic string show(hdr_t sample);
    return $sformatf("%0d/%0d/%0d", sample.cls, sample.exponent, sample.mantissa);
  endfunction

  function automatic void check_denoised(hdr_frame sent, hdr_frame got, frame_settings settings);
    hdr_frame expected;
    expected = denoise(sent, settings);
    for (int unsigned index = 0; index < got.px.size(); index++) begin
      if (class_blind && got.px[index].cls != expected.px[index].cls) begin
        class_changes++;
        expected.px[index].cls = got.px[index].cls;
      end
      if (got.px[index] != expected.px[index]) begin
        fail($sformatf(
             "sdn frame %0d (%0d, %0d): got %s, expected %s (input %s)",
             frames_checked[0],
             index % got.width,
             index / got.width,
             show(
                 got.px[index]
             ),
             show(
                 expected.px[index]
             ),
             show(
                 sent.px[index]
             )
             ));
      end
    end
    frames_checked[0]++;
  endfunction

  // DEMOSAIC OUTPUT
  rgb_frame    demosaiced;
  int unsigned demosaiced_beat;
  int unsigned rgbir_frames_checked[2] = '{0, 0};  // 2x2, 4x4

  always @(posedge clk) begin
    if (rst_n && !ctrl_all_abort && dms_ccm_valid && ccm_dms_ready) begin
      frame_settings settings;
      if (demosaiced == null) begin
        if (settings_q[1].size() == 0) begin
          fail("demosaic output without a frame");
        end else begin
          settings = settings_q[1][0];
          demosaiced = new(settings.width, settings.height);
          demosaiced.stamp = dms_ccm_beat.stamp;
          demosaiced_beat = 0;
        end
      end
      if (demosaiced != null) begin
        settings = settings_q[1][0];
        check_marks("demosaic", dms_ccm_beat.mark, dms_ccm_beat.stamp, settings, demosaiced_beat);
        for (int lane = 0; lane < 2; lane++) begin
          demosaiced.r[2*demosaiced_beat+lane] = longint'(dms_ccm_beat.px[lane].r);
          demosaiced.g[2*demosaiced_beat+lane] = longint'(dms_ccm_beat.px[lane].g);
          demosaiced.b[2*demosaiced_beat+lane] = longint'(dms_ccm_beat.px[lane].b);
          demosaiced.ir[2*demosaiced_beat+lane] = longint'(dms_ccm_beat.px[lane].ir);
          demosaiced.ir_sat[2*demosaiced_beat+lane] = dms_ccm_beat.px[lane].ir_saturated;
        end
        demosaiced.ir_beat[demosaiced_beat] = dms_ccm_beat.ir;
        demosaiced_beat++;
        if (demosaiced_beat == settings.width * settings.height / 2) begin
          if (denoised_q.size() == 0) begin
            fail("demosaic frame ended before its input");
          end else if (settings.pattern != 0) begin
            check_rgb("demosaic", 1, demosaic_rgbir(denoised_q.pop_front(), settings), demosaiced);
            rgbir_frames_checked[settings.pattern-1]++;
          end else begin
            check_rgb("demosaic", 1, demosaic(denoised_q.pop_front(), settings), demosaiced);
          end
          void'(settings_q[1].pop_front());
          demosaiced_q.push_back(demosaiced);
          demosaiced = null;
        end
      end
    end
  end

  function automatic void check_rgb(string unit, int unsigned which, rgb_frame expected,
                                    rgb_frame got);
    // IR estimates, then the IR sample of each beat, whose value only counts where it is valid
    if (which == 1) begin
      for (int unsigned index = 0; index < got.r.size(); index++) begin
        if (got.ir[index] != expected.ir[index] || got.ir_sat[index] != expected.ir_sat[index])
        begin
          fail($sformatf(
               "%s frame %0d (%0d, %0d): IR estimate %0d saturated %0b, expected %0d %0b",
               unit,
               frames_checked[which],
               index % got.width,
               index / got.width,
               got.ir[index],
               got.ir_sat[index],
               expected.ir[index],
               expected.ir_sat[index]
               ));
        end
      end
    end
    foreach (got.ir_beat[beat]) begin
      if (got.ir_beat[beat].valid != expected.ir_beat[beat].valid
          || (got.ir_beat[beat].valid && got.ir_beat[beat].value != expected.ir_beat[beat].value))
      begin
        fail($sformatf(
             "%s frame %0d beat %0d: IR sample %0b/%0d, expected %0b/%0d",
             unit,
             frames_checked[which],
             beat,
             got.ir_beat[beat].valid,
             got.ir_beat[beat].value,
             expected.ir_beat[beat].valid,
             expected.ir_beat[beat].value
             ));
      end
      if (which == 2 && got.ir_beat[beat] != expected.ir_beat[beat]) begin
        fail($sformatf("%s frame %0d beat %0d: IR field changed", unit, frames_checked[which], beat));
      end
    end
    for (int unsigned index = 0; index < got.r.size(); index++) begin
      if (got.r[index] != expected.r[index] || got.g[index] != expected.g[index]
          || got.b[index] != expected.b[index]) begin
        fail($sformatf(
             "%s frame %0d (%0d, %0d): got %0d %0d %0d, expected %0d %0d %0d",
             unit,
             frames_checked[which],
             index % got.width,
             index / got.width,
             got.r[index],
             got.g[index],
             got.b[index],
             expected.r[index],
             expected.g[index],
             expected.b[index]
             ));
      end
    end
    frames_checked[which]++;
  endfunction

  // COLOUR MATRIX OUTPUT
  rgb_frame    matrixed;
  int unsigned matrixed_beat;

  always @(posedge clk) begin
    if (rst_n && !ctrl_all_abort && ccm_tone_valid && tone_ccm_ready) begin
      frame_settings settings;
      if (matrixed == null) begin
        if (settings_q[2].size() == 0) begin
          fail("colour matrix output without a frame");
        end else begin
          settings = settings_q[2][0];
          matrixed = new(settings.width, settings.height);
          matrixed_beat = 0;
        end
      end
      if (matrixed != null) begin
        settings = settings_q[2][0];
        check_marks("ccm", ccm_tone_beat.mark, ccm_tone_beat.stamp, settings, matrixed_beat);
        for (int lane = 0; lane < 2; lane++) begin
          matrixed.r[2*matrixed_beat+lane] = longint'(ccm_tone_beat.px[lane].r);
          matrixed.g[2*matrixed_beat+lane] = longint'(ccm_tone_beat.px[lane].g);
          matrixed.b[2*matrixed_beat+lane] = longint'(ccm_tone_beat.px[lane].b);
        end
        matrixed.ir_beat[matrixed_beat] = ccm_tone_beat.ir;
        matrixed_beat++;
        if (matrixed_beat == settings.width * settings.height / 2) begin
          if (demosaiced_q.size() == 0) begin
            fail("colour matrix frame ended before its input");
          end else begin
            check_rgb("ccm", 2, colour_matrix(demosaiced_q.pop_front(), settings), matrixed);
          end
          void'(settings_q[2].pop_front());
          matrixed = null;
          frames_done++;
        end
      end
    end
  end

  // PATTERNS
  typedef enum int {
    PATTERN_FLAT,
    PATTERN_EDGE,
    PATTERN_NOISE,
    PATTERN_EXTREME,
    PATTERN_CLASSES
  } pattern_e;

  function automatic longint random_level();
    int unsigned binade;
    binade = $urandom_range(20);
    return longint'($urandom_range(63)) + (longint'($urandom) & ((64'd1 << (binade + 6)) - 1));
  endfunction

  function automatic hdr_t sample_of(longint value, px_class_e cls);
    longint clamped;
    clamped = value;
    if (clamped < 0) clamped = 0;
    if (clamped > LEVEL_MAX) clamped = LEVEL_MAX;
    return to_sample(clamped << 8, cls);
  endfunction

  function automatic hdr_frame make_frame(pattern_e pattern, int unsigned width,
                                          int unsigned height);
    hdr_frame frame;
    longint   phase_level[4];
    longint   dark;
    longint   bright;
    longint   spread;
    int       edge_x;
    int       edge_y;
    frame = new(width, height);
    for (int phase = 0; phase < 4; phase++) phase_level[phase] = random_level();
    dark   = random_level();
    bright = dark + random_level() + 1;
    spread = longint'($urandom_range(6));
    edge_x = int'($urandom_range(width - 1));
    edge_y = int'($urandom_range(height - 1));
    for (int y = 0; y < int'(height); y++) begin
      for (int x = 0; x < int'(width); x++) begin
        longint      value;
        px_class_e   cls;
        hdr_t        sample;
        int unsigned choice;
        int          index;
        cls = CLS_VALID;
        case (pattern)
          PATTERN_FLAT: value = phase_level[2*(y%2)+(x%2)];
          PATTERN_EDGE: begin
            // Vertical, horizontal and diagonal edges in three bands of rows.
            if (y < int'(height) / 3) value = (x < edge_x) ? dark : bright;
            else if (y < 2 * int'(height) / 3) value = (y < edge_y) ? dark : bright;
            else value = (x - y > edge_x - edge_y) ? dark : bright;
            value += longint'($urandom_range(3)) - 1;
          end
          PATTERN_NOISE: begin
            value = phase_level[2*(y%2)+(x%2)];
            value += (longint'($urandom) % ((value >> spread) + 2)) - ((value >> spread) + 2) / 2;
          end
          PATTERN_EXTREME: begin
            choice = $urandom_range(3);
            case (choice)
              0: value = 0;
              1: value = LEVEL_MAX;
              2: value = random_level();
              default: value = (x % 2 == y % 2) ? LEVEL_MAX : 0;
            endcase
          end
          default: begin
            value  = random_level();
            choice = $urandom_range(9);
            case (choice)
              0: cls = CLS_SATURATED;
              1: cls = CLS_CONCEALED;
              2: cls = CLS_INVALID;
              default: cls = CLS_VALID;
            endcase
          end
        endcase
        sample = sample_of(value, cls);
        index = y * int'(width) + x;
        frame.px[index] = sample;
      end
    end
    return frame;
  endfunction

  // SETTINGS
  function automatic frame_settings make_settings(int unsigned width, int unsigned height,
                                                  int unsigned cfa, bit sdn_enable, bit identity);
    frame_settings settings;
    settings = new();
    settings.width = width;
    settings.height = height;
    settings.cfa = cfa;
    settings.sdn_enable = sdn_enable;
    for (int entry = 0; entry < 16; entry++) begin
      settings.strength[entry] = ($urandom_range(4) == 0) ? $urandom_range(255) :
          $urandom_range(128);
    end
    for (int row = 0; row < 3; row++) begin
      for (int col = 0; col < 3; col++) begin
        if (identity) settings.coef[row][col] = (row == col) ? 4096 : 0;
        else if (row == col) settings.coef[row][col] = int'($urandom_range(12288)) - 2048;
        else settings.coef[row][col] = int'($urandom_range(65535)) - 32768;
      end
      settings.offset[row] = identity ? 0 : int'($urandom_range(65535)) - 32768;
      settings.coef_ir[row] = (identity || $urandom_range(2) == 0) ? 0 :
          int'($urandom_range(65535)) - 32768;
    end
    return settings;
  endfunction

  bit camera_mix = 1'b0;  // frames of both cameras, else camera 0 only

  // Program the frame's context and table bank, then start it through the chain.
  task automatic send_frame(hdr_frame frame, frame_settings settings);
    logic ctx;
    logic bank;
    logic camera;
    int unsigned beats_per_row;

    while (frames_done + 1 < frames_sent) @(negedge clk);

    ctx = frames_sent[0];
    bank = ctx ^ seed[0];
    camera = camera_mix ? 1'($urandom_range(1)) : 1'b0;
    settings.stamp = '0;
    settings.stamp.tag = frames_sent[3:0];
    settings.stamp.ctx = ctx;
    settings.stamp.bank = TABLES'($urandom);
    settings.stamp.bank[TBL_SDN] = bank;
    settings.stamp.camera = camera;
    settings.stamp.no_history = 1'($urandom_range(1));
    frame.stamp = settings.stamp;

    regs_all_frame[ctx].width = 12'(settings.width);
    regs_all_frame[ctx].height = 12'(settings.height);
    regs_all_frame[ctx].cfa = cfa_e'(settings.cfa);
    regs_all_frame[ctx].pattern = settings.pattern;
    regs_all_frame[ctx].phase = 4'(settings.phase);
    regs_sdn_cfg[ctx].enable = settings.sdn_enable;
    for (int entry = 0; entry < 16; entry++) begin
      regs_sdn_lut[{camera, bank}][entry] = 8'(settings.strength[entry]);
    end

    // The same bank of the other camera is free, and junk there shows a pick that ignores the camera.
    if (camera_mix) begin
      for (int entry = 0; entry < 16; entry++) begin
        regs_sdn_lut[{!camera, bank}][entry] = 8'($urandom_range(255));
      end
    end
    for (int row = 0; row < 3; row++) begin
      for (int col = 0; col < 3; col++)
      regs_ccm_cfg[ctx].coef[row][col] = 16'(settings.coef[row][col]);
      regs_ccm_cfg[ctx].coef[row][3] = 16'(settings.coef_ir[row]);
      regs_ccm_cfg[ctx].offset[row] = 16'(settings.offset[row]);
    end
    regs_ccm_cfg[ctx].ir_column = settings.pattern != 0;

    for (int unit = 0; unit < 3; unit++) settings_q[unit].push_back(settings);
    sent_q.push_back(frame);
    frames_sent++;

    beats_per_row = settings.width / 2;
    for (int unsigned beat = 0; beat < beats_per_row * settings.height; beat++) begin
      hdr_beat_t in_beat;
      while ($urandom_range(
          99
      ) < gap_percent) begin
        tnr_sdn_valid = 1'b0;
        @(negedge clk);
      end
      in_beat = '0;
      in_beat.mark.sof = beat == 0;
      in_beat.mark.eol = beat % beats_per_row == beats_per_row - 1;
      in_beat.mark.eof = beat == beats_per_row * settings.height - 1;
      in_beat.stamp = in_beat.mark.sof ? settings.stamp : stamp_t'($urandom);
      in_beat.px[0] = frame.px[2*beat];
      in_beat.px[1] = frame.px[2*beat+1];
      tnr_sdn_valid = 1'b1;
      tnr_sdn_beat = in_beat;
      while (!sdn_tnr_ready) @(negedge clk);
      @(negedge clk);
    end
    tnr_sdn_valid = 1'b0;
  endtask

  task automatic wait_drained();
    int unsigned cycles;
    cycles = 0;
    while (frames_done < frames_sent && cycles < 400000) begin
      @(negedge clk);
      cycles++;
    end
    if (frames_done < frames_sent) fail($sformatf("%0d frames stuck", frames_sent - frames_done));
    repeat (4) @(negedge clk);
    if (!(sdn_ctrl_idle && dms_ctrl_idle && ccm_ctrl_idle)) begin
      fail($sformatf(
           "not idle after the last frame: %0b %0b %0b", sdn_ctrl_idle, dms_ctrl_idle, ccm_ctrl_idle
           ));
    end
  endtask

  // ABORT
  // A frame is cut off in the middle and abort is held for 16 cycles. Every
  // unit must be idle after the first of them and stay so.
  task automatic abort_frame(int unsigned width, int unsigned height);
    hdr_frame      frame;
    frame_settings settings;
    frame = make_frame(PATTERN_NOISE, width, height);
    settings = make_settings(width, height, 0, 1'b1, 1'b0);
    fork
      send_frame(frame, settings);
    join_none
    repeat (width * height / 4 + 37) @(negedge clk);
    disable fork;
    tnr_sdn_valid = 1'b0;
    ctrl_all_abort  = 1'b1;
    @(negedge clk);
    if (!(sdn_ctrl_idle && dms_ctrl_idle && ccm_ctrl_idle)) begin
      fail($sformatf(
           "not idle one cycle into the abort: %0b %0b %0b",
           sdn_ctrl_idle,
           dms_ctrl_idle,
           ccm_ctrl_idle
           ));
    end
    repeat (15) @(negedge clk);
    ctrl_all_abort = 1'b0;
    if (!(sdn_ctrl_idle && dms_ctrl_idle && ccm_ctrl_idle)) begin
      fail($sformatf(
           "not idle after abort: %0b %0b %0b", sdn_ctrl_idle, dms_ctrl_idle, ccm_ctrl_idle));
    end
    for (int unit = 0; unit < 3; unit++) settings_q[unit].delete();
    sent_q.delete();
    denoised_q.delete();
    demosaiced_q.delete();
    denoised = null;
    demosaiced = null;
    matrixed = null;
    frames_done = frames_sent;
  endtask

  // LINE STORE FLIPS
  // Every line store RAM is 96 bits wide and built from 32-bit macros, so bit
  // b of a macro word is bit b of a protected word's 24 in the first column
  // and bits b + 8 and b + 16 in the next two. Bit 0 therefore lands in three
  // heads (corrected) and bit 1 in three mantissas (concealed). A flat frame
  // keeps every concealed value equal to the lost one, so only the class of
  // the denoiser output may change.
  task automatic flip_frame(int unsigned width, int unsigned height, int unsigned bit_index);
    hdr_frame        frame;
    frame_settings   settings;
    longint unsigned events_before [2] [3];
    longint unsigned delta         [3];
    int unsigned     expected_kind;
    events_before = store_events;
    expected_kind = (bit_index == 0) ? 0 : 1;
    class_blind = bit_index != 0;
    frame = make_frame(PATTERN_FLAT, width, height);
    settings = make_settings(width, height, 0, 1'b1, 1'b1);
    fork
      send_frame(frame, settings);
    join_none
    repeat (width * 2) @(negedge clk);
    if (dv_ram_pkg::dv_ram_inject("u_sdn.", 3, int'(bit_index)) == 0)
      fail("no RAM in the denoiser");
    if (dv_ram_pkg::dv_ram_inject("u_demosaic.", 3, int'(bit_index)) == 0)
      fail("no RAM in the demosaic");
    wait fork;
    wait_drained();
    class_blind = 0;
    for (int unit = 0; unit < 2; unit++) begin
      for (int kind = 0; kind < 3; kind++)
      delta[kind] = store_events[unit][kind] - events_before[unit][kind];
      $display("tb_spatial: flip in bit %0d, store %0d events %0d/%0d/%0d", bit_index, unit,
               delta[0], delta[1], delta[2]);
      for (int kind = 0; kind < 3; kind++) begin
        if ((delta[kind] != 0) != (kind == int'(expected_kind))) begin
          fail($sformatf(
               "store %0d: flip in bit %0d gave events %0d/%0d/%0d",
               unit,
               bit_index,
               delta[0],
               delta[1],
               delta[2]
               ));
          break;
        end
      end
    end
  endtask

  // RGB-IR FRAMES
  // R and B sites within two pixels of an edge take random classes, so that the taps which replace
  // the edge mirror meet every class.
  function automatic void flag_tile_edges(hdr_frame frame, frame_settings settings);
    for (int y = 0; y < int'(frame.height); y++) begin
      for (int x = 0; x < int'(frame.width); x++) begin
        bit near_edge;
        near_edge = x < 2 || y < 2 || x >= int'(frame.width) - 2 || y >= int'(frame.height) - 2;
        if (near_edge && tile_channel(settings, x, y) inside {"R", "B"}) begin
          hdr_t sample;
          int   index;
          index = y * int'(frame.width) + x;
          sample = frame.px[index];
          sample.cls = px_class_e'($urandom_range(3));
          frame.px[index] = sample;
        end
      end
    end
  endfunction

  // 2x2 frames, then 4x4 frames of all 16 phases with heights that end in every row of the tile.
  task automatic send_rgbir_frames();
    for (int unsigned count = 0; count < 4; count++) begin
      frame_settings settings;
      int unsigned   width;
      width = 64 + 16 * (count % 2);
      settings = make_settings(width, 16 + 2 * count, count, 1'b1, 1'b0);
      settings.pattern = PATTERN_RGBIR_2;
      settings.phase = $urandom_range(7);
      send_frame(make_frame(pattern_e'(count + 1), width, settings.height), settings);
    end
    for (int unsigned phase = 0; phase < 16; phase++) begin
      frame_settings settings;
      hdr_frame      frame;
      int unsigned   width;
      int unsigned   height;
      width = 64 + 16 * (phase % 3);
      height = 16 + 2 * (phase % 4);
      settings = make_settings(width, height, phase % 4, 1'b1, 1'b0);
      settings.pattern = PATTERN_RGBIR_4;
      settings.phase = phase;
      frame = make_frame(pattern_e'(1 + phase % 4), width, height);
      flag_tile_edges(frame, settings);
      send_frame(frame, settings);
    end
    wait_drained();
  endtask

  // RGB-IR DEMOSAIC FRAMES
  // Random levels with a given share of invalid pixels, so that whole rings drop out, and
  // one pixel in ten saturated.
  function automatic hdr_frame make_holes_frame(int unsigned width, int unsigned height,
                                                int unsigned invalid_percent);
    hdr_frame frame;
    frame = new(width, height);
    for (int unsigned index = 0; index < width * height; index++) begin
      px_class_e   cls;
      int unsigned choice;
      choice = $urandom_range(99);
      if (choice < invalid_percent) cls = CLS_INVALID;
      else if (choice < invalid_percent + 10) cls = CLS_SATURATED;
      else if (choice < invalid_percent + 15) cls = CLS_CONCEALED;
      else cls = CLS_VALID;
      frame.px[index] = sample_of(random_level(), cls);
    end
    return frame;
  endfunction

  function automatic frame_settings make_rgbir_settings(int unsigned width, int unsigned height,
                                                        int unsigned pattern, int unsigned phase);
    frame_settings settings;
    settings = make_settings(width, height, $urandom_range(3), 1'($urandom_range(1)), 1'b0);
    settings.pattern = da_pkg::pattern_e'(2'(pattern));
    settings.phase   = phase;
    return settings;
  endfunction

  // Every 2x2 arrangement and every 4x4 phase, with heights that end on either tile row
  // parity, then frames with dense holes for the ring fallback.
  task automatic send_demosaic_rgbir_frames();
    for (int unsigned phase = 0; phase < 8; phase++) begin
      int unsigned height;
      height = 16 + 2 * (phase % 4);
      send_frame(make_frame(pattern_e'(phase % 5), 64, height),
                 make_rgbir_settings(64, height, 1, phase));
    end
    for (int unsigned phase = 0; phase < 16; phase++) begin
      int unsigned height;
      height = 16 + 2 * ((phase + phase / 4) % 4);
      send_frame(make_frame(pattern_e'(phase % 5), 64, height),
                 make_rgbir_settings(64, height, 2, phase));
    end
    for (int unsigned count = 0; count < 6; count++) begin
      int unsigned pattern;
      int unsigned phase;
      pattern = 1 + count % 2;
      phase = (pattern == 1) ? $urandom_range(7) : $urandom_range(15);
      send_frame(make_holes_frame(64, 18, 30 + 10 * count),
                 make_rgbir_settings(64, 18, pattern, phase));
    end
    wait_drained();
    $display("tb_spatial: RGB-IR frames checked, 2x2 %0d, 4x4 %0d", rgbir_frames_checked[0],
             rgbir_frames_checked[1]);
    $display("tb_spatial: 4x4 corners, sdn taps %0d, demosaic partners %0d, stranded %0d",
             corner_taps, corner_partners, stranded_candidates);
    if (corner_taps == 0 || corner_partners == 0 || stranded_candidates == 0) begin
      fail("4x4 corner cases not met");
    end
  endtask

  // SEQUENCE
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("gap=%d", gap_percent));
    void'($value$plusargs("stall=%d", stall_percent));
    void'($value$plusargs("frames=%d", frames_per_cfa));
    with_flips = $test$plusargs("flips");
    void'($urandom(seed));
    $display("tb_spatial: seed %0d, gaps %0d %%, stalls %0d %%", seed, gap_percent, stall_percent);

    regs_all_frame = '0;
    regs_sdn_cfg   = '0;
    regs_sdn_lut   = '0;
    regs_ccm_cfg   = '0;
    tnr_sdn_beat = '0;
    store_events   = '{default: 0};
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // No frame is open after reset
    if (!(sdn_ctrl_idle && dms_ctrl_idle && ccm_ctrl_idle)) begin
      fail($sformatf(
           "not idle after reset: %0b %0b %0b", sdn_ctrl_idle, dms_ctrl_idle, ccm_ctrl_idle));
    end

    // Flat, edge and class patterns at the smallest frame, filter off and on.
    send_frame(make_frame(PATTERN_FLAT, 64, 16), make_settings(64, 16, 0, 1'b0, 1'b1));
    send_frame(make_frame(PATTERN_FLAT, 64, 16), make_settings(64, 16, 1, 1'b1, 1'b1));
    send_frame(make_frame(PATTERN_EDGE, 64, 16), make_settings(64, 16, 2, 1'b1, 1'b0));
    send_frame(make_frame(PATTERN_CLASSES, 64, 16), make_settings(64, 16, 3, 1'b1, 1'b0));
    send_frame(make_frame(PATTERN_CLASSES, 64, 16), make_settings(64, 16, 0, 1'b0, 1'b0));
    send_frame(make_frame(PATTERN_EXTREME, 64, 16), make_settings(64, 16, 1, 1'b1, 1'b0));

    // Every CFA order with every pattern, back to back.
    for (int unsigned cfa = 0; cfa < 4; cfa++) begin
      for (int unsigned count = 0; count < frames_per_cfa; count++) begin
        pattern_e pattern;
        int unsigned width;
        int unsigned height;
        pattern = pattern_e'($urandom_range(4));
        width   = 64 + 16 * $urandom_range(4);
        height  = 16 + 2 * $urandom_range(8);
        send_frame(make_frame(pattern, width, height), make_settings(
                   width, height, cfa, 1'($urandom_range(3) != 0), 1'b0));
      end
    end
    send_frame(make_frame(PATTERN_NOISE, 256, 20), make_settings(256, 20, 2, 1'b1, 1'b0));
    wait_drained();

    // Strength tables picked by camera and bank, frames of both cameras in any order.
    camera_mix = 1'b1;
    for (int unsigned count = 0; count < 8; count++) begin
      send_frame(make_frame(PATTERN_NOISE, 64, 16), make_settings(64, 16, count % 4, 1'b1, 1'b0));
    end
    wait_drained();
    camera_mix = 1'b0;

    send_rgbir_frames();
    send_demosaic_rgbir_frames();

    abort_frame(128, 32);
    send_frame(make_frame(PATTERN_EDGE, 64, 16), make_settings(64, 16, 3, 1'b1, 1'b0));
    wait_drained();

    for (int unit = 0; unit < 2; unit++) begin
      if (store_events[unit][0] + store_events[unit][1] + store_events[unit][2] != 0) begin
        fail($sformatf("store %0d: events without a flip", unit));
      end
    end

    if (with_flips) begin
      flip_frame(64, 16, 0);
      flip_frame(64, 16, 1);
    end

    $display("tb_spatial: %0d frames sent, checked %0d sdn, %0d demosaic, %0d ccm", frames_sent,
             frames_checked[0], frames_checked[1], frames_checked[2]);
    $display("tb_spatial: input beats %0d, stalled cycles %0d, credit stalls %0d %0d %0d",
             input_beats, input_stalls, credit_stalls[0], credit_stalls[1], credit_stalls[2]);
    if (credit_stalls.sum() != 0) fail("credit loop longer than the FIFO");
    $display("tb_spatial: %0d denoiser outputs changed class after a flip", class_changes);
    $display("tb_spatial: store events sdn %0d/%0d/%0d, demosaic %0d/%0d/%0d", store_events[0][0],
             store_events[0][1], store_events[0][2], store_events[1][0], store_events[1][1],
             store_events[1][2]);
    if (frames_checked[2] == 0) fail("no frame checked");
    if (errors != 0) $fatal(1, "tb_spatial: FAILED with %0d errors", errors);
    $display("tb_spatial: PASSED");
    $finish;
  end

  // WATCHDOG
  initial begin
    #40ms;
    $fatal(1, "tb_spatial: timeout");
  end

endmodule
