// Unit test of the HDR merge against a per-pixel reference model.
module tb_merge;
  import da_pkg::*;
  import da_fe_pkg::*;

  localparam longint NMAX = 64'd4095 << 22;
  localparam longint KNEE_MIN = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ctrl_all_abort = 1'b0;
  logic merge_ctrl_idle;
  frame_cfg_t [1:0] regs_all_frame = '0;
  merge_cfg_t [1:0] regs_merge_cfg;
  ghost_lut_t [TABLE_BANKS-1:0] regs_merge_ghost;  // physical bank 2 * camera + bank
  logic fe_merge_valid = 1'b0;
  fe_beat_t fe_merge_beat;
  logic merge_fe_ready;
  logic merge_tnr_valid;
  hdr_beat_t merge_tnr_beat;
  logic tnr_merge_ready = 1'b1;
  event_count_t merge_regs_ghost;
  ecc_status_t merge_regs_buffer;

  always #1 clk = !clk;

  da_merge u_dut (.*);

  int unsigned seed;
  int gap_percent;
  int stall_percent;
  int errors;
  int checked;
  longint ghost_seen;
  longint ghost_expected;
  longint refused_cycles;  // a beat waiting while the unit is not ready

  // Relative error against the same blend in double precision
  real error_sum;
  real error_max;
  longint error_pixels;
  bit measure;
  bit floor_check = 1'b0;

  fe_beat_t send_queue[$];
  hdr_t direct_expected[$];
  bit direct_checking = 1'b0;
  hdr_beat_t expected[$];

  // Default ghost table of the merge chapter.
  localparam int GHOST_DEFAULT[32] = '{
      48,
      48,
      48,
      48,
      48,
      48,
      48,
      48,
      48,
      48,
      48,
      49,
      49,
      51,
      54,
      59,
      68,
      83,
      107,
      144,
      198,
      276,
      387,
      545,
      769,
      1087,
      1537,
      2173,
      3072,
      4345,
      6144,
      8689
  };

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  // SAMPLE VALUES FROM THE RULE OF THE SPECIFICATION
  localparam int CODES = 32768;
  longint code_value[CODES];

  initial begin
    longint base;
    longint step;
    base = 64'd1 << 14;
    for (int code = 0; code < 128; code++) code_value[code] = 128 * longint'(code);
    for (int segment = 0; segment < 80; segment++) begin
      step = (base * 1944) >> 20;
      for (int offset = 0; offset < 24; offset++) code_value[128+24*segment+offset] = base + offset * step;
      base += 24 * step;
    end
    for (int code = 2048; code < CODES; code++) begin
      code_value[code] = (64'd2048 + longint'(code % 2048)) << (code / 2048 + 7);
    end
  end

  // Nearest sample, ties to the larger, clamped at the largest.
  function automatic hdr_t round_sample(longint value, px_class_e cls);
    hdr_t sample;
    int low;
    int high;
    int code;
    low  = 0;
    high = CODES - 1;
    if (value >= code_value[high]) begin
      code = high;
    end else begin
      while (high - low > 1) begin
        int middle;
        middle = (low + high) / 2;
        if (code_value[middle] <= value) low = middle;
        else high = middle;
      end
      code = (2 * value >= code_value[low] + code_value[high]) ? high : low;
    end
    sample.cls = cls;
    {sample.exponent, sample.mantissa} = 15'(code);
    return sample;
  endfunction

  // REFERENCE MODEL OF ONE PIXEL
  function automatic hdr_t merge_pixel(fe_px_t px[4], merge_cfg_t cfg, ghost_lut_t lut, bit four,
                                       output bit ghost);
    longint ratio[4];
    longint norm[4];
    longint fine[4];
    bit clip[4];
    bit unsat[4];
    longint weight[4];
    longint factor[3];
    longint ramp[3];
    longint value;
    int exposures;
    bit all_sat;
    bit clipped;
    hdr_t sample;
    exposures = four ? 4 : 3;
    ratio[0] = 256;
    ratio[1] = longint'(cfg.ratio1);
    ratio[2] = longint'(cfg.ratio2);
    ratio[3] = longint'(cfg.ratio3);
    for (int e = 0; e < 4; e++) begin
      longint product;
      product = (longint'(px[e].gained) * ratio[e]) >> 8;
      clip[e] = (product >> 2) > NMAX;
      fine[e] = (product > 4 * NMAX) ? 4 * NMAX : product;
      norm[e] = fine[e] >> 2;
    end
    for (int e = 0; e < 3; e++) begin
      longint excess;
      longint drop;
      longint knee;
      knee = longint'(cfg.knee[e]);
      if (e == 0 && knee < KNEE_MIN) knee = KNEE_MIN;
      excess = (longint'(px[e].level) > knee) ? longint'(px[e].level) - knee : 0;
      drop = (excess * longint'(cfg.slope[e])) >> 8;
      ramp[e] = 4096 - ((drop < 4096) ? drop : 4096);
    end
    for (int e = 0; e < 4; e++) unsat[e] = !px[e].sat;
    unsat[3] = four && !px[3].sat;
    factor[0] = !unsat[0] ? 0 : (!unsat[1] && !unsat[2] && !unsat[3]) ? 4096 : ramp[0];
    factor[1] = !unsat[1] ? 0 : (!unsat[2] && !unsat[3]) ? 4096 : ramp[1];
    factor[2] = !four ? 4096 : !unsat[2] ? 0 : !unsat[3] ? 4096 : ramp[2];
    weight[0] = factor[0];
    weight[1] = ((4096 - weight[0]) * factor[1]) >> 12;
    weight[2] = ((4096 - weight[0] - weight[1]) * factor[2]) >> 12;
    weight[3] = 4096 - weight[0] - weight[1] - weight[2];
    if (!four && weight[3] != 0) begin
      $display("tb_merge: ERROR model gives exposure 3 weight %0d in a three-exposure frame",
               weight[3]);
      errors++;
    end
    all_sat = 1'b1;
    for (int e = 0; e < exposures; e++) if (unsat[e]) all_sat = 1'b0;

    ghost = 1'b0;
    if (cfg.ghost_enable) begin
      int reference;
      int index;
      longint threshold;
      reference = 0;
      for (int e = 1; e < exposures; e++) if (weight[e] > weight[reference]) reference = e;
      index = 0;
      for (int position = 0; position < 32; position++) begin
        if (((norm[reference] >> 2) >> position) & 1) index = position;
      end
      threshold = longint'(lut[index]) << 12;
      for (int e = 0; e < exposures; e++) begin
        longint difference;
        difference = (norm[e] > norm[reference]) ? norm[e] - norm[reference] : norm[reference] - norm[e];
        if (e != reference && weight[e] > 0 && difference > threshold) ghost = 1'b1;
      end
      if (ghost) for (int e = 0; e < 4; e++) weight[e] = (e == reference) ? 4096 : 0;
    end

    clipped = 1'b0;
    for (int e = 0; e < exposures; e++) if (weight[e] > 0 && clip[e]) clipped = 1'b1;
    value = 8192;
    for (int e = 0; e < exposures; e++) value += weight[e] * fine[e];
    value >>= 14;
    sample = round_sample(value, (all_sat || clipped) ? CLS_SATURATED : CLS_VALID);

    // The gained value is exact, so the double blend starts from it too.
    if (measure && sample.cls == CLS_VALID) begin
      real exact;
      real got;
      real error;
      exact = 0.0;
      for (int e = 0; e < exposures; e++) begin
        exact += real'(weight[e]) / 4096.0 * real'(px[e].gained) / 65536.0 * real'(ratio[e]) / 256.0;
      end
      got = real'(code_value[{sample.exponent, sample.mantissa}]) / 16384.0;
      if (exact == 0.0) begin
        error = (got == 0.0) ? 0.0 : 1.0;
      end else begin
        error = ((got > exact) ? got - exact : exact - got) / exact;
      end
      if (exact >= 1.0 || exact == 0.0) begin
        error_sum += error;
        if (error > error_max) error_max = error;
        error_pixels++;
      end
    end
    if (floor_check && sample.cls == CLS_VALID && {sample.exponent, sample.mantissa} != '0 &&
        code_value[{sample.exponent, sample.mantissa}] < (64'd1 << 14)) begin
      $display("tb_merge: ERROR merged value %0d is below 1.0 under the settings that exclude it",
               code_value[{sample.exponent, sample.mantissa}]);
      errors++;
    end
    return sample;
  endfunction

  // SOURCE AND SINK
  bit source_off = 1'b0;

  always @(posedge clk) begin
    if (source_off) begin
      fe_merge_valid <= 1'b0;
    end else if (!fe_merge_valid || merge_fe_ready) begin
      if (send_queue.size() != 0 && rand_range(1, 100) > gap_percent) begin
        fe_merge_beat  <= send_queue.pop_front();
        fe_merge_valid <= 1'b1;
      end else begin
        fe_merge_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      tnr_merge_ready <= rand_range(1, 100) > stall_percent;
      ghost_seen += longint'(merge_regs_ghost);
      if (merge_regs_buffer != '0) begin
        $display("tb_merge: ERROR output buffer event %b with no flip planted", merge_regs_buffer);
        errors++;
      end
      if (fe_merge_valid && !merge_fe_ready && !ctrl_all_abort) refused_cycles++;
      if (merge_tnr_valid && tnr_merge_ready && !ctrl_all_abort) begin
        if (expected.size() == 0) begin
          $display("tb_merge: ERROR unexpected beat");
          errors++;
        end else begin
          hdr_beat_t want;
          want = expected.pop_front();
          if (!want.mark.sof) want.stamp = merge_tnr_beat.stamp;
          for (int lane = 0; lane < 2 && direct_checking; lane++) begin
            if (merge_tnr_beat.px[lane] !== direct_expected[0]) begin
              $display("tb_merge: ERROR pixel %h, the direct rule gives %h", merge_tnr_beat.px[lane],
                       direct_expected[0]);
              errors++;
            end
            void'(direct_expected.pop_front());
          end
          if (merge_tnr_beat !== want) begin
            if (errors < 20) begin
              $display("tb_merge: ERROR beat %0d: marks %b/%b, lane 0 %h/%h, lane 1 %h/%h",
                       checked, merge_tnr_beat.mark, want.mark, merge_tnr_beat.px[0], want.px[0],
                       merge_tnr_beat.px[1], want.px[1]);
            end
            errors++;
          end
          checked++;
        end
      end
    end
  end

  // Frame state of the model: context, exposure count and bank from the last sof.
  bit model_ctx;
  bit model_four;
  table_bank_t model_bank;
  longint four_beats;

  // Exposure 3 of a three-exposure frame carries whatever the idle lane last
  // held, so the model fills it with noise that must not show in the output.
  task automatic push_beat(fe_beat_t beat);
    hdr_beat_t out;
    if (beat.mark.sof) begin
      model_ctx  = beat.stamp.ctx;
      model_four = regs_all_frame[model_ctx].four_exposures;
      model_bank = table_bank(beat.stamp, TBL_GHOST);
    end
    if (!model_four) begin
      for (int lane = 0; lane < 2; lane++) begin
        beat.px[3][lane] = '{
            sat: 1'($urandom),
            level: level_t'($urandom),
            gained: gained_t'($urandom)
        };
      end
    end else begin
      four_beats++;
    end
    out.mark  = beat.mark;
    out.stamp = beat.stamp;
    for (int lane = 0; lane < 2; lane++) begin
      fe_px_t px[4];
      bit ghost;
      for (int e = 0; e < 4; e++) px[e] = beat.px[e][lane];
      out.px[lane] = merge_pixel(px, regs_merge_cfg[model_ctx], regs_merge_ghost[model_bank],
                                 model_four, ghost);
      ghost_expected += longint'(ghost);
    end
    expected.push_back(out);
    send_queue.push_back(beat);
  endtask

  // A pixel whose exposures see the same scene level, with noise and clipping.
  function automatic fe_px_t [3:0] scene_pixel(merge_cfg_t cfg, int level0);
    fe_px_t [3:0] px;
    longint ratio[4];
    ratio[0] = 256;
    ratio[1] = longint'(cfg.ratio1);
    ratio[2] = longint'(cfg.ratio2);
    ratio[3] = longint'(cfg.ratio3);
    for (int e = 0; e < 4; e++) begin
      longint level;
      longint gain;
      level = (longint'(level0) * 256) / ((ratio[e] == 0) ? 1 : ratio[e]) + rand_range(-3, 3);
      if (level < 0) level = 0;
      px[e].sat = level >= 4000;
      if (level > 4095) level = 4095;
      gain = 65536 + rand_range(0, 60000);
      px[e].level = level_t'(level);
      px[e].gained = gained_t'(level * gain);
    end
    return px;
  endfunction

  function automatic fe_beat_t blank_beat(bit sof, bit eol, bit eof, bit ctx, int bank);
    fe_beat_t beat;
    beat = '0;
    beat.mark.sof = sof;
    beat.mark.eol = eol;
    beat.mark.eof = eof;
    beat.stamp.ctx = ctx;
    beat.stamp.camera = bank[1];
    beat.stamp.bank[TBL_GHOST] = bank[0];
    beat.stamp.tag = 4'($urandom);
    return beat;
  endfunction

  task automatic wait_drained(string name);
    int cycles;
    cycles = 0;
    while ((send_queue.size() != 0 || expected.size() != 0 || !merge_ctrl_idle) && cycles < 100000) begin
      @(posedge clk);
      cycles++;
    end
    if (cycles >= 100000) begin
      $display("tb_merge: ERROR %s: %0d beats outstanding", name, expected.size());
      errors++;
    end
    repeat (4) @(posedge clk);
    if (ghost_seen != ghost_expected) begin
      $display("tb_merge: ERROR %s: %0d ghost pixels counted, expected %0d", name, ghost_seen,
               ghost_expected);
      errors++;
    end
    $display("tb_merge: %s: %0d beats checked, %0d ghost pixels", name, checked, ghost_seen);
  endtask

  function automatic merge_cfg_t reset_cfg();
    merge_cfg_t cfg;
    cfg.ratio1 = 16'h0100;
    cfg.ratio2 = 16'h0100;
    cfg.ratio3 = 16'h0100;
    cfg.knee = {3{12'd4095}};
    cfg.slope = '0;
    cfg.ghost_enable = 1'b0;
    return cfg;
  endfunction

  initial begin
    fe_beat_t beat;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 0;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 0;
    void'($urandom(seed));
    errors = 0;
    checked = 0;
    ghost_seen = 0;
    ghost_expected = 0;
    four_beats = 0;
    refused_cycles = 0;
    error_sum = 0.0;
    error_max = 0.0;
    error_pixels = 0;
    measure = 1'b0;
    regs_merge_cfg[0] = reset_cfg();
    regs_merge_cfg[1] = reset_cfg();
    for (int index = 0; index < 32; index++) begin
      regs_merge_ghost[0][index] = 16'(GHOST_DEFAULT[index]);
      for (int bank = 1; bank < TABLE_BANKS; bank++) begin
        regs_merge_ghost[bank][index] = 16'(rand_range(0, 4000));
      end
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Long exposure saturated while the short ones read zero
    regs_merge_cfg[0] = reset_cfg();
    regs_merge_cfg[0].ratio1 = 16'h0800;
    regs_merge_cfg[0].ratio2 = 16'h4000;
    regs_merge_cfg[0].ghost_enable = 1'b1;
    beat = blank_beat(1'b1, 1'b0, 1'b0, 1'b0, 1'b0);
    for (int lane = 0; lane < 2; lane++) begin
      beat.px[0][lane] = '{sat: 1'b1, level: 12'd4095, gained: gained_t'(64'd4095 * 65536)};
    end
    push_beat(beat);
    beat = blank_beat(1'b0, 1'b1, 1'b1, 1'b0, 1'b0);
    beat.px[0][0] = '{sat: 1'b1, level: 12'd4095, gained: gained_t'(64'd4095 * 70000)};
    beat.px[0][1] = '{sat: 1'b1, level: 12'd3000, gained: gained_t'(64'd3000 * 70000)};
    beat.px[1][1] = '{sat: 1'b1, level: 12'd4095, gained: gained_t'(64'd4095 * 70000)};
    push_beat(beat);
    wait_drained("long saturated, short zero");
    if (u_dut.merge_tnr_beat.px[0] !== '0) begin
      $display("tb_merge: ERROR zero short exposures gave %h", u_dut.merge_tnr_beat.px[0]);
      errors++;
    end

    // Every exposure saturated, and a clipped normalization
    beat = blank_beat(1'b1, 1'b1, 1'b1, 1'b0, 1'b0);
    for (int e = 0; e < 3; e++) begin
      beat.px[e][0] = '{sat: 1'b1, level: 12'd4095, gained: gained_t'(64'd4095 * 262080)};
      beat.px[e][1] = '{sat: e == 0, level: 12'd4095, gained: gained_t'(64'd4095 * 262080)};
    end
    regs_merge_cfg[0].ratio2 = 16'hffff;
    push_beat(beat);
    wait_drained("all saturated and clipped");

    // Four exposures: the longer ones saturated while the rest read zero, then
    // every exposure saturated, with exposure 3 carrying the value
    regs_all_frame[0].four_exposures = 1'b1;
    regs_merge_cfg[0] = reset_cfg();
    regs_merge_cfg[0].ratio1 = 16'h0400;
    regs_merge_cfg[0].ratio2 = 16'h1000;
    regs_merge_cfg[0].ratio3 = 16'h4000;
    regs_merge_cfg[0].knee = {12'd1000, 12'd1500, 12'd2000};
    regs_merge_cfg[0].slope = {16'd700, 16'd400, 16'd200};
    regs_merge_cfg[0].ghost_enable = 1'b1;
    for (int index = 0; index < 16; index++) begin
      int saturated;
      saturated = index % 4 + 1;
      beat = blank_beat(index == 0, index % 4 == 3, index == 15, 1'b0, 1'b0);
      for (int lane = 0; lane < 2; lane++) begin
        for (int e = 0; e < saturated; e++) begin
          longint gain;
          gain = 65536 + rand_range(0, 60000);
          beat.px[e][lane] = '{
              sat: 1'b1,
              level: level_t'(rand_range(4000, 4095)),
              gained: gained_t'(64'd4095 * gain)
          };
        end
        if (saturated == 4) begin
          longint fine;
          fine = (longint'(beat.px[3][lane].gained) * 16'h4000) >> 8;
          direct_expected.push_back(round_sample((fine + 2) >> 2, CLS_SATURATED));
        end else begin
          direct_expected.push_back(round_sample(0, CLS_VALID));
        end
      end
      push_beat(beat);
    end
    direct_checking = 1'b1;
    wait_drained("four exposures, long saturated and short zero");
    direct_checking = 1'b0;

    // Every saturation pattern of four exposures, at scene levels around the knees
    for (int index = 0; index < 256; index++) begin
      beat = blank_beat(index == 0, index % 16 == 15, index == 255, 1'b0, 1'b0);
      for (int lane = 0; lane < 2; lane++) begin
        fe_px_t [3:0] px;
        px = scene_pixel(regs_merge_cfg[0], rand_range(0, 4095 * 64));
        for (int e = 0; e < 4; e++) begin
          px[e].sat = ((index + 5 * lane) >> e) & 1;
          beat.px[e][lane] = px[e];
        end
      end
      push_beat(beat);
    end
    wait_drained("four exposures, saturation patterns");
    regs_all_frame[0].four_exposures = 1'b0;

    // Rounding: midpoints of random codes of every exponent and every
    // exponent-0 segment, and the values on either side. Below 2^28 exposure 0
    // carries the value exactly; above, exposure 1 at a ratio of 64 in steps of 16.
    regs_merge_cfg[1] = reset_cfg();
    regs_merge_cfg[1].ratio1 = 16'h4000;
    for (int group = 0; group < 96; group++) begin
      int code;
      longint midpoint;
      if (group < 80) code = 128 + 24 * group + rand_range(0, 23);
      else if (group == 80) code = rand_range(0, 127);
      else code = 2048 * (group - 81) + rand_range(0, 2047);
      if (code >= CODES - 1) code = CODES - 2;
      midpoint = (code_value[code] + code_value[code+1] + 1) / 2;
      for (int offset = -2; offset <= 2; offset++) begin
        longint value;
        value = midpoint + ((midpoint < (64'd1 << 28)) ? offset : 16 * offset);
        beat = blank_beat(group == 0 && offset == -2, offset == 2, group == 95 && offset == 2, 1'b1,
                          1'b1);
        for (int lane = 0; lane < 2; lane++) begin
          if (value < (64'd1 << 28)) begin
            beat.px[0][lane] = '{
                sat: 1'b0,
                level: 12'd100,
                gained: gained_t'((value + lane) << 2)
            };
          end else begin
            beat.px[0][lane] = '{sat: 1'b1, level: 12'd4095, gained: gained_t'(64'd4095 << 16)};
            beat.px[1][lane] = '{
                sat: 1'b0,
                level: 12'd100,
                gained: gained_t'((value >> 4) + lane)
            };
          end
        end
        push_beat(beat);
      end
    end
    wait_drained("rounding");

    // Dark pixels: exposure 0 at level 1 and the others at 0 keep exposure 0's
    // own gained level, even with a knee of 0 and the steepest slope.
    regs_merge_cfg[0] = reset_cfg();
    regs_merge_cfg[0].ratio1 = 16'h0400;
    regs_merge_cfg[0].ratio2 = 16'h1000;
    regs_merge_cfg[0].knee[0] = 12'd0;
    regs_merge_cfg[0].slope[0] = 16'hffff;
    regs_merge_cfg[0].ghost_enable = 1'b1;
    for (int index = 0; index < 32; index++) begin
      if (index == 16) begin
        direct_checking = 1'b1;
        wait_drained("dark pixels, three exposures");
        regs_all_frame[0].four_exposures = 1'b1;
      end
      beat = blank_beat(index % 16 == 0, index % 8 == 7, index % 16 == 15, 1'b0, 1'b0);
      for (int lane = 0; lane < 2; lane++) begin
        longint gain;
        int level;
        level = (index % 16 < 8) ? 1 : rand_range(1, 64);
        gain = 65536 + rand_range(0, 196544);
        beat.px[0][lane] = '{sat: 1'b0, level: level_t'(level), gained: gained_t'(level * gain)};
        direct_expected.push_back(round_sample((level * gain + 2) >> 2, CLS_VALID));  // blend rounds u20.16 half up
      end
      push_beat(beat);
    end
    wait_drained("dark pixels, four exposures");
    regs_all_frame[0].four_exposures = 1'b0;
    direct_checking = 1'b0;
    if (direct_expected.size() != 0) begin
      $display("tb_merge: ERROR %0d pixels of the direct rule not seen", direct_expected.size());
      errors++;
    end

    // Ghost fallback: two exposures share the weight and disagree
    regs_merge_cfg[0] = reset_cfg();
    regs_merge_cfg[0].ratio1 = 16'h0400;
    regs_merge_cfg[0].ratio2 = 16'h1000;
    regs_merge_cfg[0].knee[0] = 12'd2000;
    regs_merge_cfg[0].slope[0] = 16'd512;
    regs_merge_cfg[0].knee[1] = 12'd2500;
    regs_merge_cfg[0].slope[1] = 16'd300;
    regs_merge_cfg[0].ghost_enable = 1'b1;
    for (int index = 0; index < 64; index++) begin
      beat = blank_beat(index == 0, index % 8 == 7, index == 63, 1'b0, 1'b0);
      for (int lane = 0; lane < 2; lane++) begin
        fe_px_t [3:0] px;
        px = scene_pixel(regs_merge_cfg[0], rand_range(2000, 3900));
        if (index % 3 == 0) begin
          px[1].gained =
              gained_t'(longint'(px[1].gained) * rand_range(2, 3));  // moved between exposures
        end
        for (int e = 0; e < 4; e++) beat.px[e][lane] = px[e];
      end
      push_beat(beat);
    end
    wait_drained("ghost fallback");
    if (ghost_seen == 0) begin
      $display("tb_merge: ERROR no ghost pixel in the ghost test");
      errors++;
    end

    // Ghosts against exposure 3: exposures 2 and 3 share the weight, either may
    // be the reference, and exposure 3 moved in every third pixel
    begin
      longint ghosts_before;
      ghosts_before = ghost_seen;
      regs_all_frame[0].four_exposures = 1'b1;
      regs_merge_cfg[0] = reset_cfg();
      regs_merge_cfg[0].ratio1 = 16'h0400;
      regs_merge_cfg[0].ratio2 = 16'h1000;
      regs_merge_cfg[0].ratio3 = 16'h4000;
      regs_merge_cfg[0].knee = {12'd1500, 12'd2500, 12'd2000};
      regs_merge_cfg[0].slope = {16'd300, 16'd300, 16'd512};
      regs_merge_cfg[0].ghost_enable = 1'b1;
      for (int index = 0; index < 64; index++) begin
        beat = blank_beat(index == 0, index % 8 == 7, index == 63, 1'b0, 1'b0);
        for (int lane = 0; lane < 2; lane++) begin
          fe_px_t [3:0] px;
          px = scene_pixel(regs_merge_cfg[0], rand_range(16 * 1500, 16 * 3900));
          if (index % 3 == 0) begin
            px[3].gained = gained_t'(longint'(px[3].gained) * rand_range(2, 3));
          end
          for (int e = 0; e < 4; e++) beat.px[e][lane] = px[e];
        end
        push_beat(beat);
      end
      wait_drained("ghosts against exposure 3");

      // Exposures 2 and 3 tie at 2048 with exposures 0 and 1 saturated, and
      // exposure 2 must be the reference.
      regs_merge_cfg[0].knee[2]  = 12'd1000;
      regs_merge_cfg[0].slope[2] = 16'd256;
      for (int index = 0; index < 8; index++) begin
        beat = blank_beat(index == 0, index == 7, index == 7, 1'b0, 1'b0);
        for (int lane = 0; lane < 2; lane++) begin
          fe_px_t [3:0] px;
          px = scene_pixel(regs_merge_cfg[0], 16 * 3048);
          px[0].sat = 1'b1;
          px[1].sat = 1'b1;
          px[2] = '{sat: 1'b0, level: 12'd3048, gained: gained_t'(64'd3048 * 65536)};
          px[3].gained = gained_t'(longint'(px[3].gained) * (2 + lane));
          for (int e = 0; e < 4; e++) beat.px[e][lane] = px[e];
          direct_expected.push_back(round_sample(((64'd3048 << 16) * 16 + 2) >> 2, CLS_VALID));
        end
        push_beat(beat);
      end
      direct_checking = 1'b1;
      wait_drained("exposures 2 and 3 tied");
      direct_checking = 1'b0;
      regs_all_frame[0].four_exposures = 1'b0;
      if (ghost_seen == ghosts_before) begin
        $display("tb_merge: ERROR no ghost pixel against exposure 3");
        errors++;
      end
    end

    // Dark scenes under the settings of the specification that keep every
    // nonzero valid value at 1.0 or above: ghost entries 0, 12 and 13 small,
    // then every slope 0 with ghost detection off.
    floor_check = 1'b1;
    for (int frame = 0; frame < 6; frame++) begin
      merge_cfg_t cfg;
      cfg = reset_cfg();
      cfg.ratio1 = 16'(rand_range(256, 1024));
      cfg.ratio2 = 16'(rand_range(int'(cfg.ratio1), 4096));
      cfg.ratio3 = 16'(rand_range(int'(cfg.ratio2), 4096));
      if (frame != 3 && frame != 5) begin
        for (int e = 0; e < 3; e++) begin
          cfg.knee[e]  = 12'(rand_range(0, 200));
          cfg.slope[e] = 16'($urandom);
        end
        cfg.ghost_enable = 1'b1;
      end
      regs_all_frame[frame[0]].four_exposures = frame >= 4;
      regs_merge_cfg[frame[0]] = cfg;
      regs_merge_ghost[frame[0]][0] = 16'd3;
      regs_merge_ghost[frame[0]][12] = 16'd3;
      regs_merge_ghost[frame[0]][13] = 16'd7;
      for (int index = 0; index < 200; index++) begin
        beat = blank_beat(index == 0, index % 20 == 19, index == 199, frame[0], frame[0]);
        for (int lane = 0; lane < 2; lane++) begin
          fe_px_t [3:0] px;
          px = scene_pixel(cfg, rand_range(0, 1 << rand_range(0, 10)));
          for (int e = 0; e < 4; e++) beat.px[e][lane] = px[e];
        end
        push_beat(beat);
      end
      wait_drained($sformatf("dark scene %0d", frame));
    end
    floor_check = 1'b0;
    regs_all_frame = '0;
    for (int index = 0; index < 32; index++) begin
      regs_merge_ghost[0][index] = 16'(GHOST_DEFAULT[index]);
      regs_merge_ghost[1][index] = 16'(rand_range(0, 4000));
    end

    // Random frames in both contexts and on both cameras with random settings,
    // each context switching between three and four exposures every other
    // frame, with the error against double precision measured on valid pixels
    // of value 1 and above
    measure = 1'b1;
    for (int frame = 0; frame < 12; frame++) begin
      bit ctx;
      ctx = frame[0];
      regs_all_frame[ctx].four_exposures = frame[1];
      regs_merge_cfg[ctx].ratio1 = 16'(rand_range(256, 4096));
      regs_merge_cfg[ctx].ratio2 = 16'(rand_range(int'(regs_merge_cfg[ctx].ratio1), 65535));
      regs_merge_cfg[ctx].ratio3 = 16'(rand_range(int'(regs_merge_cfg[ctx].ratio2), 65535));
      for (int e = 0; e < 3; e++) regs_merge_cfg[ctx].knee[e] = 12'(rand_range(0, 4095));
      regs_merge_cfg[ctx].slope[0] = 16'($urandom);
      regs_merge_cfg[ctx].slope[1] = 16'(rand_range(0, 2000));
      regs_merge_cfg[ctx].slope[2] = (frame % 3 == 0) ? 16'($urandom) : 16'(rand_range(0, 2000));
      regs_merge_cfg[ctx].ghost_enable = 1'($urandom);
      if (frame >= 10) begin
        regs_merge_cfg[ctx].ratio1 = 16'($urandom);
        regs_merge_cfg[ctx].ratio2 = 16'($urandom);
        regs_merge_cfg[ctx].ratio3 = 16'($urandom);
      end
      for (int index = 0; index < 400; index++) begin
        beat = blank_beat(index == 0, index % 20 == 19, index == 399, ctx, frame % TABLE_BANKS);
        for (int lane = 0; lane < 2; lane++) begin
          fe_px_t [3:0] px;
          px = scene_pixel(regs_merge_cfg[ctx], (index % 2 == 0) ? rand_range(0, 4095 * 64) :
                                                rand_range(0, 1 << rand_range(0, 12)));
          if (rand_range(1, 10) == 1) px[rand_range(0, 3)].gained = gained_t'($urandom);
          for (int e = 0; e < 4; e++) beat.px[e][lane] = px[e];
        end
        push_beat(beat);
      end
      wait_drained($sformatf("random frame %0d", frame));
    end

    // Frames of either mode back to back with beats of the last one in flight,
    // and the exposure count of a context flipped after its frame's sof was
    // taken, which must not reach that frame
    for (int frame = 0; frame < 6; frame++) begin
      bit ctx;
      ctx = frame[0];
      regs_all_frame[ctx].four_exposures = !ctx;
      for (int index = 0; index < 100; index++) begin
        beat = blank_beat(index == 0, index % 20 == 19, index == 99, ctx, frame % TABLE_BANKS);
        for (int lane = 0; lane < 2; lane++) begin
          fe_px_t [3:0] px;
          px = scene_pixel(regs_merge_cfg[ctx], rand_range(0, 4095 * 64));
          for (int e = 0; e < 4; e++) beat.px[e][lane] = px[e];
        end
        push_beat(beat);
      end
    end
    wait_drained("three and four exposures back to back");
    regs_merge_cfg[0] = reset_cfg();
    regs_merge_cfg[0].ratio1 = 16'h0400;
    regs_merge_cfg[0].ratio2 = 16'h1000;
    regs_merge_cfg[0].ratio3 = 16'h4000;
    regs_merge_cfg[0].knee[2] = 12'd200;
    regs_merge_cfg[0].slope[2] = 16'd400;
    for (int frame = 0; frame < 2; frame++) begin
      for (int index = 0; index < 100; index++) begin
        beat = blank_beat(index == 0, index % 20 == 19, index == 99, 1'b0, 1'b0);
        for (int lane = 0; lane < 2; lane++) begin
          fe_px_t [3:0] px;
          px = scene_pixel(regs_merge_cfg[0], rand_range(0, 4095 * 64));
          for (int e = 0; e < 4; e++) beat.px[e][lane] = px[e];
        end
        push_beat(beat);
      end
      while (send_queue.size() > 97) @(posedge clk);
      regs_all_frame[0].four_exposures = !regs_all_frame[0].four_exposures;
      wait_drained($sformatf("exposure count flipped in frame %0d", frame));
    end
    regs_all_frame = '0;

    measure = 1'b0;
    $display("tb_merge: MRED %.5f %%, MaxRED %.5f %% over %0d valid pixels of 1 and above",
             100.0 * error_sum / real'(error_pixels), 100.0 * error_max, error_pixels);
    if (error_sum / real'(error_pixels) > 0.0005 || error_max > 0.001) begin
      $display("tb_merge: ERROR accuracy target missed");
      errors++;
    end

    // Ghost table picked by camera and bank: the frame's own bank flags every disagreement and the
    // other three flag none, so a frame that reads a wrong bank shows in its samples.
    for (int frame = 0; frame < 2 * TABLE_BANKS; frame++) begin
      int bank;
      bit ctx;
      longint ghosts_before;
      bank = frame % TABLE_BANKS;
      ctx = frame[2];
      regs_all_frame[ctx].four_exposures = frame[0];
      regs_merge_cfg[ctx] = reset_cfg();
      regs_merge_cfg[ctx].ratio1 = 16'h0400;
      regs_merge_cfg[ctx].ratio2 = 16'h1000;
      regs_merge_cfg[ctx].knee[0] = 12'd2000;
      regs_merge_cfg[ctx].slope[0] = 16'd512;
      regs_merge_cfg[ctx].knee[1] = 12'd2500;
      regs_merge_cfg[ctx].slope[1] = 16'd300;
      regs_merge_cfg[ctx].ghost_enable = 1'b1;
      for (int other = 0; other < TABLE_BANKS; other++) begin
        for (int index = 0; index < 32; index++) begin
          regs_merge_ghost[other][index] = (other == bank) ? 16'(rand_range(0, 8)) : 16'hffff;
        end
      end
      ghosts_before = ghost_seen;
      for (int index = 0; index < 64; index++) begin
        beat = blank_beat(index == 0, index % 8 == 7, index == 63, ctx, bank);
        for (int lane = 0; lane < 2; lane++) begin
          fe_px_t [3:0] px;
          px = scene_pixel(regs_merge_cfg[ctx], rand_range(2000, 3900));
          if (index % 3 == 0) px[1].gained = gained_t'(longint'(px[1].gained) * 3);
          for (int e = 0; e < 4; e++) beat.px[e][lane] = px[e];
        end
        push_beat(beat);
      end
      wait_drained($sformatf("ghost table of camera %0d bank %0d, %0d exposures", bank / 2, bank % 2,
                             3 + frame[0]));
      if (ghost_seen == ghosts_before) begin
        $display("tb_merge: ERROR no ghost pixel with the table of physical bank %0d", bank);
        errors++;
      end
    end

    // Abort with beats in flight
    for (int index = 0; index < 100; index++) begin
      beat = blank_beat(index == 0, 1'b0, 1'b0, 1'b0, 1'b0);
      push_beat(beat);
    end
    repeat (30) @(posedge clk);
    ctrl_all_abort <= 1'b1;
    source_off = 1'b1;
    @(posedge clk);
    ctrl_all_abort <= 1'b0;
    send_queue.delete();
    expected.delete();
    @(posedge clk);
    if (!merge_ctrl_idle) begin
      $display("tb_merge: ERROR not idle after abort");
      errors++;
    end
    repeat (40) @(posedge clk);
    if (merge_tnr_valid) begin
      $display("tb_merge: ERROR beat after abort");
      errors++;
    end

    if (stall_percent == 0 && refused_cycles != 0) begin
      $display("tb_merge: ERROR %0d refused cycles without stalls", refused_cycles);
      errors++;
    end
    $display("tb_merge: %0d cycles with a beat refused", refused_cycles);
    if (direct_expected.size() != 0) begin
      $display("tb_merge: ERROR %0d pixels of the direct rule not seen", direct_expected.size());
      errors++;
    end
    if (four_beats == 0) begin
      $display("tb_merge: ERROR no four-exposure beat sent");
      errors++;
    end
    if (errors == 0) begin
      $display("tb_merge: PASS, %0d beats, %0d of four exposures", checked, four_beats);
    end else begin
      $display("tb_merge: FAIL, %0d errors", errors);
    end
    if (errors != 0) $fatal(1, "tb_merge: FAILED");
    $finish;
  end

  initial begin
    #10000000;
    $fatal(1, "tb_merge: timeout");
  end

endmodule
