// Unit testbench of the statistics unit against the chapter's reference.
module tb_stats;
  import da_pkg::*;
  import dv_ram_pkg::*;
  import tb_stats_ref_pkg::*;

  localparam int READABLE = (RESULT_ENTRIES < (1 << TABLE_ADDR_W)) ? RESULT_ENTRIES : (1 << TABLE_ADDR_W);
  localparam int TIMEOUT = 20_000_000;

  // DUT
  logic                 clk;
  logic                 rst_n;
  logic                 ctrl_all_abort;
  logic                 stats_ctrl_idle;
  frame_cfg_t     [1:0] regs_all_frame;
  tone_cfg_t      [1:0] regs_tone_cfg;
  logic                 tone_stats_valid;
  rgb_beat_t            tone_stats_beat;
  logic                 stats_tone_ready;
  logic                 stats_tone_gain_valid;
  zone_t                stats_tone_gain_zone;
  gain_t                stats_tone_gain;
  logic                 stats_tone_built;
  logic                 stats_tone_camera;
  logic                 stats_ctrl_frame_done;
  logic                 ctrl_stats_frame_done;
  table_req_t           regs_stats_req;
  result_rsp_t          stats_regs_rsp;
  buffer_events_t       stats_regs_buffer;

  da_stats u_dut (.*);

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // SETTINGS
  int unsigned seed;
  int frames;
  int gap_percent;
  int late_percent;
  bit flips;
  bit aborts;
  bit reads;
  string camera_order;  // empty for camera 0 alone, else abab or aab
  int errors;
  int checks;
  longint unsigned cycle;

  // FRAME QUEUES
  stats_frame build_queue[$];  // beats sent, gains expected
  stats_frame store_queue[$];  // gains complete, copy expected
  stats_frame done_queue[$];  // stored, frame-done pending
  longint unsigned done_due[$];
  stats_frame visible_frame[$];  // every frame made visible
  longint unsigned visible_cycle[$];  // cycle of its frame-done event
  int gain_index;
  longint unsigned corrected_total;
  int reads_in_flip_cycle;
  int reads_during_copy;
  int reads_after_flip_cycle;
  int reads_in_other_flip_cycle;  // set up in a flip cycle of the other camera
  int reads_before_first;  // of a camera with no frame done while the other has one
  int bank_checks;
  int late_frames;
  bit pause_reader;

  // Timing of the chapter, measured from the cycle a beat is taken
  localparam longint unsigned ROW_HOLD = 31;
  localparam longint unsigned BUILT_DELAY = 29;
  localparam longint unsigned DONE_DELAY = 294;
  longint unsigned row_end_cycle;
  longint unsigned eof_cycle;
  bit eof_timed;
  int timing_checks;
  bit force_late;
  int gains_at_min;
  int gains_at_max;
  int dark_zones;

  task automatic fail(string message);
    errors++;
    $display("tb_stats: ERROR at cycle %0d: %s", cycle, message);
    if (errors > 20) $fatal(1, "tb_stats: too many errors");
  endtask

  // Frame of a camera visible in a given cycle, null before the camera's first
  function automatic stats_frame visible_in(bit camera, longint unsigned at_cycle);
    stats_frame found;
    found = null;
    foreach (visible_frame[i]) begin
      if (visible_cycle[i] < at_cycle && visible_frame[i].camera == camera)
        found = visible_frame[i];
    end
    return found;
  endfunction

  function automatic int visible_count(bit camera, longint unsigned at_cycle);
    int count;
    count = 0;
    foreach (visible_frame[i]) begin
      if (visible_cycle[i] < at_cycle && visible_frame[i].camera == camera) count++;
    end
    return count;
  endfunction

  function automatic void forget_frames();
    build_queue.delete();
    store_queue.delete();
    done_queue.delete();
    done_due.delete();
    gain_index = 0;
  endfunction

  // MONITORS AND CONTROLLER MODEL
  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    ctrl_stats_frame_done <= 1'b0;
    if (rst_n) begin
      // Each camera's visible bank flips at that camera's frame-done events alone
      for (int camera = 0; camera < CAMERAS; camera++) begin
        int count;
        count = visible_count(1'(camera), cycle);
        bank_checks++;
        if (u_dut.visible_bank_q[camera] != 1'(count) ||
            u_dut.results_valid_q[camera] != (count != 0)) begin
          fail($sformatf(
               "camera %0d: visible bank %0d results valid %0d after %0d frame-done events",
               camera,
               u_dut.visible_bank_q[camera],
               u_dut.results_valid_q[camera],
               count
               ));
        end
      end
      corrected_total += stats_regs_buffer.corrected;
      if (stats_regs_buffer.uncorrectable) fail("statistics report an uncorrectable buffer word");
      if (stats_tone_gain_valid) begin
        if (build_queue.size() == 0) begin
          fail("gain with no frame in build");
        end else if (gain_index >= build_queue[0].gain_zone.size()) begin
          fail($sformatf(
               "frame %0d: gain beyond the grid, zone %0d", build_queue[0].id, stats_tone_gain_zone
               ));
        end else begin
          checks++;
          if (int'(stats_tone_gain_zone) != build_queue[0].gain_zone[gain_index] ||
              int'(stats_tone_gain) != build_queue[0].gain_value[gain_index]) begin
            fail($sformatf(
                 "frame %0d gain %0d: zone %0d gain %0d, expected zone %0d gain %0d",
                 build_queue[0].id,
                 gain_index,
                 stats_tone_gain_zone,
                 stats_tone_gain,
                 build_queue[0].gain_zone[gain_index],
                 build_queue[0].gain_value[gain_index]
                 ));
          end
          if (stats_tone_gain == gain_t'(build_queue[0].gain_min)) gains_at_min++;
          if (stats_tone_gain == gain_t'(build_queue[0].gain_max)) gains_at_max++;
          if (build_queue[0].zone_value[stats_tone_gain_zone][4] == 0) dark_zones++;
          gain_index++;
        end
      end
      if (row_end_cycle != 0 && !ctrl_all_abort && cycle == row_end_cycle + ROW_HOLD) begin
        timing_checks++;
        if (stats_tone_ready) fail("ready high before the zone row is stored");
      end
      if (row_end_cycle != 0 && !ctrl_all_abort && cycle == row_end_cycle + ROW_HOLD + 1) begin
        timing_checks++;
        if (!stats_tone_ready) fail("ready low after the zone row is stored");
      end
      if (stats_tone_built && eof_cycle != 0 && cycle != eof_cycle + BUILT_DELAY) begin
        fail($sformatf("built %0d cycles after the last beat", cycle - eof_cycle));
      end
      if (stats_ctrl_frame_done && eof_timed) begin
        timing_checks++;
        if (cycle != eof_cycle + DONE_DELAY) begin
          fail($sformatf("frame done %0d cycles after the last beat", cycle - eof_cycle));
        end
        eof_timed = 1'b0;
      end
      if (stats_tone_built) begin
        if (build_queue.size() == 0) begin
          fail("built with no frame in build");
        end else begin
          if (gain_index != build_queue[0].gain_zone.size()) begin
            fail($sformatf(
                 "frame %0d built after %0d of %0d gains",
                 build_queue[0].id,
                 gain_index,
                 build_queue[0].gain_zone.size()
                 ));
          end
          store_queue.push_back(build_queue.pop_front());
          gain_index = 0;
        end
      end
      // A pulse in the first cycle of an abort is dropped by the sequencer.
      if (stats_ctrl_frame_done && !ctrl_all_abort) begin
        if (store_queue.size() == 0) begin
          fail("frame done with no frame built");
        end else begin
          done_queue.push_back(store_queue.pop_front());
          if (force_late || $urandom_range(99) < late_percent) begin
            force_late = 1'b0;
            done_due.push_back(cycle + $urandom_range(3000, 1500));
            late_frames++;
          end else begin
            done_due.push_back(cycle + $urandom_range(6, 1));
          end
        end
      end
      if (!ctrl_all_abort && done_queue.size() != 0 && cycle >= done_due[0]) begin
        ctrl_stats_frame_done <= 1'b1;
        visible_frame.push_back(done_queue.pop_front());
        visible_cycle.push_back(cycle);
        void'(done_due.pop_front());
      end
    end
  end

  // BEATS
  task automatic drive_frame(stats_frame frame, int stop_after);
    int column;
    int row;
    int beats;
    int sent;
    beats = frame.width / 2;
    column = 0;
    row = 0;
    sent = 0;
    regs_all_frame[frame.ctx].width = COL_W'(frame.width);
    regs_all_frame[frame.ctx].height = ROW_W'(frame.height);
    regs_tone_cfg[frame.ctx].zone_width_code = 2'(frame.width_code);
    regs_tone_cfg[frame.ctx].zone_height_code = 2'(frame.height_code);
    regs_tone_cfg[frame.ctx].awb_level = 16'(frame.awb_level);
    regs_tone_cfg[frame.ctx].target = 12'(frame.target);
    regs_tone_cfg[frame.ctx].gain_min = gain_t'(frame.gain_min);
    regs_tone_cfg[frame.ctx].gain_max = gain_t'(frame.gain_max);
    regs_all_frame[!frame.ctx] = frame_cfg_t'($urandom());
    regs_tone_cfg[!frame.ctx] = tone_cfg_t'({$urandom(), $urandom(), $urandom()});
    build_queue.push_back(frame);
    while (row < frame.height) begin
      @(negedge clk);
      if (!rst_n || ctrl_all_abort || (stop_after >= 0 && sent >= stop_after)) begin
        tone_stats_valid = 1'b0;
        return;
      end
      if (stats_tone_ready && $urandom_range(99) >= gap_percent) begin
        rgb_beat_t beat;
        beat = rgb_beat_t'({
          $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
        });
        // The IR sample stays random, as the statistics must not depend on it.
        beat.mark.sof = row == 0 && column == 0;
        beat.mark.eol = column == beats - 1;
        beat.mark.eof = beat.mark.eol && row == frame.height - 1;
        beat.stamp.ctx = frame.ctx;
        beat.stamp.camera = frame.camera;
        for (int lane = 0; lane < LANES; lane++) begin
          int index;
          index = row * frame.width + 2 * column + lane;
          beat.px[lane].r = lin_t'(frame.red[index]);
          beat.px[lane].g = lin_t'(frame.green[index]);
          beat.px[lane].b = lin_t'(frame.blue[index]);
        end
        tone_stats_beat  = beat;
        tone_stats_valid = 1'b1;
        sent++;
        row_end_cycle = 0;
        if (beat.mark.eof) begin
          eof_cycle = cycle;
          eof_timed = done_queue.size() == 0 && store_queue.size() == 0;
        end else if (beat.mark.eol && (row + 1) % (32 << frame.height_code) == 0 &&
                     (row >> (5 + frame.height_code)) < 15) begin
          row_end_cycle = cycle;
        end
        if (beat.mark.eol) begin
          column = 0;
          row++;
        end else begin
          column++;
        end
      end else begin
        tone_stats_valid = 1'b0;
      end
    end
    @(negedge clk);
    tone_stats_valid = 1'b0;
  endtask

  // WINDOW READS
  bit read_active;

  task automatic window_read(bit camera, int index, bit write, output int unsigned data,
                             output bit error, output longint unsigned first_cycle);
    @(negedge clk);
    regs_stats_req.valid = 1'b1;
    regs_stats_req.camera = camera;
    regs_stats_req.write = write;
    regs_stats_req.bank = 1'($urandom());
    regs_stats_req.index = TABLE_ADDR_W'(index);
    regs_stats_req.wdata = $urandom();
    first_cycle = cycle;
    if (u_dut.state_q == u_dut.ST_COPY) reads_during_copy++;
    do @(negedge clk); while (!stats_regs_rsp.ready);
    data  = stats_regs_rsp.rdata;
    error = stats_regs_rsp.error;
    @(negedge clk);
    regs_stats_req.valid = 1'b0;
  endtask

  function automatic int unsigned expected_word(stats_frame frame, int index);
    if (frame == null) return 0;
    return frame.window_word(index);
  endfunction

  task automatic check_read(bit camera, int index, int unsigned flip_mask, bit expect_error);
    int unsigned data;
    bit error;
    longint unsigned first_cycle;
    stats_frame frame;
    window_read(camera, index, 1'b0, data, error, first_cycle);
    frame = visible_in(camera, first_cycle - 1);
    foreach (visible_cycle[i]) begin
      if (visible_cycle[i] == first_cycle - 1) begin
        if (visible_frame[i].camera == camera) reads_in_flip_cycle++;
        else reads_in_other_flip_cycle++;
      end
      if (visible_cycle[i] == first_cycle && visible_frame[i].camera == camera) begin
        reads_after_flip_cycle++;
      end
    end
    if (frame == null && visible_in(!camera, first_cycle - 1) != null) reads_before_first++;
    checks++;
    if (data != (expected_word(frame, index) ^ flip_mask) || error != expect_error) begin
      fail($sformatf(
           "camera %0d read %0d (frame %0d): %08x error %0d, expected %08x error %0d",
           camera,
           index,
           (frame == null) ? -1 : frame.id,
           data,
           error,
           expected_word(
               frame, index
           ) ^ flip_mask,
           expect_error
           ));
    end
  endtask

  // Random reads for the whole run, except while flips are placed
  initial begin
    regs_stats_req = '0;
    wait (rst_n);
    if (reads) begin
      forever begin
        if (!pause_reader && rst_n) begin
          bit camera;
          read_active = 1'b1;
          camera = (camera_order == "") ? 1'b0 : 1'($urandom());
          // With two cameras every other read is set up at a coming frame-done event, mostly
          // one of the other camera.
          if (camera_order != "" && done_queue.size() != 0 && $urandom_range(1) == 0) begin
            longint unsigned due;
            due = done_due[0] + $urandom_range(2);
            camera = ($urandom_range(3) == 0) ? done_queue[0].camera : !done_queue[0].camera;
            while (done_queue.size() != 0 && cycle + 1 < due && !pause_reader) @(negedge clk);
          end
          if ($urandom_range(19) == 0) begin
            int unsigned data;
            bit error;
            longint unsigned first_cycle;
            window_read(camera, $urandom_range(READABLE - 1), 1'b1, data, error, first_cycle);
            checks++;
            if (data != 0 || error) fail("window write answered with data or error");
          end else begin
            check_read(camera, $urandom_range(READABLE - 1), 0, 1'b0);
          end
          read_active = 1'b0;
        end
        repeat ($urandom_range(3)) @(negedge clk);
        if (pause_reader || !rst_n) @(negedge clk);
      end
    end
  end

  task automatic stop_reader();
    pause_reader = 1'b1;
    while (read_active) @(negedge clk);
  endtask

  // FRAME CHOICE
  function automatic stats_frame new_frame(int id, scene_e scene, bit compact = 1'b0);
    stats_frame frame;
    frame = new(id);
    frame.scene = scene;
    frame.ctx = 1'($urandom());
    case (camera_order)
      "abab":  frame.camera = 1'(id % 2);
      "aab":   frame.camera = 1'(id % 3 == 2);
      default: frame.camera = 1'b0;
    endcase
    frame.width_code = $urandom_range(3);
    frame.height_code = $urandom_range(3);
    frame.width = 2 * $urandom_range(320, 32);
    frame.height = $urandom_range(200, 16);
    frame.awb_level = (scene == SCENE_LARGEST) ? 65535 : $urandom_range(65535, 2);
    if ($urandom_range(3) == 0) frame.awb_level = $urandom_range(4096, 2);
    frame.target   = $urandom_range(4095);
    frame.gain_min = $urandom_range(4095);
    frame.gain_max = $urandom_range(4095, frame.gain_min);
    if ($urandom_range(2) == 0) begin
      frame.gain_min = 0;
      frame.gain_max = 4095;
    end
    // Limits the wrong way round, outside the software rule but defined by the formula
    if ($urandom_range(15) == 0) begin
      frame.gain_min = $urandom_range(4095, 1);
      frame.gain_max = $urandom_range(frame.gain_min - 1);
    end
    if (compact) begin
      frame.width  = 2 * $urandom_range(48, 32);
      frame.height = $urandom_range(24, 16);
    end
    // A full-width frame whose last zone column takes the rest of each row, so its counts wrap
    if (id % 24 == 16) begin
      frame.width = MAX_WIDTH;
      frame.height = 264;
      frame.width_code = 0;
      frame.height_code = 3;
    end
    case (scene)
      SCENE_LARGEST: begin
        frame.width_code = 3;
        frame.height_code = 3;
        frame.width = 512;
        frame.height = 256;
      end
      SCENE_DARK_ZONES: begin
        frame.width_code  = $urandom_range(1);
        frame.height_code = $urandom_range(1);
      end
      default: ;
    endcase
    frame.fill();
    frame.compute();
    return frame;
  endfunction

  function automatic scene_e pick_scene(int id);
    case (id % 8)
      0: return SCENE_RANDOM;
      1: return SCENE_LINES;
      2: return SCENE_AWB_EDGE;
      3: return SCENE_DARK_ZONES;
      4: return SCENE_DIM;
      5: return SCENE_FLAT;
      6: return (id % 16 == 6) ? SCENE_LARGEST : SCENE_RANDOM;
      default: return SCENE_AWB_EDGE;
    endcase
  endfunction

  // ABORT
  typedef enum int {
    ABORT_NONE,
    ABORT_FRAME,
    ABORT_BUILD,
    ABORT_COPY,
    ABORT_WAIT,
    ABORT_RESET
  } abort_e;

  int abort_seen[ABORT_RESET+1];

  task automatic abort_now(bit by_reset);
    stats_frame count_before[CAMERAS];
    foreach (count_before[camera]) count_before[camera] = visible_in(1'(camera), cycle + 1);
    @(negedge clk);
    if (by_reset) begin
      rst_n = 1'b0;
      repeat ($urandom_range(5, 1)) @(negedge clk);
      visible_frame.delete();
      visible_cycle.delete();
      forget_frames();
      eof_timed = 1'b0;
      eof_cycle = 0;
      row_end_cycle = 0;
      rst_n = 1'b1;
    end else begin
      ctrl_all_abort = 1'b1;
      if (u_dut.frame_done_q) pulses_dropped++;
      repeat ($urandom_range(20, 1)) @(negedge clk);
      forget_frames();
      eof_timed = 1'b0;
      eof_cycle = 0;
      row_end_cycle = 0;
      checks++;
      if (!stats_ctrl_idle) fail("not idle during abort");
      foreach (count_before[camera]) begin
        if (visible_in(1'(camera), cycle + 1) != count_before[camera]) begin
          fail($sformatf("abort changed the visible frame of camera %0d", camera));
        end
      end
      ctrl_all_abort = 1'b0;
    end
  endtask

  // Moment for an abort of the given kind, drawn at random within its phase. Every other copy
  // abort lands in the cycle of the frame-done pulse instead, which the sequencer drops.
  bit copy_edge;
  int pulses_dropped;

  function automatic bit abort_due(abort_e abort);
    bit building;
    building = u_dut.state_q == u_dut.ST_ISSUE || u_dut.state_q == u_dut.ST_BUILD;
    case (abort)
      ABORT_BUILD: return building && $urandom_range(7) == 0;
      ABORT_COPY: begin
        if (copy_edge) return u_dut.copy_done;
        return u_dut.state_q == u_dut.ST_COPY && $urandom_range(63) == 0;
      end
      ABORT_WAIT: return u_dut.state_q == u_dut.ST_WAIT && $urandom_range(15) == 0;
      default: return 1'b0;
    endcase
  endfunction

  task automatic run_frame(stats_frame frame, abort_e abort);
    int beats;
    beats = frame.width / 2 * frame.height;
    if (abort == ABORT_COPY) copy_edge = !copy_edge;
    case (abort)
      ABORT_NONE: drive_frame(frame, -1);
      ABORT_FRAME, ABORT_RESET: begin
        drive_frame(frame, $urandom_range(beats - 1, 1));
        abort_now(abort == ABORT_RESET);
        abort_seen[abort]++;
      end
      default: begin
        fork
          drive_frame(frame, -1);
          begin
            bit watching;
            watching = 1'b1;
            while (watching) begin
              @(negedge clk);
              if (abort_due(abort)) begin
                abort_now(1'b0);
                abort_seen[abort]++;
                watching = 1'b0;
              end else if (build_queue.size() == 0 && store_queue.size() == 0 &&
                           (abort != ABORT_WAIT || done_queue.size() == 0)) begin
                watching = 1'b0;
              end
            end
          end
        join
      end
    endcase
  endtask

  // Wait until every frame sent is visible
  task automatic settle();
    int guard;
    guard = 0;
    while ((build_queue.size() != 0 || store_queue.size() != 0 || done_queue.size() != 0 ||
            !stats_ctrl_idle) && guard < TIMEOUT) begin
      @(negedge clk);
      guard++;
    end
    if (guard >= TIMEOUT) fail("frames never completed");
    repeat (4) @(negedge clk);
  endtask

  // FLIPS
  string bank_name[TABLE_BANKS] = '{"gen_bank[0]", "gen_bank[1]", "gen_bank[2]", "gen_bank[3]"};

  function automatic int inject(string ram, int word_width, int addr, int bit_index);
    string path;
    path =
        $sformatf("u_dut.u_store.%s.gen_macros.gen_row[0].gen_column[%0d].", ram, bit_index / 32);
    if (bit_index >= word_width) return 0;
    return dv_ram_inject(path, addr, bit_index % 32);
  endfunction

  // Every value of every result bank gets a double flip that lands only if the word is read
  // before its first write, so a read of a bank that holds no frame shows as an error.
  task automatic poison_unwritten();
    int placed;
    int poison_bits[2];
    poison_bits = '{3, 5};
    placed = 0;
    for (int bank = 0; bank < TABLE_BANKS; bank++) begin
      for (int entry = 0; entry < 256; entry++) begin
        for (int slot = 0; slot < 7; slot++) begin
          foreach (poison_bits[i]) begin
            int bit_index;
            string path;
            bit_index = word_bit(slot, 1'b0, poison_bits[i]);
            path = $sformatf(
                "u_dut.u_store.%s.u_zone_ram.gen_macros.gen_row[0].gen_column[%0d].",
                bank_name[bank],
                bit_index / 32
            );
            placed += dv_ram_inject_after_reads(path, entry, bit_index % 32, 0, 0);
            if (slot == 0) begin
              path = $sformatf(
                  "u_dut.u_store.%s.u_hist_ram.gen_macros.gen_row[0].gen_column[%0d].",
                  bank_name[bank],
                  bit_index / 32
              );
              placed += dv_ram_inject_after_reads(path, entry, bit_index % 32, 0, 0);
            end
          end
        end
      end
    end
    if (placed != TABLE_BANKS * 256 * 8 * 2) begin
      fail($sformatf("%0d flips placed in unwritten banks", placed));
    end
  endtask

  // Bit of value word k within a stored word, for codeword half and codeword bit
  function automatic int word_bit(int value_slot, bit high, int code_bit);
    return value_slot * 44 + 2 * code_bit + int'(high);
  endfunction

  // A single flip in the visible bank is corrected on read, a double one in codeword A of the
  // low half (data bits 0 and 1 at code bits 3 and 5) reads as error with those bits flipped.
  task automatic result_flips();
    stats_frame frame;
    bit camera;
    int bank;
    longint unsigned count_before;
    int expected_fixes;
    int used[$];
    stop_reader();
    camera = (camera_order == "") ? 1'b0 : 1'($urandom());
    frame  = visible_in(camera, cycle + 1);
    if (frame == null) begin
      pause_reader = 1'b0;
      return;
    end
    bank = 2 * int'(camera) + int'(u_dut.visible_bank_q[camera]);
    count_before = corrected_total;
    expected_fixes = 0;
    for (int trial = 0; trial < 6; trial++) begin
      int index;
      int slot;
      int entry;
      string ram;
      int armed;
      // Each trial takes a value of its own, because a single flip left in one codeword of a
      // value adds a correction to a later double flip in its other codeword.
      do begin
        index = $urandom_range(READABLE - 1);
        if (index >= 256 && (index - 256) % 8 == 7) index--;
      end while (index inside {used});
      used.push_back(index);
      if (index < 256) begin
        ram   = {bank_name[bank], ".u_hist_ram"};
        entry = index;
        slot  = 0;
      end else begin
        ram   = {bank_name[bank], ".u_zone_ram"};
        entry = (index - 256) / 8;
        slot  = (index - 256) % 8;
      end
      if (trial < 4) begin
        armed = inject(ram, (index < 256) ? 44 : 308, entry,
                       word_bit(slot, 1'($urandom()), $urandom_range(21)));
        check_read(camera, index, 0, 1'b0);
        expected_fixes++;
      end else begin
        armed = inject(ram, (index < 256) ? 44 : 308, entry, word_bit(slot, 1'b0, 3));
        armed += inject(ram, (index < 256) ? 44 : 308, entry, word_bit(slot, 1'b0, 5));
        check_read(camera, index, 32'h3, 1'b1);
      end
      if (armed == 0) fail($sformatf("no RAM took the flip for index %0d", index));
    end
    repeat (8) @(negedge clk);
    checks++;
    if (corrected_total - count_before != longint'(expected_fixes)) begin
      fail($sformatf(
           "%0d corrections reported for %0d single flips",
           corrected_total - count_before,
           expected_fixes
           ));
    end
    pause_reader = 1'b0;
  endtask

  // Flips placed in the live zone RAM count_before a frame's copy
  int live_fixes_expected;
  int live_double_zone;
  int live_double_slot;

  task automatic live_flips(stats_frame frame);
    int zones[$];
    for (int zone = 0; zone < 256; zone++) begin
      if ((zone % 16) < frame.zones_x && (zone / 16) < frame.zones_y) zones.push_back(zone);
    end
    zones.shuffle();
    live_fixes_expected = 0;
    live_double_zone = -1;
    for (int i = 0; i < zones.size() && i < 5; i++) begin
      int slot;
      slot = $urandom_range(6);
      if (i == 0) begin
        live_double_zone = zones[i];
        live_double_slot = slot;
        void'(inject("u_live_ram", 308, zones[i], word_bit(slot, 1'b0, 3)));
        void'(inject("u_live_ram", 308, zones[i], word_bit(slot, 1'b0, 5)));
      end else begin
        void'(inject(
            "u_live_ram", 308, zones[i], word_bit(slot, 1'($urandom()), $urandom_range(21))
        ));
        live_fixes_expected++;
      end
    end
  endtask

  task automatic check_live_flips(stats_frame frame, longint unsigned count_before);
    stop_reader();
    repeat (8) @(negedge clk);
    checks++;
    if (corrected_total - count_before != longint'(live_fixes_expected)) begin
      fail($sformatf(
           "copy reported %0d corrections for %0d single flips",
           corrected_total - count_before,
           live_fixes_expected
           ));
    end
    if (live_double_zone >= 0 && 256 + 8 * live_double_zone < READABLE) begin
      check_read(frame.camera, 256 + 8 * live_double_zone + live_double_slot, 32'h3, 1'b1);
    end
    for (int k = 0; k < 7; k++) begin
      if (live_double_zone >= 0 && k != live_double_slot && 256 + 8 * live_double_zone < READABLE) begin
        check_read(frame.camera, 256 + 8 * live_double_zone + k, 0, 1'b0);
      end
    end
    pause_reader = 1'b0;
  endtask

  // SEQUENCE
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("frames=%d", frames)) frames = 24;
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 0;
    if (!$value$plusargs("late=%d", late_percent)) late_percent = 0;
    flips  = $test$plusargs("flips");
    aborts = $test$plusargs("aborts");
    reads  = !$test$plusargs("noreads") && !flips;
    if (!$value$plusargs("cameras=%s", camera_order)) camera_order = "";
    void'($urandom(seed));
    rst_n = 1'b0;
    ctrl_all_abort = 1'b0;
    tone_stats_valid = 1'b0;
    tone_stats_beat = '0;
    regs_all_frame = '0;
    regs_tone_cfg = '0;
    pause_reader = 1'b0;
    if (READABLE < RESULT_ENTRIES) begin
      $display(
          "tb_stats: note: window indices %0d to %0d are not read, the request index has %0d bits",
          READABLE, RESULT_ENTRIES - 1, TABLE_ADDR_W);
    end
    repeat (5) @(negedge clk);
    poison_unwritten();
    rst_n = 1'b1;
    if (flips) dv_ram_print();
    repeat (5) @(negedge clk);

    // Results read zero count_before the first frame
    stop_reader();
    for (int i = 0; i < 16; i++) check_read(1'(i % 2), $urandom_range(READABLE - 1), 0, 1'b0);
    pause_reader = 1'b0;

    for (int id = 0; id < frames; id++) begin
      stats_frame frame;
      abort_e abort;
      frame = new_frame(id, pick_scene(id));
      abort = ABORT_NONE;
      if (aborts && id % 3 == 2) abort = abort_e'(1 + (id / 3) % 5);
      if (abort == ABORT_WAIT) begin
        // An earlier frame whose frame-done comes late keeps this one waiting
        force_late = 1'b1;
        run_frame(new_frame(3000 + id, SCENE_RANDOM, 1'b1), ABORT_NONE);
        frame = new_frame(id, pick_scene(id), 1'b1);
      end
      if (flips && id % 2 == 1) begin
        longint unsigned count_before;
        settle();
        result_flips();
        live_flips(frame);
        count_before = corrected_total;
        run_frame(frame, abort);
        settle();
        check_live_flips(frame, count_before);
        // Both banks are rewritten count_before a poisoned word could be read at random
        run_frame(new_frame(1000 + id, SCENE_RANDOM), ABORT_NONE);
        run_frame(new_frame(2000 + id, SCENE_RANDOM), ABORT_NONE);
        // With cameras in turn, the banks of the other camera too
        if (camera_order == "abab") begin
          run_frame(new_frame(1001 + id, SCENE_RANDOM), ABORT_NONE);
          run_frame(new_frame(2001 + id, SCENE_RANDOM), ABORT_NONE);
        end
        settle();
      end else begin
        run_frame(frame, abort);
      end
      if (id % 4 == 3) settle();
    end
    settle();

    // Full sweep of the last frame
    stop_reader();
    for (int i = 0; i < READABLE; i++) check_read(1'b0, i, 0, 1'b0);
    if (camera_order != "") begin
      for (int i = 0; i < READABLE; i++) check_read(1'b1, i, 0, 1'b0);
    end

    if (aborts) begin
      $display("tb_stats: aborts in the cycle of a frame-done pulse: %0d", pulses_dropped);
      for (int kind = ABORT_FRAME; kind <= ABORT_RESET; kind++) begin
        $display("tb_stats: aborts of kind %0d: %0d", kind, abort_seen[kind]);
      end
    end
    $display("tb_stats: %0d timing checks, %0d reads started during a copy", timing_checks,
             reads_during_copy);
    $display("tb_stats: gains at the lower limit %0d, at the upper limit %0d, zones with Y = 0 %0d",
             gains_at_min, gains_at_max, dark_zones);
    $display(
        "tb_stats: %0d frames, %0d late frame-done events, %0d reads set up in a flip cycle, %0d in the cycle after",
        frames, late_frames, reads_in_flip_cycle, reads_after_flip_cycle);
    $display("tb_stats: %0d visible bank checks", bank_checks);
    if (camera_order != "" && reads) begin
      $display(
          "tb_stats: cameras %s, %0d reads set up in a flip cycle of the other camera, %0d of a camera before its first frame",
          camera_order, reads_in_other_flip_cycle, reads_before_first);
      if (reads_in_other_flip_cycle == 0) fail("no read met a frame-done of the other camera");
      if (reads_in_flip_cycle == 0) fail("no read met a frame-done of its own camera");
      if (reads_before_first == 0) fail("no read of a camera before its first frame");
    end
    if (errors == 0) begin
      $display("tb_stats: PASS seed %0d, %0d checks", seed, checks);
    end else begin
      $display("tb_stats: FAIL seed %0d, %0d errors in %0d checks", seed, errors, checks);
    end
    $finish;
  end

  initial begin
    repeat (TIMEOUT) @(negedge clk);
    $fatal(1, "tb_stats: timeout");
  end

endmodule
