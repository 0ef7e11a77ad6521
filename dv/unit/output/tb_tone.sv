// Tone curve against a reference written from the tone chapter.
module tb_tone;

  timeunit 1ns; timeprecision 1ps;

  import da_pkg::*;

  // SETTINGS FROM PLUSARGS
  int unsigned seed = 1;
  int unsigned gap_percent = 0;  // input cycles left idle
  int unsigned stall_percent = 0;  // output cycles with ready low

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n;
  logic ctrl_all_abort = 1'b0;

  always #1 clk = ~clk;

  // An edge on rst_n before the first clock resets every flop.
  initial #0.5 rst_n = 1'b0;

  // DEVICE UNDER TEST
  tone_cfg_t   [1:0] regs_tone_cfg;
  tone_lut_t   [1:0] regs_tone_lut;
  logic              ccm_tone_valid = 1'b0;
  rgb_beat_t         ccm_tone_beat;
  logic              tone_ccm_ready;
  logic              tone_out_valid;
  disp_beat_t        tone_out_beat;
  logic              out_tone_ready = 1'b0;
  logic              tone_ctrl_idle;
  ecc_status_t       tone_regs_buffer;
  frame_cfg_t  [1:0] regs_all_frame;
  logic              tone_stats_valid;
  rgb_beat_t         tone_stats_beat;
  logic              stats_tone_ready = 1'b1;
  logic              stats_tone_gain_valid = 1'b0;
  zone_t             stats_tone_gain_zone = '0;
  gain_t             stats_tone_gain = '0;
  logic              stats_tone_built = 1'b0;

  da_tone u_tone (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctrl_all_abort  (ctrl_all_abort),
      .tone_ctrl_idle  (tone_ctrl_idle),
      .regs_tone_cfg   (regs_tone_cfg),
      .regs_tone_lut   (regs_tone_lut),
      .ccm_tone_valid  (ccm_tone_valid),
      .ccm_tone_beat   (ccm_tone_beat),
      .tone_ccm_ready  (tone_ccm_ready),
      .tone_out_valid  (tone_out_valid),
      .tone_out_beat   (tone_out_beat),
      .out_tone_ready  (out_tone_ready),
      .regs_all_frame  (regs_all_frame),
      .tone_stats_valid(tone_stats_valid),
      .tone_stats_beat (tone_stats_beat),
      .stats_tone_ready(stats_tone_ready),
      .stats_tone_gain_valid(stats_tone_gain_valid),
      .stats_tone_gain_zone(stats_tone_gain_zone),
      .stats_tone_gain(stats_tone_gain),
      .stats_tone_built(stats_tone_built),
      .tone_regs_buffer(tone_regs_buffer)
  );

  // REFERENCE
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

  function automatic tone_lut_t default_table();
    tone_lut_t nodes;
    for (int s = 0; s < TONE_ENTRIES; s++) begin
      nodes[s] = 12'($rtoi(4095.0 * $pow(real'(s) / 127.0, 0.75) + 0.5));
    end
    return nodes;
  endfunction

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

  // CHECKING
  int unsigned errors = 0;
  int unsigned beats_out = 0;
  int unsigned stalls = 0;
  disp_beat_t expected[$];

  always @(negedge clk) begin
    out_tone_ready <= ($urandom_range(99) >= stall_percent);
  end

  always @(posedge clk) begin
    if (rst_n && !ctrl_all_abort && tone_out_valid && out_tone_ready) begin
      if (expected.size() == 0) begin
        errors++;
        $error("tb_tone: output beat with none expected");
      end else begin
        disp_beat_t want;
        want = expected.pop_front();
        if (tone_out_beat !== want) begin
          errors++;
          if (errors < 20) begin
            $error("tb_tone: beat %0d got %h want %h", beats_out, tone_out_beat, want);
          end
        end
      end
      beats_out++;
    end
    if (rst_n && ccm_tone_valid && !tone_ccm_ready) stalls++;
  end

  // STIMULUS
  task automatic send_frame(input int width, input int height, input stamp_t stamp,
                            input int abort_at);
    int beats;
    int index;
    beats = width / 2 * height;
    index = 0;
    for (int row = 0; row < height; row++) begin
      for (int column = 0; column < width / 2; column++) begin
        rgb_beat_t  beat;
        disp_beat_t want;
        while ($urandom_range(
            99
        ) < gap_percent) begin
          ccm_tone_valid = 1'b0;
          @(negedge clk);
        end
        if (index == abort_at) begin
          ccm_tone_valid = 1'b0;
          ctrl_all_abort = 1'b1;
          @(negedge clk);
          if (!tone_ctrl_idle) begin
            errors++;
            $error("tb_tone: not idle in the cycle after the abort");
          end
          repeat (3) @(negedge clk);
          ctrl_all_abort = 1'b0;
          expected.delete();
          @(negedge clk);
          return;
        end
        beat.mark.sof = (index == 0);
        beat.mark.eol = (column == width / 2 - 1);
        beat.mark.eof = (index == beats - 1);
        beat.stamp = beat.mark.sof ? stamp : stamp_t'($urandom);
        for (int lane = 0; lane < LANES; lane++) begin
          beat.px[lane].r = pick_value();
          beat.px[lane].g = pick_value();
          beat.px[lane].b = pick_value();
        end
        want.mark  = beat.mark;
        want.stamp = beat.stamp;
        for (int lane = 0; lane < LANES; lane++) begin
          want.px[lane].r = curve(beat.px[lane].r, regs_tone_lut[stamp.bank[TBL_TONE]],
                                  regs_tone_cfg[stamp.ctx].enable);
          want.px[lane].g = curve(beat.px[lane].g, regs_tone_lut[stamp.bank[TBL_TONE]],
                                  regs_tone_cfg[stamp.ctx].enable);
          want.px[lane].b = curve(beat.px[lane].b, regs_tone_lut[stamp.bank[TBL_TONE]],
                                  regs_tone_cfg[stamp.ctx].enable);
        end
        ccm_tone_valid = 1'b1;
        ccm_tone_beat  = beat;
        while (!tone_ccm_ready) @(negedge clk);
        expected.push_back(want);
        @(negedge clk);
        index++;
      end
    end
    ccm_tone_valid = 1'b0;
  endtask

  task automatic drain();
    int unsigned waited;
    waited = 0;
    while ((expected.size() != 0 || !tone_ctrl_idle) && waited < 10000) begin
      @(negedge clk);
      waited++;
    end
    if (expected.size() != 0) begin
      errors++;
      $error("tb_tone: %0d beats never came out", expected.size());
      expected.delete();
    end
  endtask

  function automatic stamp_t make_stamp(input logic ctx, input logic bank);
    stamp_t stamp;
    stamp = stamp_t'($urandom);
    stamp.ctx = ctx;
    stamp.bank[TBL_TONE] = bank;
    return stamp;
  endfunction

  initial begin
    tone_lut_t ramp;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("gap=%d", gap_percent));
    void'($value$plusargs("stall=%d", stall_percent));
    void'($urandom(seed));

    // Bank 0 holds the default curve, bank 1 a random one that need not rise.
    regs_tone_lut[0] = default_table();
    for (int s = 0; s < TONE_ENTRIES; s++) regs_tone_lut[1][s] = 12'($urandom);
    regs_tone_cfg = '0;
    regs_all_frame = '0;
    regs_tone_cfg[0].enable = 1'b1;
    regs_tone_cfg[1].enable = 1'b0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // CONTEXTS AND BANKS, BACK TO BACK
    send_frame(64, 16, make_stamp(1'b0, 1'b0), -1);
    send_frame(64, 16, make_stamp(1'b0, 1'b1), -1);
    send_frame(128, 16, make_stamp(1'b1, 1'b0), -1);
    send_frame(64, 18, make_stamp(1'b0, 1'b0), -1);
    drain();

    // EXTREME TABLE
    for (int s = 0; s < TONE_ENTRIES; s++) ramp[s] = s[0] ? 12'd4095 : 12'd0;
    regs_tone_lut[1] = ramp;
    regs_tone_cfg[1].enable = 1'b1;
    send_frame(96, 16, make_stamp(1'b1, 1'b1), -1);
    drain();

    // ABORT IN MID FRAME, THEN A CLEAN FRAME
    send_frame(64, 16, make_stamp(1'b0, 1'b0), 300);
    drain();
    send_frame(64, 16, make_stamp(1'b1, 1'b1), -1);
    drain();

    if (gap_percent == 0 && stall_percent == 0 && stalls != 0) begin
      errors++;
      $error("tb_tone: input stalled %0d cycles at full rate", stalls);
    end
    $display("tb_tone: seed %0d gap %0d stall %0d beats %0d errors %0d", seed, gap_percent,
             stall_percent, beats_out, errors);
    if (errors != 0) $fatal(1, "tb_tone: FAILED");
    $display("tb_tone: PASSED");
    $finish;
  end

endmodule
