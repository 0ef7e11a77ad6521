// Temporal denoiser against its reference, with the reference frame fed back from frame to frame.
module tb_tnr;

  timeunit 1ns; timeprecision 1ps;

  import da_pkg::*;
  import tb_tnr_ref::*;

  // SETTINGS FROM PLUSARGS
  int unsigned seed = 1;
  int unsigned gap_percent = 0;  // input cycles left idle
  int unsigned col_gap_percent = 0;  // reference column cycles left idle
  int unsigned stall_percent = 0;  // pixel output cycles with ready low
  int unsigned ref_stall_percent = 0;  // reference output cycles with ready low
  bit          with_wide = 0;  // one frame 3840 pixels wide

  // CLOCK AND RESET
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        ctrl_all_abort = 1'b0;

  always #1 clk = ~clk;

  // DEVICE
  frame_cfg_t     [            1:0] regs_all_frame;
  tnr_cfg_t       [            1:0] regs_tnr_cfg;
  noise_lut_t     [TABLE_BANKS-1:0] regs_tnr_noise;  // physical bank 2 * camera + bank
  logic                             merge_tnr_valid = 1'b0;
  hdr_beat_t                        merge_tnr_beat;
  logic                             tnr_merge_ready;
  logic                             tnr_sdn_valid;
  hdr_beat_t                        tnr_sdn_beat;
  logic                             sdn_tnr_ready = 1'b0;
  logic                             ref_tnr_valid = 1'b0;
  ref_col_t                         ref_tnr_col;
  logic                             tnr_ref_col_ready;
  logic                             tnr_ref_valid;
  ref_beat_t                        tnr_ref_beat;
  logic                             ref_tnr_ready = 1'b0;
  logic                             tnr_ctrl_idle;
  store_events_t                    tnr_regs_store;
  ref_events_t                      tnr_regs_ref;
  buffer_events_t                   tnr_regs_buffer;

  da_tnr u_tnr (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctrl_all_abort   (ctrl_all_abort),
      .tnr_ctrl_idle    (tnr_ctrl_idle),
      .regs_all_frame   (regs_all_frame),
      .regs_tnr_cfg     (regs_tnr_cfg),
      .regs_tnr_noise   (regs_tnr_noise),
      .merge_tnr_valid  (merge_tnr_valid),
      .merge_tnr_beat   (merge_tnr_beat),
      .tnr_merge_ready  (tnr_merge_ready),
      .tnr_sdn_valid    (tnr_sdn_valid),
      .tnr_sdn_beat     (tnr_sdn_beat),
      .sdn_tnr_ready    (sdn_tnr_ready),
      .ref_tnr_valid    (ref_tnr_valid),
      .ref_tnr_col      (ref_tnr_col),
      .tnr_ref_col_ready(tnr_ref_col_ready),
      .tnr_ref_valid    (tnr_ref_valid),
      .tnr_ref_beat     (tnr_ref_beat),
      .ref_tnr_ready    (ref_tnr_ready),
      .tnr_regs_store   (tnr_regs_store),
      .tnr_regs_ref     (tnr_regs_ref),
      .tnr_regs_buffer  (tnr_regs_buffer)
  );

  // BOOKKEEPING
  int unsigned     errors = 0;
  int unsigned     frames_done = 0;
  int unsigned     beats_checked = 0;
  int unsigned     ref_beats_checked = 0;
  int unsigned     credit_stalls = 0;
  int unsigned     input_stalls = 0;
  longint unsigned got_corrected = 0;
  longint unsigned got_flagged = 0;
  longint unsigned want_corrected = 0;
  longint unsigned want_flagged = 0;
  longint unsigned store_events = 0;
  longint unsigned buffer_corrected = 0;
  longint unsigned buffer_uncorrectable = 0;

  // Statistics over the checked frames
  int unsigned     weight_histogram                                      [257];
  int unsigned     capped_pixels = 0;  // weight equal to the cap of HMAX
  int unsigned     blended_pixels = 0;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("%0t ERROR %s", $time, what);
  endfunction

  // REFERENCE WORDS HIT BY FLIPS
  localparam logic [31:0] CACHE_FLAGGED_WORD = 32'h00C0_0000;

  int unsigned words_corrected = 0;
  int unsigned words_flagged = 0;
  int unsigned words_broken = 0;

  function automatic void tally_word(logic [31:0] word);
    ref_read_t read;
    read = ref_decode(word);
    words_broken += 32'(read.broken);
    words_flagged += 32'(read.flagged && !read.broken);
    words_corrected += 32'(read.corrected && !read.flagged && !read.broken);
  endfunction

  // Every single flip is corrected. A double flip is corrected when one bit lies in the head and
  // one in the mantissa-and-history code, broken when both lie in the head and flagged when both
  // lie in the code.
  function automatic void check_codec();
    for (int trial = 0; trial < 64; trial++) begin
      logic [16:0] sample;
      logic [2:0] history;
      logic [31:0] word;
      ref_read_t read;
      sample  = 17'($urandom);
      history = 3'($urandom);
      word    = ref_encode(sample, history);
      read    = ref_decode(word);
      if (read.sample != sample || read.history != history || read.corrected || read.broken
          || read.flagged) begin
        fail($sformatf("codec: clean word %h misread", word));
      end
      for (int first = 0; first < 32; first++) begin
        logic [31:0] flipped;
        flipped = word;
        flipped[first] = !flipped[first];
        read = ref_decode(flipped);
        if (read.sample != sample || read.history != history || !read.corrected || read.broken
            || read.flagged) begin
          fail($sformatf("codec: word %h with bit %0d flipped misread", word, first));
        end
        for (int second = first + 1; second < 32; second++) begin
          bit first_head;
          bit second_head;
          logic [31:0] twice;
          twice = flipped;
          twice[second] = !twice[second];
          read = ref_decode(twice);
          first_head = first < 21 && first % 2 == 0;
          second_head = second < 21 && second % 2 == 0;
          if (first_head != second_head) begin
            if (read.sample != sample || read.history != history || !read.corrected
                || read.broken || read.flagged) begin
              fail($sformatf(
                   "codec: word %h with bits %0d and %0d flipped misread", word, first, second));
            end
          end else if (read.broken != first_head || read.flagged != !first_head) begin
            fail($sformatf(
                 "codec: word %h with bits %0d and %0d flipped not caught", word, first, second));
          end
        end
      end
    end
    begin
      ref_read_t read;
      read = ref_decode(CACHE_FLAGGED_WORD);
      if (!read.flagged || read.broken) fail("codec: the cache's flagged word does not flag");
    end
  endfunction

  // QUEUES
  hdr_beat_t in_q              [$];
  ref_col_t  col_q             [$];
  hdr_beat_t want_px_q         [$];
  ref_beat_t want_ref_q        [$];
  bit        abort_request = 0;
  bit        reset_request = 0;

  // DRIVERS AND MONITORS
  // One block samples every handshake before the edge and drives with non-blocking assignments.
  always @(posedge clk) begin
    if (abort_request || reset_request) begin
      merge_tnr_valid <= 1'b0;
      ref_tnr_valid   <= 1'b0;
      in_q.delete();
      col_q.delete();
      want_px_q.delete();
      want_ref_q.delete();
    end else if (rst_n && !ctrl_all_abort) begin
      // Current frame in
      if (merge_tnr_valid && tnr_merge_ready) void'(in_q.pop_front());
      input_stalls += 32'(merge_tnr_valid && !tnr_merge_ready);
      if (merge_tnr_valid && !tnr_merge_ready) begin
        merge_tnr_valid <= 1'b1;
      end else if (in_q.size() != 0 && $urandom_range(99) >= gap_percent) begin
        merge_tnr_valid <= 1'b1;
        merge_tnr_beat  <= in_q[0];
      end else begin
        merge_tnr_valid <= 1'b0;
        merge_tnr_beat  <= hdr_beat_t'({$urandom, $urandom});
      end

      // Reference columns in
      if (ref_tnr_valid && tnr_ref_col_ready) void'(col_q.pop_front());
      if (ref_tnr_valid && !tnr_ref_col_ready) begin
        ref_tnr_valid <= 1'b1;
      end else if (col_q.size() != 0 && $urandom_range(99) >= col_gap_percent) begin
        ref_tnr_valid <= 1'b1;
        ref_tnr_col   <= col_q[0];
      end else begin
        ref_tnr_valid <= 1'b0;
      end

      // Filtered frame out
      if (tnr_sdn_valid && sdn_tnr_ready) begin
        if (want_px_q.size() == 0) begin
          fail("pixel beat without a frame");
        end else begin
          hdr_beat_t want;
          want = want_px_q.pop_front();
          if (tnr_sdn_beat.mark != want.mark || tnr_sdn_beat.px != want.px
              || (want.mark.sof && tnr_sdn_beat.stamp != want.stamp)) begin
            fail($sformatf("pixel beat %0d: got %h, expected %h", beats_checked, tnr_sdn_beat, want
                 ));
          end
          beats_checked++;
        end
      end

      // Reference words out
      if (tnr_ref_valid && ref_tnr_ready) begin
        if (want_ref_q.size() == 0) begin
          fail("reference beat without a frame");
        end else begin
          ref_beat_t want;
          want = want_ref_q.pop_front();
          if (tnr_ref_beat.mark != want.mark || tnr_ref_beat.word != want.word
              || (want.mark.sof && tnr_ref_beat.stamp != want.stamp)) begin
            fail($sformatf(
                 "reference beat %0d: got %h, expected %h", ref_beats_checked, tnr_ref_beat, want));
          end
          if (want.mark.eof) frames_done++;
          ref_beats_checked++;
        end
      end
    end

    sdn_tnr_ready <= $urandom_range(99) >= stall_percent;
    ref_tnr_ready <= $urandom_range(99) >= ref_stall_percent;

    if (rst_n) begin
      got_corrected += longint'(tnr_regs_ref.corrected);
      got_flagged += longint'(tnr_regs_ref.flagged);
      store_events += longint'(tnr_regs_store.corrected) + longint'(tnr_regs_store.concealed)
                    + longint'(tnr_regs_store.invalid);
      buffer_corrected += longint'(tnr_regs_buffer.corrected);
      buffer_uncorrectable += longint'(tnr_regs_buffer.uncorrectable);
    end

    // Credits held in the pipeline while the buffer is nearly empty mean a buffer too shallow.
    if (rst_n && !ctrl_all_abort) begin
      credit_stalls += 32'(u_tnr.u_window.skid_valid && !u_tnr.u_window.flushing
                           && !u_tnr.u_window.gap && !u_tnr.u_window.out_room
                           && u_tnr.u_px_buffer.count <= 1);
    end
  end

  // BUFFER FLIPS
  // While buffer_flip is set, bit 0 of the first codeword pair of every beat is flipped at the
  // falling edge after its push, in the pixel buffer and in both halves of the reference beat.
  bit buffer_flip = 1'b0;
  int px_written = 0;
  int head_written = 0;
  int tail_written = 0;

  always @(negedge clk) begin
    if (buffer_flip) begin
      if (int'(u_tnr.u_px_buffer.g_pair[0].u_fifo.write_ptr) != px_written) begin
        u_tnr.u_px_buffer.g_pair[0].u_fifo.slots[px_written] =
            u_tnr.u_px_buffer.g_pair[0].u_fifo.slots[px_written] ^ 1'b1;
      end
      if (int'(u_tnr.u_ref_head_buffer.g_pair[0].u_fifo.write_ptr) != head_written) begin
        u_tnr.u_ref_head_buffer.g_pair[0].u_fifo.slots[head_written] =
            u_tnr.u_ref_head_buffer.g_pair[0].u_fifo.slots[head_written] ^ 1'b1;
      end
      if (int'(u_tnr.u_ref_tail_buffer.g_pair[0].u_fifo.write_ptr) != tail_written) begin
        u_tnr.u_ref_tail_buffer.g_pair[0].u_fifo.slots[tail_written] =
            u_tnr.u_ref_tail_buffer.g_pair[0].u_fifo.slots[tail_written] ^ 1'b1;
      end
    end
    px_written   = int'(u_tnr.u_px_buffer.g_pair[0].u_fifo.write_ptr);
    head_written = int'(u_tnr.u_ref_head_buffer.g_pair[0].u_fifo.write_ptr);
    tail_written = int'(u_tnr.u_ref_tail_buffer.g_pair[0].u_fifo.write_ptr);
  end

  // FRAMES
  typedef enum {
    SCENE_STILL,
    SCENE_MOVING,
    SCENE_RANDOM,
    SCENE_CLASSES
  } scene_e;

  typedef struct {
    int            width;
    int            height;
    scene_e        scene;
    int            noise_amplitude;     // linear units of the frame-to-frame noise
    bit            use_ref;
    int            fallback_percent;    // reference tiles that fell back
    int            flip_percent;        // reference words hit by a flip
    tnr_settings_t cfg;
    bit            random_noise_table;
    int            abort_after;         // output beats before an abort, 0 for none
    int            reset_after;         // output beats before a reset, 0 for none
  } frame_plan_t;

  logic        [16:0] previous_words_sample[];
  logic        [31:0] reference_words      [];  // words the previous frame wrote
  int                 reference_width = 0;
  int                 reference_height = 0;
  int unsigned        frame_index = 0;
  int unsigned        frames_queued = 0;
  logic        [ 3:0] frame_tag = '0;

  function automatic logic [16:0] sample_of_lin(longint unsigned lin, logic [1:0] cls);
    return {cls, nearest_code(lin << 8)};
  endfunction

  function automatic longint unsigned scene_lin(scene_e scene, int x, int y, int frame);
    case (scene)
      SCENE_STILL: return 64'd3200 + 64'(((x * 37 + y * 91) % 256) * 40);
      SCENE_MOVING: begin
        int edge_position;
        edge_position = (frame * 7) % 48 + 8;
        return ((x % 64) < edge_position) ? 64'd400_000 : 64'd6400;
      end
      default: return 64'({$urandom} % 32'd2_000_000);
    endcase
  endfunction

  function automatic void default_noise(ref tnr_settings_t cfg);
    for (int k = 0; k < 32; k++) begin
      real entry;
      entry = 16384.0 / $sqrt(16.0 + 2.0 ** (real'(k) - 6.0));
      cfg.noise[k] = (entry + 0.5 > 65535.0) ? 65535 : longint'($floor(entry + 0.5));
    end
  endfunction

  bit camera_mix = 1'b0;  // frames of both cameras, else camera 0 only

  task automatic run_frame(frame_plan_t plan);
    logic [16:0] cur[];
    logic [31:0] words[];
    bit usable[];
    logic [31:0] next_words[];
    tnr_settings_t cfg;
    stamp_t stamp;
    int width;
    int height;
    int beats_per_row;
    int px_before;
    int ctx;
    longint unsigned frame_corrected;
    longint unsigned frame_flagged;

    width = plan.width;
    height = plan.height;
    beats_per_row = width / 2;
    cfg = plan.cfg;
    if (plan.random_noise_table) begin
      for (int k = 0; k < 32; k++) cfg.noise[k] = longint'($urandom_range(65535));
    end else begin
      default_noise(cfg);
    end

    // Contexts alternate, so the context of this frame is free once the frame before the last
    // one has left.
    while (frames_done + 1 < frames_queued) @(negedge clk);
    ctx = frame_index % 2;
    stamp.tag = frame_tag;
    stamp.ctx = 1'(ctx);
    stamp.bank = TABLES'($urandom);
    stamp.no_history = !plan.use_ref;
    stamp.camera = camera_mix ? 1'($urandom_range(1)) : 1'b0;
    frame_tag++;
    regs_all_frame[ctx].width  = COL_W'(width);
    regs_all_frame[ctx].height = ROW_W'(height);
    regs_all_frame[ctx].cfa    = CFA_RGGB;
    regs_tnr_cfg[ctx].enable   = cfg.enable;
    regs_tnr_cfg[ctx].hist_max = HIST_W'(cfg.hist_max);
    regs_tnr_cfg[ctx].still    = 16'(cfg.still);
    regs_tnr_cfg[ctx].slope    = 16'(cfg.slope);
    regs_tnr_cfg[ctx].ref_base = '0;
    regs_tnr_cfg[ctx].ref_stride = '0;
    // A bank in use by a frame in flight is written only after that frame has left.
    begin
      noise_lut_t table_value;
      for (int k = 0; k < 32; k++) table_value[k] = 16'(cfg.noise[k]);
      if (regs_tnr_noise[table_bank(stamp, TBL_NOISE)] != table_value) begin
        while (frames_done < frames_queued) @(negedge clk);
        regs_tnr_noise[table_bank(stamp, TBL_NOISE)] = table_value;
      end

      // Junk in the same bank of the other camera shows a pick that ignores the camera.
      if (camera_mix) begin
        stamp_t other;
        other = stamp;
        other.camera = !stamp.camera;
        while (frames_done < frames_queued) @(negedge clk);
        for (int k = 0; k < 32; k++)
        regs_tnr_noise[table_bank(other, TBL_NOISE)][k] = 16'($urandom);
      end
    end

    // Current frame
    cur = new[width * height];
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        longint signed lin;
        logic [1:0] cls;
        lin = longint'(scene_lin(plan.scene, x, y, frame_index));
        if (plan.noise_amplitude != 0) begin
          lin += 64 * longint'($urandom_range(2 * plan.noise_amplitude)) -
              64 * longint'(plan.noise_amplitude);
        end
        if (lin < 0) lin = 0;
        cls = 2'd0;
        if (plan.scene == SCENE_CLASSES) cls = 2'($urandom);
        cur[y*width+x] = sample_of_lin(64'(lin), cls);
      end
    end

    // Reference frame as the reference DMA hands it over
    words = new[width * height];
    usable = new[width * height];
    frame_corrected = 0;
    frame_flagged = 0;
    for (int y = 0; y < height; y++) begin
      bit tile_usable;
      for (int x = 0; x < width; x++) begin
        int index;
        index = y * width + x;
        if (x % REF_TILE_PX == 0) begin
          tile_usable = plan.use_ref && $urandom_range(99) >= plan.fallback_percent;
        end
        usable[index] = tile_usable;
        words[index]  = '0;
        if (plan.use_ref) begin
          if (reference_width == width && reference_height == height) begin
            words[index] = reference_words[index];
          end else begin
            words[index] = ref_encode(17'($urandom), 3'($urandom));
          end
          if (plan.scene == SCENE_CLASSES && $urandom_range(9) == 0) begin
            words[index] = ref_encode({2'($urandom), 15'($urandom)}, 3'($urandom));
          end
          if ($urandom_range(99) < plan.flip_percent) begin
            int first;
            int second;
            first = $urandom_range(31);
            words[index][first] = !words[index][first];
            if ($urandom_range(1) == 1) begin
              second = (first + 1 + $urandom_range(30)) % 32;
              words[index][second] = !words[index][second];
            end
            tally_word(words[index]);
          end

          // A word that the tile cache could not correct arrives not usable.
          if ($urandom_range(199) < plan.flip_percent) begin
            words[index]  = CACHE_FLAGGED_WORD;
            usable[index] = 1'b0;
          end
        end
      end
    end

    // Input beats
    for (int y = 0; y < height; y++) begin
      for (int b = 0; b < beats_per_row; b++) begin
        hdr_beat_t beat;
        beat.mark.sof = y == 0 && b == 0;
        beat.mark.eol = b == beats_per_row - 1;
        beat.mark.eof = beat.mark.eol && y == height - 1;
        beat.stamp = beat.mark.sof ? stamp : stamp_t'($urandom);
        beat.px[0] = cur[y*width+2*b];
        beat.px[1] = cur[y*width+2*b+1];
        in_q.push_back(beat);
      end
    end

    // Reference columns, rows mirrored
    for (int y = 0; y < height; y++) begin
      for (int b = 0; b < beats_per_row; b++) begin
        ref_col_t column;
        column.mark.sof = y == 0 && b == 0;
        column.mark.eol = b == beats_per_row - 1;
        column.mark.eof = column.mark.eol && y == height - 1;
        for (int row = 0; row < 3; row++) begin
          for (int lane = 0; lane < 2; lane++) begin
            int index;
            index = mirror(y + row - 1, height) * width + 2 * b + lane;
            column.usable[row][lane] = usable[index];
            column.word[row][lane] = words[index];
          end
        end
        col_q.push_back(column);
      end
    end

    // Expected beats
    next_words = new[width * height];
    for (int y = 0; y < height; y++) begin
      for (int b = 0; b < beats_per_row; b++) begin
        hdr_beat_t px_beat;
        ref_beat_t ref_beat;
        px_beat.mark.sof = y == 0 && b == 0;
        px_beat.mark.eol = b == beats_per_row - 1;
        px_beat.mark.eof = px_beat.mark.eol && y == height - 1;
        px_beat.stamp = stamp;
        ref_beat.mark = px_beat.mark;
        ref_beat.stamp = stamp;
        for (int lane = 0; lane < 2; lane++) begin
          pixel_result_t result;
          result = filter_pixel(cur, words, usable, width, height, 2 * b + lane, y, cfg);
          px_beat.px[lane] = result.out;
          ref_beat.word[lane] = ref_encode(result.out, result.history);
          next_words[y*width+2*b+lane] = ref_beat.word[lane];
          frame_corrected += longint'(result.counted_corrected);
          frame_flagged += longint'(result.counted_flagged);
          weight_histogram[result.weight]++;
          blended_pixels += 32'(result.weight != 0);
          capped_pixels += 32'(result.weight != 0
                               && result.weight == (256 * cfg.hist_max) / (cfg.hist_max + 1));
        end
        want_px_q.push_back(px_beat);
        want_ref_q.push_back(ref_beat);
      end
    end
    want_corrected += frame_corrected;
    want_flagged += frame_flagged;

    reference_words  = next_words;
    reference_width  = width;
    reference_height = height;
    frame_index++;
    frames_queued++;

    // Abort or reset part way through the frame's output
    if (plan.abort_after != 0 || plan.reset_after != 0) begin
      int after;
      after = (plan.abort_after != 0) ? plan.abort_after : plan.reset_after;
      px_before = int'(beats_checked);
      while (int'(beats_checked) < px_before + after) @(negedge clk);
      if (plan.abort_after != 0) abort_request = 1;
      else reset_request = 1;
      @(negedge clk);
      abort_request = 0;
      if (reset_request) begin
        rst_n = 1'b0;
        reset_request = 0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
      end else begin
        ctrl_all_abort = 1'b1;
        repeat (3) @(negedge clk);
        ctrl_all_abort = 1'b0;
      end
      @(negedge clk);
      if (!tnr_ctrl_idle) fail("not idle after an abort or reset");
      got_corrected   = 0;
      got_flagged     = 0;
      want_corrected  = 0;
      want_flagged    = 0;
      frames_done     = 0;
      frames_queued   = 0;
      reference_width = 0;
    end
  endtask

  task automatic drain();
    int unsigned waited;
    waited = 0;
    while ((want_px_q.size() != 0 || want_ref_q.size() != 0 || !tnr_ctrl_idle)
           && waited < 2_000_000) begin
      @(negedge clk);
      waited++;
    end
    repeat (10) @(negedge clk);
    if (want_px_q.size() != 0 || want_ref_q.size() != 0) begin
      fail($sformatf(
           "%0d pixel and %0d reference beats missing", want_px_q.size(), want_ref_q.size()));
    end
    if (!tnr_ctrl_idle) fail("not idle after the last frame");
    if (got_corrected != want_corrected || got_flagged != want_flagged) begin
      fail($sformatf(
           "reference events: corrected %0d flagged %0d, expected %0d %0d",
           got_corrected,
           got_flagged,
           want_corrected,
           want_flagged
           ));
    end
  endtask

  function automatic frame_plan_t plan_of(int width, int height, scene_e scene);
    frame_plan_t plan;
    plan.width = width;
    plan.height = height;
    plan.scene = scene;
    plan.noise_amplitude = 0;
    plan.use_ref = 1;
    plan.fallback_percent = 0;
    plan.flip_percent = 0;
    plan.cfg.enable = 1;
    plan.cfg.hist_max = 7;
    plan.cfg.still = 32;
    plan.cfg.slope = 16'h0800;
    plan.random_noise_table = 0;
    plan.abort_after = 0;
    plan.reset_after = 0;
    return plan;
  endfunction

  // SEQUENCE
  initial begin
    frame_plan_t plan;
    longint unsigned beats_before;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("gap=%d", gap_percent));
    void'($value$plusargs("col_gap=%d", col_gap_percent));
    void'($value$plusargs("stall=%d", stall_percent));
    void'($value$plusargs("ref_stall=%d", ref_stall_percent));
    with_wide = $test$plusargs("wide");
    void'($urandom(seed));
    build_codes();
    check_codec();
    regs_all_frame = '0;
    regs_tnr_cfg   = '0;
    regs_tnr_noise = '0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Still scene: a frame without reference, then the history builds up to the cap of 7.
    plan = plan_of(64, 16, SCENE_STILL);
    plan.noise_amplitude = 2;
    plan.cfg.hist_max = 7;
    plan.use_ref = 0;
    run_frame(plan);
    plan.use_ref = 1;
    repeat (17) run_frame(plan);
    drain();
    if (capped_pixels == 0) fail("no pixel of the still scene reached the weight cap");
    $display("tb_tnr: still scene, %0d of %0d blended pixels at the cap", capped_pixels,
             blended_pixels);

    // Identical frames meet a threshold of zero exactly, so M = T0 counts as still
    plan.noise_amplitude = 0;
    plan.cfg.still = 0;
    repeat (2) run_frame(plan);

    // Moving edges with noise, history cap 4
    plan = plan_of(128, 18, SCENE_MOVING);
    plan.noise_amplitude = 3;
    plan.cfg.hist_max = 4;
    repeat (6) run_frame(plan);

    // HMAX 0 passes every pixel
    plan.cfg.hist_max = 0;
    repeat (2) run_frame(plan);

    // Random content and settings, flagged and broken words, fallback tiles
    plan = plan_of(96, 16, SCENE_RANDOM);
    plan.flip_percent = 10;
    plan.fallback_percent = 20;
    plan.random_noise_table = 1;
    for (int frame = 0; frame < 4; frame++) begin
      plan.cfg.hist_max = $urandom_range(7);
      plan.cfg.still = $urandom_range(65535) >> $urandom_range(16);
      plan.cfg.slope = $urandom_range(65535) >> $urandom_range(16);
      run_frame(plan);
    end

    // Noise tables picked by camera and bank
    camera_mix = 1'b1;
    for (int frame = 0; frame < 6; frame++) begin
      plan.cfg.hist_max = $urandom_range(7);
      plan.cfg.still = $urandom_range(65535) >> $urandom_range(16);
      plan.cfg.slope = $urandom_range(65535) >> $urandom_range(16);
      run_frame(plan);
    end
    camera_mix = 1'b0;

    // Every class in both frames, still content so that blends happen
    plan = plan_of(64, 20, SCENE_CLASSES);
    plan.flip_percent = 5;
    plan.fallback_percent = 10;
    plan.cfg.hist_max = 7;
    plan.cfg.still = 65535;
    repeat (3) run_frame(plan);

    // Disabled frame, then a frame whose reference is unusable
    plan = plan_of(64, 16, SCENE_STILL);
    plan.cfg.enable = 0;
    run_frame(plan);
    plan.cfg.enable = 1;
    plan.use_ref = 0;
    run_frame(plan);
    plan.use_ref = 1;
    plan.fallback_percent = 100;
    run_frame(plan);
    drain();
    $display("tb_tnr: %0d frames checked before the abort", frames_done);

    // Abort part way through, then a clean frame
    plan = plan_of(128, 16, SCENE_MOVING);
    plan.abort_after = 300;
    run_frame(plan);
    plan.abort_after = 0;
    plan.use_ref = 0;
    run_frame(plan);
    plan.use_ref = 1;
    run_frame(plan);

    // Reset part way through, then a clean frame
    plan.reset_after = 200;
    run_frame(plan);
    plan.reset_after = 0;
    plan.use_ref = 0;
    run_frame(plan);
    plan.use_ref = 1;
    run_frame(plan);
    drain();

    if (with_wide) begin
      plan = plan_of(MAX_WIDTH, 16, SCENE_RANDOM);
      plan.use_ref = 0;
      run_frame(plan);
      plan.use_ref = 1;
      plan.flip_percent = 2;
      plan.fallback_percent = 5;
      plan.cfg.still = 2000;
      repeat (2) run_frame(plan);
      drain();
    end

    if (store_events != 0) fail($sformatf("%0d line-store events without a flip", store_events));
    if (buffer_corrected != 0 || buffer_uncorrectable != 0) begin
      fail($sformatf(
           "%0d corrected and %0d uncorrectable buffer events without a flip",
           buffer_corrected,
           buffer_uncorrectable
           ));
    end

    // Flipped buffer words count once per pixel beat and once per reference beat
    plan = plan_of(64, 16, SCENE_STILL);
    plan.use_ref = 0;
    beats_before = longint'(beats_checked) + longint'(ref_beats_checked);
    buffer_flip = 1'b1;
    run_frame(plan);
    plan.use_ref = 1;
    repeat (2) run_frame(plan);
    drain();
    buffer_flip = 1'b0;
    if (buffer_corrected != longint'(beats_checked) + longint'(ref_beats_checked) - beats_before
        || buffer_uncorrectable != 0) begin
      fail($sformatf(
           "buffer flips: %0d corrected and %0d uncorrectable, expected %0d and 0",
           buffer_corrected,
           buffer_uncorrectable,
           longint'(beats_checked) + longint'(ref_beats_checked) - beats_before
           ));
    end
    $display("tb_tnr: %0d corrected buffer beats counted", buffer_corrected);
    if (gap_percent == 0 && stall_percent == 0 && ref_stall_percent == 0 && col_gap_percent == 0
        && credit_stalls != 0) begin
      fail($sformatf("%0d cycles stalled on credits held in the pipeline", credit_stalls));
    end

    $display("tb_tnr: %0d pixel beats, %0d reference beats, %0d blended pixels, %0d input stalls",
             beats_checked, ref_beats_checked, blended_pixels, input_stalls);
    $display("tb_tnr: flipped reference words, %0d corrected, %0d flagged, %0d broken",
             words_corrected, words_flagged, words_broken);
    if (words_corrected == 0 || words_flagged == 0 || words_broken == 0) begin
      fail("not every kind of flipped reference word was drawn");
    end
    if (errors != 0) $fatal(1, "tb_tnr: FAILED with %0d errors", errors);
    $display("tb_tnr: PASSED");
    $finish;
  end

  // WATCHDOG
  initial begin
    #200ms;
    $fatal(1, "tb_tnr: timeout");
  end

endmodule
