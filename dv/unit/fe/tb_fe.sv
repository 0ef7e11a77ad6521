// Unit test of the RAW front end against a frame-level reference model.
module tb_fe;
  import da_pkg::*;
  import da_fe_pkg::*;

  localparam int MAX_W = 128;
  localparam int MAX_H = 96;
  localparam int NODES = 17;
  localparam int SWEEP_CYCLES = 3000;  // two idle sweeps of 1,224 reads with margin
  localparam int HOLD_CYCLES = 4;  // a scrub read is written back 4 cycles later while idle

  // DUT PORTS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ctrl_all_abort = 1'b0;
  logic fe_ctrl_idle;
  frame_cfg_t [1:0] regs_all_frame;
  fe_cfg_t [1:0] regs_fe_cfg;
  table_req_t regs_lsc_req;
  table_rsp_t lsc_regs_rsp;
  logic lsc_regs_init_done;
  logic [TABLE_BANKS-1:0] ctrl_lsc_bank_in_use;
  logic align_fe_valid = 1'b0;
  raw_beat_t align_fe_beat;
  logic fe_align_ready;
  logic fe_merge_valid;
  fe_beat_t fe_merge_beat;
  logic merge_fe_ready = 1'b1;
  event_count_t fe_regs_corrected;
  event_count_t fe_regs_uncorrectable;
  event_count_t fe_regs_dpc_replaced;
  event_count_t lsc_regs_table_corrected;
  fault_t fe_ctrl_fault;
  ecc_status_t fe_regs_buffer;

  always #1 clk = !clk;

  da_fe u_dut (.*);

  // STIMULUS STATE
  int unsigned seed;
  int gap_percent;
  int stall_percent;
  int errors;
  int checked_beats;

  logic [11:0] raw[EXPOSURES][MAX_H][MAX_W];
  bit flag[EXPOSURES][MAX_H][MAX_W];
  bit lost_extra[EXPOSURES][MAX_H][MAX_W];  // uncorrectable in the window by injection
  bit model_replaced[EXPOSURES][MAX_H][MAX_W];  // replaced in the last modelled frame
  int lsc_table[TABLE_BANKS][LSC_ENTRIES];  // physical bank 2 * camera + bank

  fe_beat_t expected[$];
  longint count_corrected;
  longint count_uncorrectable;
  longint count_replaced;
  longint count_table_corrected;
  longint expect_replaced;
  longint expect_corrected;
  longint expect_uncorrectable;
  fault_t faults[$];
  longint refused_cycles;  // a beat waiting while the unit is not ready
  longint shortest_ram_cycles;  // exposure 3 row store enabled

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic int minimum(int a, int b);
    return (a < b) ? a : b;
  endfunction

  // REFERENCE MODEL
  function automatic frame_cfg_t frame_settings(logic [11:0] width, logic [11:0] height, cfa_e cfa,
                                                bit four, pattern_e pattern = PATTERN_BAYER,
                                                logic [3:0] phase = '0);
    frame_cfg_t frame;
    frame = '0;
    frame.width = width;
    frame.height = height;
    frame.cfa = cfa;
    frame.four_exposures = four;
    frame.pattern = pattern;
    frame.phase = phase;
    return frame;
  endfunction

  // Channel of a 4x4 site, written out from the tile rather than taken from the package.
  function automatic int tile_channel(frame_cfg_t frame, int y, int x);
    int tile[4][4] = '{
        '{CH_B, CH_G, CH_R, CH_G},
        '{CH_G, CH_IR, CH_G, CH_IR},
        '{CH_R, CH_G, CH_B, CH_G},
        '{CH_G, CH_IR, CH_G, CH_IR}
    };
    return tile[(y+int'(frame.phase[3:2]))%4][(x+int'(frame.phase[1:0]))%4];
  endfunction

  function automatic bit pattern4(frame_cfg_t frame);
    return frame.pattern == PATTERN_RGBIR_4;
  endfunction

  function automatic int mirror(int coordinate, int size);
    if (coordinate < 0) return -coordinate;
    if (coordinate >= size) return 2 * size - 2 - coordinate;
    return coordinate;
  endfunction

  function automatic bit inside_frame(int y, int x, int width, int height);
    return y >= 0 && y < height && x >= 0 && x < width;
  endfunction

  // Tap (dy, dx) of centre (y, x). Bayer and 2x2 mirror about the edge. In 4x4 frames a tap
  // outside takes its partner through the centre, and where the partner is outside too, the tap
  // mirrored through the centre in its outside direction only.
  function automatic int tap(frame_cfg_t frame, int exposure, int y, int x, int dy, int dx);
    int width;
    int height;
    int row;
    int column;
    width = int'(frame.width);
    height = int'(frame.height);
    if (!pattern4(frame)) begin
      row = mirror(y + dy, height);
      column = mirror(x + dx, width);
    end else if (inside_frame(y + dy, x + dx, width, height)) begin
      row = y + dy;
      column = x + dx;
    end else if (inside_frame(y - dy, x - dx, width, height)) begin
      row = y - dy;
      column = x - dx;
    end else begin
      row = (y + dy < 0 || y + dy >= height) ? y - dy : y + dy;
      column = (x + dx < 0 || x + dx >= width) ? x - dx : x + dx;
    end
    return int'(raw[exposure][row][column]);
  endfunction

  function automatic int cell_log2(logic [2:0] field);
    return (field == 0) ? 8 : int'(field);
  endfunction

  function automatic longint node_gain(int bank, int channel, int i, int j);
    return longint'(lsc_table[bank][289*channel+17*j+i]);
  endfunction

  function automatic int gain_channel(frame_cfg_t frame, int y, int x);
    if (pattern4(frame)) return tile_channel(frame, y, x);
    return (2 * (y % 2) + (x % 2)) ^ int'(frame.cfa);
  endfunction

  function automatic longint shading_gain(fe_cfg_t cfg, frame_cfg_t frame, int bank, int x, int y);
    int kx;
    int ky;
    int channel;
    int i;
    int j;
    int fx;
    int fy;
    int i0;
    int i1;
    int j0;
    int j1;
    longint v0;
    longint v1;
    longint h;
    if (!cfg.lsc_enable) return 65536;
    kx = cell_log2(cfg.lsc_cell_log2_x);
    ky = cell_log2(cfg.lsc_cell_log2_y);
    channel = gain_channel(frame, y, x);
    j = y >> ky;
    fy = y - (j << ky);
    i = x >> kx;
    fx = x - (i << kx);
    j0 = minimum(j, 16);
    j1 = minimum(j + 1, 16);
    i0 = minimum(i, 16);
    i1 = minimum(i + 1, 16);
    v0 = (node_gain(bank, channel, i0, j0) * ((1 << ky) - fy) +
          node_gain(bank, channel, i0, j1) * fy) << (8 - ky);
    v1 = (node_gain(bank, channel, i1, j0) * ((1 << ky) - fy) +
          node_gain(bank, channel, i1, j1) * fy) << (8 - ky);
    h = v0 * ((1 << kx) - fx) + v1 * fx;
    return (h * (1 << (8 - kx)) + 512) >> 10;
  endfunction

  // Exposure 3 of a three-exposure frame stays zero.
  task automatic build_expected(fe_cfg_t cfg, frame_cfg_t frame, int bank, stamp_t stamp);
    int width;
    int height;
    width  = int'(frame.width);
    height = int'(frame.height);
    for (int y = 0; y < height; y++) begin
      for (int beat = 0; beat < width / 2; beat++) begin
        fe_beat_t out;
        out = '0;
        out.mark.sof = y == 0 && beat == 0;
        out.mark.eol = beat == width / 2 - 1;
        out.mark.eof = out.mark.eol && y == height - 1;
        out.stamp = stamp;
        for (int exposure = 0; exposure < (frame.four_exposures ? 4 : 3); exposure++) begin
          for (int lane = 0; lane < 2; lane++) begin
            int x;
            int channel;
            int centre;
            int neighbour_max;
            int neighbour_min;
            int corrected;
            int black;
            int level;
            bit diagonal;
            bit lost;
            bit outlier;
            x = 2 * beat + lane;
            channel = pattern4(frame) ? tile_channel(frame, y, x) : 2 * (y % 2) + (x % 2);
            diagonal = pattern4(frame) && (channel == CH_R || channel == CH_B);
            centre = tap(frame, exposure, y, x, 0, 0);
            neighbour_max = -1;
            neighbour_min = 1 << 20;
            for (int dy = -2; dy <= 2; dy += 2) begin
              for (int dx = -2; dx <= 2; dx += 2) begin
                int value;
                if (dy == 0 && dx == 0) continue;
                if (diagonal && (dy == 0 || dx == 0)) continue;
                value = tap(frame, exposure, y, x, dy, dx);
                if (value > neighbour_max) neighbour_max = value;
                if (value < neighbour_min) neighbour_min = value;
              end
            end
            lost = flag[exposure][y][x] || lost_extra[exposure][y][x];
            outlier = centre > neighbour_max + int'(cfg.dpc_threshold) ||
                centre + int'(cfg.dpc_threshold) < neighbour_min;
            corrected = centre;
            model_replaced[exposure][y][x] = lost || (cfg.dpc_enable && outlier);
            if (lost || (cfg.dpc_enable && outlier)) begin
              if (diagonal) begin
                corrected = (tap(frame, exposure, y, x, -2, -2) + tap(frame, exposure, y, x, -2, 2) +
                             tap(frame, exposure, y, x, 2, -2) + tap(frame, exposure, y, x, 2, 2) +
                             2) >> 2;
              end else begin
                corrected = (tap(frame, exposure, y, x, -2, 0) + tap(frame, exposure, y, x, 2, 0) +
                             tap(frame, exposure, y, x, 0, -2) + tap(frame, exposure, y, x, 0, 2) +
                             2) >> 2;
              end
              expect_replaced++;
            end
            black = int'(cfg.black[exposure][channel]);
            level = (corrected > black) ? corrected - black : 0;
            out.px[exposure][lane].sat = corrected >= int'(cfg.white[exposure]);
            out.px[exposure][lane].level = level_t'(level);
            out.px[exposure][lane].gained =
                gained_t'(longint'(level) * shading_gain(cfg, frame, bank, x, y));
            if (lost) expect_uncorrectable++;
          end
        end
        expected.push_back(out);
      end
    end
  endtask

  // REGISTER PORT
  // Shortest and longest answer per access kind, write at index 1
  int access_cycles_min[2] = '{1000, 1000};
  int access_cycles_max[2] = '{0, 0};

  task automatic table_access(input bit write, input int bank, input int index, input int wdata,
                              output int rdata);
    int cycles;
    regs_lsc_req.valid  <= 1'b1;
    regs_lsc_req.write  <= write;
    regs_lsc_req.camera <= bank[1];
    regs_lsc_req.bank   <= bank[0];
    regs_lsc_req.index <= TABLE_ADDR_W'(index);
    regs_lsc_req.wdata <= 32'(wdata);
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
    end while (!lsc_regs_rsp.ready);
    if (index < LSC_ENTRIES) begin
      access_cycles_min[write] = minimum(access_cycles_min[write], cycles);
      access_cycles_max[write] = cycles > access_cycles_max[write] ? cycles : access_cycles_max[write];
    end
    rdata = int'(lsc_regs_rsp.rdata);
    regs_lsc_req.valid <= 1'b0;

    // Gaps of 1 to 5 cycles meet the scrub steps at every phase.
    repeat (1 + index % 5) @(posedge clk);
  endtask

  task automatic table_write(int bank, int index, int value);
    int unused;
    table_access(1'b1, bank, index, value, unused);
    if (index < LSC_ENTRIES) lsc_table[bank][index] = value & 12'hfff;
  endtask

  task automatic table_check(int bank, int index);
    int value;
    int want;
    table_access(1'b0, bank, index, 0, value);
    want = (index < LSC_ENTRIES) ? lsc_table[bank][index] : 0;
    if (value != want) begin
      $error("tb_fe: table bank %0d entry %0d reads %03x, expected %03x", bank, index, value, want);
      errors++;
    end
  endtask

  // FRAME SOURCE
  raw_beat_t send_queue[$];

  always @(posedge clk) begin
    if (!align_fe_valid || fe_align_ready) begin
      if (send_queue.size() != 0 && rand_range(1, 100) > gap_percent) begin
        align_fe_beat  <= send_queue.pop_front();
        align_fe_valid <= 1'b1;
      end else begin
        align_fe_valid <= 1'b0;
      end
    end
  end

  task automatic send_frame(int width, int height, bit ctx, int bank);
    for (int y = 0; y < height; y++) begin
      for (int beat = 0; beat < width / 2; beat++) begin
        raw_beat_t in;
        in.mark.sof = y == 0 && beat == 0;
        in.mark.eol = beat == width / 2 - 1;
        in.mark.eof = in.mark.eol && y == height - 1;
        in.stamp = '0;
        in.stamp.tag = 4'(y);
        in.stamp.ctx = ctx;
        in.stamp.camera = bank[1];
        in.stamp.bank[TBL_LSC] = bank[0];
        // Exposure 3 carries codes and flags in three-exposure frames too, which must be ignored.
        for (int exposure = 0; exposure < EXPOSURES; exposure++) begin
          for (int lane = 0; lane < 2; lane++) begin
            in.px[exposure][lane].value = raw[exposure][y][2*beat+lane];
            in.px[exposure][lane].flag  = flag[exposure][y][2*beat+lane];
          end
        end
        send_queue.push_back(in);
      end
      // Flips must land between the write of a row and its first read.
      if (window_flips.size() != 0) begin
        do @(posedge clk); while (send_queue.size() != 0 || align_fe_valid);
        inject_after_row(y, height);
      end
    end
    do @(posedge clk); while (send_queue.size() != 0 || align_fe_valid);
  endtask

  // Window flips planned by a test, applied once row `row` is stored.
  typedef struct {
    int row;
    int exposure;
    int x;
    int code_bits[$];
  } window_flip_t;

  window_flip_t window_flips[$];

  task automatic inject_after_row(int sent_row, int height);
    foreach (window_flips[index]) begin
      if (minimum(window_flips[index].row + 1, height - 1) == sent_row) begin
        foreach (window_flips[index].code_bits[flip]) begin
          inject_window(window_flips[index].exposure, window_flips[index].row,
                        window_flips[index].x, window_flips[index].code_bits[flip]);
        end
      end
    end
  endtask

  // Word bit of pixel x's codeword bit in its row RAM, then the macro tile that holds it.
  task automatic inject_window(int exposure, int row, int x, int code_bit);
    int word;
    int word_bit;
    int armed;
    string path;
    word = x / 4;
    word_bit = 36 * ((x / 2) % 2) + 2 * code_bit + (x % 2);
    path = $sformatf(
        "g_store[%0d].u_store.g_row[%0d].u_ram.gen_macros.gen_row[%0d].gen_column[%0d]",
        exposure,
        row % 4,
        word / WINDOW_MACRO_D,
        word_bit / WINDOW_MACRO_W
    );
    armed = dv_ram_pkg::dv_ram_inject(path, word % WINDOW_MACRO_D, word_bit % WINDOW_MACRO_W);
    if (armed != 1) begin
      $error("tb_fe: window flip armed %0d macros at %s", armed, path);
      errors++;
    end
  endtask

  // Macro tiling that the RAM wrapper chose, for mapping flips onto tiles.
  int WINDOW_MACRO_W;
  int WINDOW_MACRO_D;
  int TABLE_MACRO_W;
  int TABLE_MACRO_D;
  int ODD_MACRO_W;
  int ODD_MACRO_D;

  initial begin
    WINDOW_MACRO_W = u_dut.g_store[0].u_store.g_row[0].u_ram.gen_macros.MACRO_W;
    WINDOW_MACRO_D = u_dut.g_store[0].u_store.g_row[0].u_ram.gen_macros.MACRO_D;
    TABLE_MACRO_W  = u_dut.u_lsc.u_table.u_ram_even.gen_macros.MACRO_W;
    TABLE_MACRO_D  = u_dut.u_lsc.u_table.u_ram_even.gen_macros.MACRO_D;
    ODD_MACRO_W    = u_dut.u_lsc.u_table.u_ram_odd.gen_macros.MACRO_W;
    ODD_MACRO_D    = u_dut.u_lsc.u_table.u_ram_odd.gen_macros.MACRO_D;
  end

  // Flip one codeword bit of a word in the even-row LSC RAM.
  task automatic inject_table(int address, int word_bit);
    string path;
    int armed;
    path = $sformatf(
        "u_ram_even.gen_macros.gen_row[%0d].gen_column[%0d]",
        address / TABLE_MACRO_D,
        word_bit / TABLE_MACRO_W
    );
    armed = dv_ram_pkg::dv_ram_inject(path, address % TABLE_MACRO_D, word_bit % TABLE_MACRO_W);
    if (armed != 1) begin
      $error("tb_fe: table flip armed %0d macros at %s", armed, path);
      errors++;
    end
  endtask

  // Flip one codeword bit of a word in the odd-row LSC RAM.
  task automatic inject_odd_table(int address, int word_bit);
    string path;
    int armed;
    path = $sformatf(
        "u_ram_odd.gen_macros.gen_row[%0d].gen_column[%0d]",
        address / ODD_MACRO_D,
        word_bit / ODD_MACRO_W
    );
    armed = dv_ram_pkg::dv_ram_inject(path, address % ODD_MACRO_D, word_bit % ODD_MACRO_W);
    if (armed != 1) begin
      $error("tb_fe: odd table flip armed %0d macros at %s", armed, path);
      errors++;
    end
  endtask

  // OUTPUT CHECK
  always @(posedge clk) begin
    if (rst_n) begin
      merge_fe_ready <= rand_range(1, 100) > stall_percent;
      if (fe_merge_valid && merge_fe_ready && !ctrl_all_abort) begin
        if (expected.size() == 0) begin
          $error("tb_fe: unexpected beat");
          errors++;
        end else begin
          fe_beat_t want;
          want = expected.pop_front();
          if (!want.mark.sof) begin
            want.stamp = fe_merge_beat.stamp;
          end
          if (fe_merge_beat !== want) begin
            if (errors < 20) begin
              $display("tb_fe: ERROR beat %0d differs: marks %b/%b", checked_beats,
                       fe_merge_beat.mark, want.mark);
              for (int exposure = 0; exposure < EXPOSURES; exposure++) begin
                for (int lane = 0; lane < 2; lane++) begin
                  if (fe_merge_beat.px[exposure][lane] !== want.px[exposure][lane]) begin
                    $display(
                        "  exposure %0d lane %0d: got sat %0d level %0d gained %0d, want %0d %0d %0d",
                        exposure, lane, fe_merge_beat.px[exposure][lane].sat,
                        fe_merge_beat.px[exposure][lane].level,
                        fe_merge_beat.px[exposure][lane].gained, want.px[exposure][lane].sat,
                        want.px[exposure][lane].level, want.px[exposure][lane].gained);
                  end
                end
              end
            end
            errors++;
          end
          checked_beats++;
        end
      end
      count_corrected += longint'(fe_regs_corrected);
      count_uncorrectable += longint'(fe_regs_uncorrectable);
      count_replaced += longint'(fe_regs_dpc_replaced);
      count_table_corrected += longint'(lsc_regs_table_corrected);
      if (fe_ctrl_fault.valid) faults.push_back(fe_ctrl_fault);
      if (fe_regs_buffer != '0) begin
        $display("tb_fe: ERROR output buffer event %b with no flip planted", fe_regs_buffer);
        errors++;
      end
      if (align_fe_valid && !fe_align_ready) refused_cycles++;
      if (u_dut.g_store[3].u_store.ram_en != '0) shortest_ram_cycles++;
    end
  end

  // FRAME CONTENTS
  task automatic fill_frame(int width, int height, int base_level, int spread);
    for (int exposure = 0; exposure < EXPOSURES; exposure++) begin
      for (int y = 0; y < MAX_H; y++) begin
        for (int x = 0; x < MAX_W; x++) begin
          int value;
          value = base_level + rand_range(-spread, spread) + 8 * ((x + y) % 7);
          raw[exposure][y][x] = 12'(value < 0 ? 0 : (value > 4095 ? 4095 : value));
          flag[exposure][y][x] = 1'b0;
          lost_extra[exposure][y][x] = 1'b0;
        end
      end
    end
  endtask

  task automatic wait_idle(int limit);
    int cycles;
    cycles = 0;
    while ((!fe_ctrl_idle || expected.size() != 0) && cycles < limit) begin
      @(posedge clk);
      cycles++;
    end
    if (cycles >= limit) begin
      $error("tb_fe: no idle after %0d cycles, %0d beats outstanding", limit, expected.size());
      errors++;
    end
    repeat (4) @(posedge clk);
  endtask

  // Model and send one frame, and return once its last beat is taken.
  task automatic queue_frame(int width, int height, bit ctx, int bank);
    stamp_t stamp;
    regs_all_frame[ctx].width = 12'(width);
    regs_all_frame[ctx].height = 12'(height);
    stamp = '0;
    stamp.tag = 4'(0);
    stamp.ctx = ctx;
    stamp.camera = bank[1];
    stamp.bank[TBL_LSC] = bank[0];
    build_expected(regs_fe_cfg[ctx], regs_all_frame[ctx], bank, stamp);
    send_frame(width, height, ctx, bank);
  endtask

  task automatic run_frame(string name, int width, int height, bit ctx, int bank);
    refused_cycles = 0;
    shortest_ram_cycles = 0;
    queue_frame(width, height, ctx, bank);
    // At full rate the unit refuses a beat only in the cycle after each end of line.
    if (stall_percent == 0 && gap_percent == 0 && window_flips.size() == 0 &&
        refused_cycles > height) begin
      $error("tb_fe: %s: %0d refused cycles in %0d rows", name, refused_cycles, height);
      errors++;
    end
    wait_idle(200000);
    if (!regs_all_frame[ctx].four_exposures && shortest_ram_cycles != 0) begin
      $error("tb_fe: %s: exposure 3 row store enabled in %0d cycles of a three-exposure frame",
             name, shortest_ram_cycles);
      errors++;
    end
    check_counts(name);
  endtask

  task automatic check_counts(string name);
    if (count_replaced != expect_replaced) begin
      $error("tb_fe: %s: %0d replaced, expected %0d", name, count_replaced, expect_replaced);
      errors++;
    end
    if (count_uncorrectable != expect_uncorrectable) begin
      $error("tb_fe: %s: %0d uncorrectable, expected %0d", name, count_uncorrectable,
             expect_uncorrectable);
      errors++;
    end
    if (count_corrected != expect_corrected) begin
      $error("tb_fe: %s: %0d corrected, expected %0d", name, count_corrected, expect_corrected);
      errors++;
    end
    $display("tb_fe: %s: %0d beats checked, %0d replaced, %0d corrected, %0d uncorrectable", name,
             checked_beats, count_replaced, count_corrected, count_uncorrectable);
  endtask

  function automatic fe_cfg_t random_cfg(bit dpc_enable, bit lsc_enable);
    fe_cfg_t cfg;
    for (int exposure = 0; exposure < EXPOSURES; exposure++) begin
      for (int phase = 0; phase < 4; phase++) begin
        cfg.black[exposure][phase] = raw_t'(rand_range(0, 300));
      end
      cfg.white[exposure] = raw_t'(rand_range(3000, 4095));
    end
    cfg.dpc_enable = dpc_enable;
    cfg.dpc_threshold = raw_t'(rand_range(16, 200));
    cfg.lsc_enable = lsc_enable;
    cfg.lsc_cell_log2_x = 3'(rand_range(1, 3));
    cfg.lsc_cell_log2_y = 3'(rand_range(1, 3));
    return cfg;
  endfunction

  // DEFECTS
  task automatic plant_defects(int width, int height);
    int spots[10][2] = '{
        '{0, 0},
        '{0, 1},
        '{1, 0},
        '{height - 1, width - 1},
        '{height - 2, width - 1},
        '{height - 1, 0},
        '{0, width - 1},
        '{height / 2, width / 2},
        '{5, 9},
        '{height - 3, 4}
    };
    foreach (spots[index]) begin
      int exposure;
      exposure = index % 3;
      raw[exposure][spots[index][0]][spots[index][1]] = (index % 2) ? 12'd4095 : 12'd0;
    end
    flag[0][1][1] = 1'b1;
    flag[1][0][width-1] = 1'b1;
    flag[2][height-1][width-2] = 1'b1;
    flag[2][height/2][7] = 1'b1;
    flag[0][height-1][0] = 1'b1;
    raw[3][2][3] = 12'd4095;
    raw[3][height-1][width-3] = 12'd0;
    raw[3][0][0] = 12'd4095;
    flag[3][0][2] = 1'b1;
    flag[3][height-2][width-1] = 1'b1;
  endtask

  // Hot and cold sites of the last call, {exposure, y, x}
  int planted_sites[$][3];

  // R and B sites of a 4x4 frame within two pixels of an edge, every third one hot, cold or
  // flagged in turn, and a few inside. Returns the number of hot and cold sites.
  task automatic plant_rb_defects(frame_cfg_t frame, output int planted);
    int width;
    int height;
    int site;
    width = int'(frame.width);
    height = int'(frame.height);
    planted = 0;
    site = 0;
    planted_sites.delete();
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        int channel;
        int exposure;
        bit near_edge;
        channel = tile_channel(frame, y, x);
        if (channel != CH_R && channel != CH_B) continue;
        near_edge = y < 2 || y >= height - 2 || x < 2 || x >= width - 2;
        // Inside sites keep four pixels from the edges, so that no two defects share a diagonal.
        if (!near_edge && !(inside_frame(y - 4, x - 4, width - 8, height - 8) &&
                            ((x % 16 == 5 && y % 4 == 2) || (x % 16 == 10 && y % 4 == 1)))) begin
          continue;
        end
        site++;
        if (site % 3 != 0) continue;
        exposure = (site / 3) % (frame.four_exposures ? 4 : 3);
        case ((site / 3) % 3)
          0: raw[exposure][y][x] = 12'd4095;
          1: raw[exposure][y][x] = 12'd0;
          default: flag[exposure][y][x] = 1'b1;
        endcase
        if ((site / 3) % 3 != 2) begin
          planted++;
          planted_sites.push_back('{exposure, y, x});
        end
      end
    end
  endtask

  // A mosaic with one level per channel (R, G, IR, B) and little noise.
  task automatic fill_channels(frame_cfg_t frame, int levels[4]);
    for (int exposure = 0; exposure < EXPOSURES; exposure++) begin
      for (int y = 0; y < MAX_H; y++) begin
        for (int x = 0; x < MAX_W; x++) begin
          int quad[2][2] = '{'{CH_G, CH_R}, '{CH_B, CH_IR}};
          int channel;
          channel = quad[(y+int'(frame.phase[1]))%2][(x+int'(frame.phase[0]))%2];
          if (frame.phase[2] && channel == CH_R) channel = CH_B;
          else if (frame.phase[2] && channel == CH_B) channel = CH_R;
          raw[exposure][y][x] = 12'(levels[channel] + rand_range(-8, 8));
          flag[exposure][y][x] = 1'b0;
          lost_extra[exposure][y][x] = 1'b0;
        end
      end
    end
  endtask

  // SCRUB OBSERVATION
  // Independent (18,12) encoder and the stored even-RAM word, to check words after a race.
  function automatic logic [17:0] secded_code(logic [11:0] data);
    logic [17:0] code;
    int data_bit;
    code = '0;
    data_bit = 0;
    for (int position = 3; position < 18; position++) begin
      if ((position & (position - 1)) != 0) begin
        code[position] = data[data_bit];
        data_bit++;
      end
    end
    for (int check = 1; check < 18; check *= 2) begin
      for (int position = 3; position < 18; position++) begin
        if ((position & (position - 1)) != 0 && (position & check) != 0) begin
          code[check] ^= code[position];
        end
      end
    end
    code[0] = ^code[17:1];
    return code;
  endfunction

  function automatic logic [35:0] table_word(int entry_a, int entry_b);
    logic [17:0] code_a;
    logic [17:0] code_b;
    logic [35:0] word;
    code_a = secded_code(12'(entry_a));
    code_b = secded_code(12'(entry_b));
    for (int index = 0; index < 18; index++) begin
      word[2*index]   = code_a[index];
      word[2*index+1] = code_b[index];
    end
    return word;
  endfunction

  function automatic logic [35:0] stored_even_word(int address);
    return u_dut.u_lsc.u_table.u_ram_even.gen_macros.gen_row[0].gen_column[0].gen_2048x39.u_macro
        .cells[address][35:0];
  endfunction

  // Every sweep must take one free RAM cycle per even-RAM address and one per write-back. Sweeps
  // with register traffic or an uncorrectable word are not checked.
  longint cycle_count;
  longint race_read_cycle;
  longint race_write_cycle;
  longint last_fault_cycle;
  int race_address;
  int cancel_count;
  bit sweep_open;
  bit sweep_skip;
  int sweep_cycles;
  int sweep_free;
  int sweep_fetch;
  int sweep_writes;
  int sweeps_checked;
  int sweep_idle_min = 1 << 30;
  int sweep_idle_max;
  int sweep_loaded_cycles;
  int sweep_loaded_fetch;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle_count++;
      if (fe_ctrl_fault.valid) last_fault_cycle = cycle_count;
      if (u_dut.u_lsc.u_table.scrub_read && int'(u_dut.u_lsc.u_table.scrub_pos.addr) == race_address
          && race_read_cycle < 0) begin
        race_read_cycle = cycle_count;
      end
      if (u_dut.u_lsc.u_table.regs_write) race_write_cycle = cycle_count;
      if (u_dut.u_lsc.u_table.scrub_cancelled) cancel_count++;

      if (u_dut.u_lsc.u_table.scrub_read && u_dut.u_lsc.u_table.scrub_pos.addr == '0) begin
        if (sweep_open && !sweep_skip && cycle_count > last_fault_cycle + 8) begin
          sweeps_checked++;
          if (sweep_free != LSC_EVEN_WORDS + sweep_writes) begin
            $error("tb_fe: sweep of %0d cycles had %0d free cycles and %0d write-backs",
                   sweep_cycles, sweep_free, sweep_writes);
            errors++;
          end
          if (sweep_fetch == 0 && sweep_writes == 0) begin
            sweep_idle_min = minimum(sweep_idle_min, sweep_cycles);
            sweep_idle_max = sweep_cycles > sweep_idle_max ? sweep_cycles : sweep_idle_max;
          end
          if (sweep_fetch > sweep_loaded_fetch) begin
            sweep_loaded_fetch  = sweep_fetch;
            sweep_loaded_cycles = sweep_cycles;
          end
        end
        sweep_open = 1'b1;
        sweep_skip = 1'b0;
        sweep_cycles = 0;
        sweep_free = 0;
        sweep_fetch = 0;
        sweep_writes = 0;
      end
      sweep_cycles++;
      if (u_dut.u_lsc.u_table.fetch_table_read) sweep_fetch++;
      else sweep_free++;
      if (u_dut.u_lsc.u_table.scrub_write) sweep_writes++;
      if (regs_lsc_req.valid || fe_ctrl_fault.valid) sweep_skip = 1'b1;
    end
  end

  // Returns in the cycle after the scrubber read the word at `address`.
  task automatic wait_scrub_read(int address);
    do @(posedge clk);
    while (!(u_dut.u_lsc.u_table.scrub_read &&
             int'(u_dut.u_lsc.u_table.scrub_pos.addr) == address));
  endtask

  // TESTS
  initial begin
    int init_cycles;
    int width;
    int height;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 0;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 0;
    void'($urandom(seed));
    errors = 0;
    checked_beats = 0;
    race_address = -1;
    last_fault_cycle = -100;
    regs_lsc_req = '0;
    ctrl_lsc_bank_in_use = 4'b0001;
    regs_all_frame[0] = frame_settings(12'd64, 12'd16, CFA_RGGB, 1'b0);
    regs_all_frame[1] = frame_settings(12'd64, 12'd16, CFA_GBRG, 1'b0);
    regs_fe_cfg[0] = random_cfg(1'b1, 1'b0);
    regs_fe_cfg[1] = random_cfg(1'b1, 1'b0);
    for (int bank = 0; bank < TABLE_BANKS; bank++) begin
      for (int index = 0; index < LSC_ENTRIES; index++) lsc_table[bank][index] = 'h400;
    end

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Init engine
    init_cycles = 0;
    while (!lsc_regs_init_done) begin
      @(posedge clk);
      init_cycles++;
    end
    if (init_cycles > 4096) begin
      $error("tb_fe: init took %0d cycles", init_cycles);
      errors++;
    end
    $display("tb_fe: init done after %0d cycles", init_cycles);
    for (int index = 0; index < LSC_ENTRIES; index += 97) begin
      for (int bank = 0; bank < TABLE_BANKS; bank++) begin
        table_check(bank, (bank % 2 == 0) ? index : LSC_ENTRIES - 1 - index);
      end
    end
    table_check(3, LSC_ENTRIES - 1);

    // Table port, whole bank 1 and a few of bank 0, then every entry read back
    for (int index = 0; index < LSC_ENTRIES; index++)
    table_write(1'b1, index, rand_range(256, 4095));
    for (int index = 0; index < LSC_ENTRIES; index += 13)
    table_write(1'b0, index, rand_range(512, 2048));
    table_write(1'b1, LSC_ENTRIES + 3, 'h123);
    for (int index = 0; index < LSC_ENTRIES; index++) begin
      table_check(1'b0, index);
      table_check(1'b1, index);
    end
    table_check(1'b1, LSC_ENTRIES + 3);
    $display("tb_fe: table port checked, reads %0d to %0d cycles, writes %0d to %0d",
             access_cycles_min[0], access_cycles_max[0], access_cycles_min[1],
             access_cycles_max[1]);

    // With no frame running the scrubber never delays a request.
    for (int write = 0; write < 2; write++) begin
      if (access_cycles_max[write] != access_cycles_min[write]) begin
        $error("tb_fe: table %s answered in %0d to %0d cycles, one latency expected",
               write ? "write" : "read", access_cycles_min[write], access_cycles_max[write]);
        errors++;
      end
    end

    // Black level, white level and DPC with planted defects and flagged pixels
    width  = 64;
    height = 16;
    fill_frame(width, height, 1200, 40);
    plant_defects(width, height);
    run_frame("dpc on", width, height, 1'b0, 1'b0);

    fill_frame(width, height, 600, 30);
    plant_defects(width, height);
    regs_fe_cfg[1] = random_cfg(1'b0, 1'b0);
    run_frame("dpc off, flagged pixels", width, height, 1'b1, 1'b0);

    // Lens shading on bank 1 with every node row of the grid in reach
    regs_fe_cfg[0] = random_cfg(1'b1, 1'b1);
    fill_frame(width, height, 2000, 400);
    run_frame("lsc bank 1", width, height, 1'b0, 1'b1);

    // Largest gain on the corner pixel: past node 16 in both directions
    width = 64;
    height = 40;
    regs_all_frame[1] = frame_settings(12'(width), 12'(height), CFA_BGGR, 1'b0);
    regs_fe_cfg[1] = random_cfg(1'b0, 1'b1);
    regs_fe_cfg[1].lsc_cell_log2_x = 3'd1;
    regs_fe_cfg[1].lsc_cell_log2_y = 3'd1;
    for (int exposure = 0; exposure < 3; exposure++) begin
      regs_fe_cfg[1].black[exposure] = '0;
      regs_fe_cfg[1].white[exposure] = 12'd4095;
    end
    for (int channel = 0; channel < 4; channel++)
    table_write(1'b0, 289 * channel + 17 * 16 + 16, 'hfff);
    fill_frame(width, height, 4095, 0);
    run_frame("largest gain corner", width, height, 1'b1, 1'b0);
    if (longint'(u_dut.u_lsc.row_gain[1][1][1][16]) != 64'd4095 * 256) begin
      $error("tb_fe: last node row gain %0d", u_dut.u_lsc.row_gain[1][1][1][16]);
      errors++;
    end

    // Window flips: a single flip is corrected, a double flip in one codeword is lost
    width = 64;
    height = 16;
    regs_fe_cfg[0] = random_cfg(1'b0, 1'b0);
    fill_frame(width, height, 900, 50);
    window_flips.push_back('{row: 3, exposure: 1, x: 10, code_bits: '{5}});
    window_flips.push_back('{row: 6, exposure: 2, x: 33, code_bits: '{1, 2}});
    window_flips.push_back('{row: 15, exposure: 0, x: 63, code_bits: '{4}});
    lost_extra[2][6][33] = 1'b1;
    expect_corrected += 2;
    run_frame("window flips", width, height, 1'b0, 1'b0);
    window_flips.delete();

    // Four exposures: exposure 3's own levels, defects, flags and lens shading
    width = 64;
    height = 16;
    regs_all_frame[1] = frame_settings(12'(width), 12'(height), CFA_GRBG, 1'b1);
    regs_fe_cfg[1] = random_cfg(1'b1, 1'b1);
    regs_fe_cfg[1].black[3] = '{12'd400, 12'd300, 12'd200, 12'd100};
    regs_fe_cfg[1].white[3] = 12'd1250;
    fill_frame(width, height, 1200, 40);
    plant_defects(width, height);
    run_frame("four exposures", width, height, 1'b1, 1'b1);

    // Exposure 3 window flips: a single flip is corrected, a double flip is lost
    regs_fe_cfg[1] = random_cfg(1'b0, 1'b0);
    fill_frame(width, height, 900, 50);
    window_flips.push_back('{row: 4, exposure: 3, x: 20, code_bits: '{7}});
    window_flips.push_back('{row: 9, exposure: 3, x: 41, code_bits: '{3, 4}});
    window_flips.push_back('{row: 15, exposure: 3, x: 0, code_bits: '{16}});
    window_flips.push_back('{row: 7, exposure: 0, x: 5, code_bits: '{2}});
    lost_extra[3][9][41] = 1'b1;
    expect_corrected += 3;
    run_frame("exposure 3 window flips", width, height, 1'b1, 1'b0);
    window_flips.delete();

    // Mode switches between back-to-back frames, with a context changing its mode too
    for (int frame = 0; frame < 5; frame++) begin
      bit ctx;
      ctx = frame[0];
      regs_all_frame[ctx] =
          frame_settings(12'(width), 12'(height), cfa_e'(frame % 4), 1'(frame / 2 + ctx));
      regs_fe_cfg[ctx] = random_cfg(1'b1, frame[1]);
      fill_frame(width, height, rand_range(300, 3000), rand_range(0, 200));
      plant_defects(width, height);

      // A four-exposure frame ends on a lost exposure 3 pixel, whose status and replacement stay
      // in lane 3 while the next frame has three exposures.
      flag[3][height-1][width-1] = 1'b1;
      queue_frame(width, height, ctx, frame[1]);
    end
    wait_idle(200000);
    check_counts("mode switches");

    // Back-to-back frames in both contexts with gaps and stalls
    for (int frame = 0; frame < 4; frame++) begin
      bit ctx;
      ctx = frame[0];
      width = 16 * rand_range(4, 8);
      height = 2 * rand_range(8, 20);
      regs_all_frame[ctx] = frame_settings(12'(width), 12'(height), cfa_e'(rand_range(0, 3)),
                                           1'($urandom));
      regs_fe_cfg[ctx] = random_cfg(1'($urandom), 1'($urandom));
      fill_frame(width, height, rand_range(100, 3800), rand_range(0, 300));
      plant_defects(width, height);
      run_frame($sformatf("random frame %0d", frame), width, height, ctx, frame[1]);
    end

    // RGB-IR FRAMES
    // Every 4x4 phase on a 64 x 18 frame, so that the last row lies on the other tile-row parity
    // than the first. Hot, cold and flagged R and B sites sit on all four edges, DPC and shading
    // are on, and bank 1 holds its own random value in every entry, so each channel has its own
    // grid. Phases 8 to 15 carry four exposures.
    for (int phase = 0; phase < 16; phase++) begin
      bit ctx;
      int planted;
      ctx = phase[0];
      width = 64;
      height = 18;
      regs_all_frame[ctx] = frame_settings(12'(width), 12'(height), cfa_e'(phase % 4),
                                           1'(phase / 8), PATTERN_RGBIR_4, 4'(phase));
      regs_fe_cfg[ctx] = random_cfg(1'b1, 1'b1);
      regs_fe_cfg[ctx].lsc_cell_log2_x = 3'(1 + phase % 3);
      regs_fe_cfg[ctx].lsc_cell_log2_y = 3'(1 + (phase / 4) % 2);
      fill_frame(width, height, 1200, 60);
      plant_rb_defects(regs_all_frame[ctx], planted);
      run_frame($sformatf("4x4 phase %0d", phase), width, height, ctx, 1);
      foreach (planted_sites[index]) begin
        if (!model_replaced[planted_sites[index][0]][planted_sites[index][1]][planted_sites[index][2]])
        begin
          $error("tb_fe: 4x4 phase %0d: planted defect at exposure %0d (%0d, %0d) not replaced",
                 phase, planted_sites[index][0], planted_sites[index][2], planted_sites[index][1]);
          errors++;
        end
      end
    end

    // 2x2 frames with IR at ten times G and DPC on. The taps at distance two hold the centre's
    // channel, so no pixel is replaced.
    for (int phase = 0; phase < 8; phase += 3) begin
      bit ctx;
      longint replaced_before;
      longint counted_before;
      ctx = phase[0];
      regs_all_frame[ctx] = frame_settings(12'd64, 12'd16, cfa_e'(phase % 4), 1'(phase / 4),
                                           PATTERN_RGBIR_2, 4'(phase));
      regs_fe_cfg[ctx] = random_cfg(1'b1, 1'b1);
      regs_fe_cfg[ctx].dpc_threshold = 12'd40;
      fill_channels(regs_all_frame[ctx], '{600, 250, 2500, 900});
      replaced_before = expect_replaced;
      counted_before  = count_replaced;
      run_frame($sformatf("2x2 phase %0d, IR at ten times G", phase), 64, 16, ctx, 1);
      if (expect_replaced != replaced_before || count_replaced != counted_before) begin
        $error("tb_fe: 2x2 phase %0d: %0d pixels replaced in a frame without defects", phase,
               count_replaced - counted_before);
        errors++;
      end
    end

    // Back-to-back frames of all three patterns, so that beats of two patterns share the pipeline
    for (int frame = 0; frame < 6; frame++) begin
      bit ctx;
      pattern_e pattern;
      int planted;
      ctx = frame[0];
      pattern = pattern_e'(frame % 3);
      regs_all_frame[ctx] = frame_settings(12'd64, 12'd18, cfa_e'(frame % 4), 1'(frame / 3),
                                           pattern, 4'(5 * frame + 3));
      regs_fe_cfg[ctx] = random_cfg(1'b1, 1'b1);
      fill_frame(64, 18, rand_range(300, 3000), rand_range(0, 200));
      if (pattern == PATTERN_RGBIR_4) plant_rb_defects(regs_all_frame[ctx], planted);
      else plant_defects(64, 18);
      queue_frame(64, 18, ctx, 1);
    end
    wait_idle(200000);
    check_counts("mixed patterns");

    // Random RGB-IR frames, with the gaps and stalls of the run
    for (int frame = 0; frame < 3; frame++) begin
      bit ctx;
      int planted;
      ctx = frame[0];
      width = 16 * rand_range(4, 8);
      height = 2 * rand_range(8, 20);
      regs_all_frame[ctx] = frame_settings(12'(width), 12'(height), cfa_e'(rand_range(0, 3)),
                                           1'($urandom), pattern_e'(rand_range(1, 2)),
                                           4'(rand_range(0, 15)));
      regs_fe_cfg[ctx] = random_cfg(1'b1, 1'($urandom));
      fill_frame(width, height, rand_range(100, 3800), rand_range(0, 300));
      plant_rb_defects(regs_all_frame[ctx], planted);
      run_frame($sformatf("random RGB-IR frame %0d", frame), width, height, ctx, frame[1]);
    end

    // Scrubber: a single flip in bank 0 is repaired and counted once. Even-RAM
    // word 40 is node (6, 4) of pair 0, so codeword A is entry 74.
    inject_table(40, 14);
    fill_frame(64, 16, 700, 20);
    regs_all_frame[0] = frame_settings(12'd64, 12'd16, CFA_RGGB, 1'b0);
    regs_fe_cfg[0] = random_cfg(1'b0, 1'b0);
    scrub_frame("scrub single flip", 1'b0);
    if (count_table_corrected != 1) begin
      $error("tb_fe: scrubber corrected %0d words, expected 1", count_table_corrected);
      errors++;
    end
    table_check(1'b0, 74);
    table_check(1'b0, 74 + 289);

    // Repeated sweeps with no frame start. Each flip is repaired before the
    // next lands in the same codeword, so the word never turns uncorrectable.
    faults.delete();
    for (int round = 0; round < 6; round++) begin
      int bit_index;
      bit_index = (round < 3) ? 2 * round + 6 : 2 * round + 1;
      inject_table(40, bit_index);
      wait_repair($sformatf("repair %0d without frame start", round), round + 2);

      // From one repair to the next is one read per even-RAM address and one write-back.
      if (round > 0 && repair_cycles != LSC_EVEN_WORDS + 1) begin
        $error("tb_fe: sweep with one write-back took %0d cycles", repair_cycles);
        errors++;
      end
    end
    if (faults.size() != 0) begin
      $error("tb_fe: repeated repairs raised %0d faults", faults.size());
      errors++;
    end
    table_check(1'b0, 74);
    table_check(1'b0, 74 + 289);

    // Uncorrectable words. Word 308 is node (2, 0) of pair 0 in bank 1, which
    // is not in use; two check bits of codeword A fail, so entry 2 is named.
    // Codeword B takes one flip, which is written back once although every
    // later sweep finds codeword A again.
    faults.delete();
    inject_table(308, 2);
    inject_table(308, 4);
    inject_table(308, 5);
    scrub_frame("scrub unused bank", 1'b0);
    repeat (SWEEP_CYCLES) @(posedge clk);
    check_fault(CAUSE_TABLE_UNUSED_BANK, 2, "unused bank");
    if (faults.size() < 2) begin
      $error("tb_fe: unused bank: %0d fault pulses over two sweeps, expected one per sweep",
             faults.size());
      errors++;
    end
    if (count_table_corrected != 8) begin
      $error("tb_fe: unused bank: scrubber corrected %0d words, expected 8", count_table_corrected);
      errors++;
    end
    table_write(1'b1, 2, lsc_table[1][2]);
    table_check(1'b1, 2 + 289);

    // Table words are never split over macros, so flips of two macros cannot meet in a codeword.
    if (TABLE_MACRO_W < POOL_WORD_W || ODD_MACRO_W < POOL_WORD_W) begin
      $error("tb_fe: table word of %0d bits split over macros of %0d and %0d bits", POOL_WORD_W,
             TABLE_MACRO_W, ODD_MACRO_W);
      errors++;
    end

    // An adjacent double flip puts one flip into each codeword of the word, and the scrubber
    // repairs both in one write-back.
    faults.delete();
    inject_table(40, 20);
    inject_table(40, 21);
    wait_repair("adjacent double flip", 9);
    if (faults.size() != 0) begin
      $error("tb_fe: adjacent double flip raised %0d faults", faults.size());
      errors++;
    end
    table_check(1'b0, 74);
    table_check(1'b0, 74 + 289);

    // Word 22 is node (5, 2) of pair 0 in bank 0, in use; codeword B is entry 328.
    faults.delete();
    regs_fe_cfg[1] = random_cfg(1'b1, 1'b0);
    inject_table(22, 7);
    inject_table(22, 9);
    scrub_frame("scrub bank in use", 1'b1);
    check_fault(CAUSE_TABLE_FATAL, 328, "bank in use");
    table_write(1'b0, 328, lsc_table[0][328]);
    table_check(1'b0, 39);
    faults.delete();

    // The fetch reports a bad word of the frame's own bank on every row that
    // reads it. Word 18 is node (1, 2) of pair 0, entry 35, read by rows 4, 6, 8
    // and 10, and by the scrubber on every sweep.
    inject_table(18, 0);
    inject_table(18, 4);
    regs_fe_cfg[0] = random_cfg(1'b0, 1'b1);
    regs_fe_cfg[0].lsc_cell_log2_y = 3'd2;
    fill_frame(64, 16, 300, 0);
    run_frame("fetch bad word", 64, 16, 1'b0, 1'b0);
    check_fault(CAUSE_TABLE_FATAL, 35, "fetch");
    if (faults.size() < 4) begin
      $error("tb_fe: fetch raised %0d faults, expected one per row that reads the word",
             faults.size());
      errors++;
    end
    table_write(1'b0, 35, lsc_table[0][35]);
    faults.delete();

    // The same for a word of the odd-row RAM. Odd word 0 is node (0, 1) of pair 0,
    // entry 17, read by rows 0 to 7 with four-row cells.
    inject_odd_table(0, 0);
    inject_odd_table(0, 4);
    run_frame("fetch bad odd word", 64, 16, 1'b0, 1'b0);
    check_fault(CAUSE_TABLE_FATAL, 17, "fetch odd");
    table_write(1'b0, 17, lsc_table[0][17]);
    table_check(1'b0, 17);
    faults.delete();

    // Table reads of the bank in use and writes of the other bank while rows
    // fetch, so register accesses wait for the fetch to free the RAMs.
    fill_frame(64, 16, 900, 50);
    begin
      bit frame_done;
      int accesses;
      frame_done = 1'b0;
      accesses = 0;
      fork
        begin
          run_frame("table access during fetch", 64, 16, 1'b0, 1'b0);
          frame_done = 1'b1;
        end
        while (!frame_done) begin
          int index;
          index = rand_range(0, LSC_ENTRIES - 1);
          table_check(1'b0, index);
          table_write(1'b1, index, rand_range(256, 4095));
          table_check(1'b1, index);
          accesses++;
        end
      join
      $display("tb_fe: %0d table accesses during a frame", accesses);
    end

    // CAMERA 1 BANKS
    // Whole tables in physical banks 2 and 3, every bank read back, then each bank shades a frame.
    for (int bank = 2; bank < TABLE_BANKS; bank++) begin
      for (int index = 0; index < LSC_ENTRIES; index++) table_write(bank, index, rand_range(256, 4095));
    end
    for (int index = 0; index < LSC_ENTRIES; index += 7) begin
      for (int bank = 0; bank < TABLE_BANKS; bank++) table_check(bank, index);
    end
    for (int bank = 0; bank < TABLE_BANKS; bank++) table_check(bank, LSC_ENTRIES - 1);
    for (int bank = 0; bank < TABLE_BANKS; bank++) begin
      bit ctx;
      ctx = bank[0];
      regs_all_frame[ctx] = frame_settings(12'd64, 12'd34, cfa_e'(bank), 1'b0);
      regs_fe_cfg[ctx] = random_cfg(1'b0, 1'b1);
      regs_fe_cfg[ctx].lsc_cell_log2_x = 3'd2;
      regs_fe_cfg[ctx].lsc_cell_log2_y = 3'd1;
      fill_frame(64, 34, 1800, 300);
      run_frame($sformatf("lsc physical bank %0d", bank), 64, 34, ctx, bank);
    end

    // Scrubber in camera 1's banks, with bank 2 in use and bank 3 unused. Word 612 + 40 is node
    // (6, 4) of pair 0 in bank 2 (entry 74), word 612 + 22 is node (5, 2) of pair 0 in bank 2
    // (codeword B, entry 328), and word 1071 + 22 is node (5, 2) of pair 1 in bank 3 (codeword
    // A, entry 617).
    ctrl_lsc_bank_in_use = 4'b0101;
    faults.delete();
    count_table_corrected = 0;
    inject_table(652, 14);
    inject_table(634, 7);
    inject_table(634, 9);
    inject_table(1093, 2);
    inject_table(1093, 4);
    repeat (SWEEP_CYCLES) @(posedge clk);
    if (count_table_corrected != 1) begin
      $error("tb_fe: camera 1 sweep corrected %0d words, expected 1", count_table_corrected);
      errors++;
    end
    check_camera_faults("camera 1 scrub", 328, 617);
    table_check(2, 74);
    table_write(2, 328, lsc_table[2][328]);
    table_write(3, 617, lsc_table[3][617]);
    table_check(2, 39);
    table_check(3, 617 + 289);
    faults.delete();
    repeat (SWEEP_CYCLES) @(posedge clk);
    if (faults.size() != 0) begin
      $error("tb_fe: %0d faults after the camera 1 words were rewritten", faults.size());
      errors++;
    end

    // The fetch of bank 3 names camera 1. Even word 918 + 18 is node (1, 2) of pair 0 in bank 3.
    ctrl_lsc_bank_in_use = 4'b1001;
    inject_table(936, 0);
    inject_table(936, 4);
    regs_all_frame[0] = frame_settings(12'd64, 12'd16, CFA_RGGB, 1'b0);
    regs_fe_cfg[0] = random_cfg(1'b0, 1'b1);
    regs_fe_cfg[0].lsc_cell_log2_y = 3'd2;
    fill_frame(64, 16, 300, 0);
    run_frame("fetch bad word of bank 3", 64, 16, 1'b0, 3);
    check_fault(CAUSE_TABLE_FATAL, 35, "fetch bank 3", 1'b1);
    if (faults.size() < 4) begin
      $error("tb_fe: fetch of bank 3 raised %0d faults, expected one per row that reads the word",
             faults.size());
      errors++;
    end
    table_write(3, 35, lsc_table[3][35]);
    table_check(3, 35);
    faults.delete();
    ctrl_lsc_bank_in_use = 4'b0001;

    // SCRUB RACE
    // Even word 40 holds entries 74 (A) and 363 (B) of bank 0. One codeword takes a flip just
    // before the scrubber reads the word, and a write of entry 74 lands at a different distance
    // from that read in each round. A write 1 to 4 cycles after the read cancels the write-back,
    // an earlier one is read by the scrubber, and a later one follows the repair. With the flip in
    // codeword B the write must keep B corrected, whether the scrubber has repaired it yet or not.
    scrub_race("scrub race", 0);
    scrub_race("scrub race, flip in the other codeword", 7);
    if (faults.size() != 0) begin
      $error("tb_fe: scrub race raised %0d faults", faults.size());
      errors++;
    end

    // An uncorrectable codeword beside a written entry is kept as read, so its fault stays. Even
    // word 41 holds entries 75 (A) and 364 (B) of bank 0.
    begin
      logic [35:0] flips;
      logic [35:0] want;
      wait_scrub_read(100);
      inject_table(41, 3);
      inject_table(41, 5);
      flips = 36'b101000;
      table_write(1'b0, 75, 'h2a5);
      want = table_word(lsc_table[0][75], lsc_table[0][364]) ^ flips;
      if (stored_even_word(41) !== want) begin
        $error("tb_fe: write beside an uncorrectable codeword stored %09x, expected %09x",
               stored_even_word(41), want);
        errors++;
      end
      repeat (SWEEP_CYCLES) @(posedge clk);
      check_fault(CAUSE_TABLE_FATAL, 364, "uncorrectable neighbour");
      table_write(1'b0, 364, lsc_table[0][364]);
      table_check(1'b0, 75);
      table_check(1'b0, 364);
      faults.delete();
    end

    // Single and adjacent double flips in many words, adjacent ones among them, and both RAMs at
    // the same address, are all repaired within one sweep.
    begin
      int even_words[$] = '{0, 1, 2, 3, 4, 5, 6, 200, 201, 611, 612, 900, 1087, 1088, 1223};
      int odd_words[$] = '{0, 2, 3, 4, 500, 901, 1087};
      longint corrected_before;
      int limit;
      corrected_before = count_table_corrected;
      wait_scrub_read(600);
      foreach (even_words[index]) begin
        inject_table(even_words[index], (index * 5) % 35);
        if (index % 3 == 0) inject_table(even_words[index], (index * 5) % 35 + 1);
      end
      foreach (odd_words[index]) inject_odd_table(odd_words[index], (index * 7) % 36);
      limit = LSC_EVEN_WORDS + even_words.size() + odd_words.size() + 8;
      repeat (limit) @(posedge clk);
      if (count_table_corrected - corrected_before != even_words.size() + odd_words.size()) begin
        $error("tb_fe: %0d words repaired within %0d cycles, expected %0d",
               count_table_corrected - corrected_before, limit,
               even_words.size() + odd_words.size());
        errors++;
      end
      repeat (SWEEP_CYCLES) @(posedge clk);
      if (count_table_corrected - corrected_before != even_words.size() + odd_words.size()) begin
        $error("tb_fe: repaired words corrected again in the next sweep");
        errors++;
      end
      if (faults.size() != 0) begin
        $error("tb_fe: many flips raised %0d faults", faults.size());
        errors++;
      end
      $display("tb_fe: many flips: %0d words repaired within one sweep",
               count_table_corrected - corrected_before);
    end

    // Uncorrectable words at address 100 of both RAMs: node (15, 10), entry 185, and node (15, 11),
    // entry 202, both in bank 0. Each raises its own fault in every sweep.
    inject_table(100, 0);
    inject_table(100, 2);
    inject_odd_table(100, 0);
    inject_odd_table(100, 2);
    repeat (SWEEP_CYCLES) @(posedge clk);
    begin
      int even_pulses;
      int odd_pulses;
      even_pulses = 0;
      odd_pulses  = 0;
      foreach (faults[index]) begin
        if (faults[index].cause == CAUSE_TABLE_FATAL && faults[index].line == 185) even_pulses++;
        else if (faults[index].cause == CAUSE_TABLE_FATAL && faults[index].line == 202) odd_pulses++;
        else begin
          $error("tb_fe: both RAMs bad: fault cause %s line %0d", faults[index].cause.name(),
                 faults[index].line);
          errors++;
        end
      end
      if (even_pulses < 2 || odd_pulses < 2 || even_pulses != odd_pulses) begin
        $error("tb_fe: both RAMs bad: %0d and %0d fault pulses over two sweeps", even_pulses,
               odd_pulses);
        errors++;
      end
    end
    table_write(1'b0, 185, lsc_table[0][185]);
    table_write(1'b0, 202, lsc_table[0][202]);
    faults.delete();

    // A tall frame keeps the fetch busy through whole sweeps.
    regs_all_frame[0] = frame_settings(12'd64, 12'd96, CFA_RGGB, 1'b0);
    regs_fe_cfg[0] = random_cfg(1'b0, 1'b1);
    fill_frame(64, 96, 1000, 200);
    run_frame("sweep under fetch load", 64, 96, 1'b0, 1'b0);
    repeat (SWEEP_CYCLES) @(posedge clk);
    $display(
        "tb_fe: %0d sweeps checked, idle %0d to %0d cycles, the busiest %0d cycles with %0d fetch cycles",
        sweeps_checked, sweep_idle_min, sweep_idle_max, sweep_loaded_cycles, sweep_loaded_fetch);
    if (sweep_idle_min != LSC_EVEN_WORDS || sweep_idle_max != LSC_EVEN_WORDS) begin
      $error("tb_fe: idle sweeps took %0d to %0d cycles, expected %0d", sweep_idle_min,
             sweep_idle_max, LSC_EVEN_WORDS);
      errors++;
    end
    if (sweep_loaded_fetch == 0) begin
      $error("tb_fe: no sweep was checked under fetch load");
      errors++;
    end

    // Abort in mid-frame, then a clean frame
    fill_frame(64, 16, 1500, 100);
    regs_all_frame[0].width  = 12'd64;
    regs_all_frame[0].height = 12'd16;
    build_expected(regs_fe_cfg[0], regs_all_frame[0], 0, '0);
    fork
      send_frame(64, 16, 1'b0, 1'b0);
      begin
        repeat (300) @(posedge clk);
        ctrl_all_abort <= 1'b1;
        @(posedge clk);
        ctrl_all_abort <= 1'b0;
        @(posedge clk);
        if (!fe_ctrl_idle) begin
          $error("tb_fe: not idle after abort");
          errors++;
        end
      end
    join_any
    disable fork;
    send_queue.delete();
    expected.delete();
    repeat (20) @(posedge clk);
    count_replaced = 0;
    expect_replaced = 0;
    count_uncorrectable = 0;
    expect_uncorrectable = 0;
    count_corrected = 0;
    expect_corrected = 0;
    plant_defects(64, 16);
    run_frame("after abort", 64, 16, 1'b0, 1'b0);

    if (errors == 0) begin
      $display("tb_fe: PASS, %0d beats", checked_beats);
    end else begin
      $display("tb_fe: FAIL, %0d errors", errors);
    end
    if (errors != 0) $fatal(1, "tb_fe: FAILED");
    $finish;
  end

  // Register writes of entry 74 at 20 distances from the scrub read of its word, which has a
  // flip at word bit flip_bit.
  task automatic scrub_race(string name, int flip_bit);
    bit offset_seen[int];
    race_address = 40;
    for (int delay = 0; delay < 20; delay++) begin
      longint corrected_before;
      int cancels_before;
      int value;
      int offset;
      bit in_window;
      value = 'h200 + 41 * delay;
      wait_scrub_read(28);
      inject_table(40, flip_bit);
      race_read_cycle = -1;
      corrected_before = count_table_corrected;
      cancels_before = cancel_count;
      repeat (delay) @(posedge clk);
      table_write(1'b0, 74, value);
      repeat (12) @(posedge clk);
      offset = int'(race_write_cycle - race_read_cycle);
      in_window = offset >= 1 && offset <= HOLD_CYCLES;
      offset_seen[offset] = 1'b1;
      if (stored_even_word(40) !== table_word(lsc_table[0][74], lsc_table[0][363])) begin
        $error("tb_fe: %s at offset %0d: stored word %09x, expected %09x", name, offset,
               stored_even_word(40), table_word(lsc_table[0][74], lsc_table[0][363]));
        errors++;
      end
      if (count_table_corrected - corrected_before != ((offset > HOLD_CYCLES) ? 1 : 0)) begin
        $error("tb_fe: %s at offset %0d: %0d repairs", name, offset,
               count_table_corrected - corrected_before);
        errors++;
      end
      if (cancel_count - cancels_before != (in_window ? 1 : 0)) begin
        $error("tb_fe: %s at offset %0d: %0d cancelled write-backs", name, offset,
               cancel_count - cancels_before);
        errors++;
      end
      table_check(1'b0, 74);
      table_check(1'b0, 363);
    end
    // A register write comes 3 cycles after its own read, and neither shares a RAM cycle with a
    // scrub read, so offsets 0 and 3 cannot occur.
    for (int offset = -2; offset <= HOLD_CYCLES + 3; offset++) begin
      if (offset != 0 && offset != 3 && !offset_seen.exists(offset)) begin
        $error("tb_fe: %s never wrote at offset %0d from the scrub read", name, offset);
        errors++;
      end
    end
    begin
      string offsets;
      offsets = "";
      foreach (offset_seen[offset]) offsets = {offsets, $sformatf(" %0d", offset)};
      $display("tb_fe: %s: writes at offsets%s, %0d cancelled write-backs", name, offsets,
               cancel_count);
    end
    race_address = -1;
  endtask

  // A frame for the fetch to share the RAMs with, then one whole sweep.
  task automatic scrub_frame(string name, bit ctx);
    run_frame(name, 64, 16, ctx, 1'b0);
    repeat (SWEEP_CYCLES) @(posedge clk);
  endtask

  // Waits until the scrubber has written back `total` words since reset.
  int repair_cycles;

  task automatic wait_repair(string name, longint total);
    repair_cycles = 0;
    while (count_table_corrected < total && repair_cycles < SWEEP_CYCLES) begin
      @(posedge clk);
      repair_cycles++;
    end
    if (count_table_corrected != total) begin
      $error("tb_fe: %s: scrubber corrected %0d words after %0d cycles, expected %0d", name,
             count_table_corrected, repair_cycles, total);
      errors++;
    end else begin
      $display("tb_fe: %s: repaired after %0d cycles", name, repair_cycles);
    end
  endtask

  task automatic check_fault(cause_e cause, int entry, string name, bit camera = 1'b0);
    bit found;
    found = 1'b0;
    foreach (faults[index]) begin
      if (faults[index].cause == cause && int'(faults[index].line) == entry) found = 1'b1;
      else if (faults[index].cause != cause) begin
        $error("tb_fe: %s: fault cause %s line %0d", name, faults[index].cause.name(),
               faults[index].line);
        errors++;
      end
      if (faults[index].camera != camera) begin
        $error("tb_fe: %s: fault of camera %0d, expected %0d", name, faults[index].camera, camera);
        errors++;
      end
    end
    if (!found) begin
      $error("tb_fe: %s: no %s fault for entry %0d (%0d faults)", name, cause.name(), entry,
             faults.size());
      errors++;
    end
    $display("tb_fe: %s: %0d fault pulses", name, faults.size());
  endtask

  // Exactly the two planted camera 1 words fault, each with its bank's cause, on every sweep.
  task automatic check_camera_faults(string name, int used_entry, int unused_entry);
    bit found_used;
    bit found_unused;
    found_used = 1'b0;
    found_unused = 1'b0;
    foreach (faults[index]) begin
      if (faults[index].cause == CAUSE_TABLE_FATAL && int'(faults[index].line) == used_entry &&
          faults[index].camera) begin
        found_used = 1'b1;
      end else if (faults[index].cause == CAUSE_TABLE_UNUSED_BANK &&
                   int'(faults[index].line) == unused_entry && faults[index].camera) begin
        found_unused = 1'b1;
      end else begin
        $error("tb_fe: %s: fault cause %s line %0d camera %0d", name, faults[index].cause.name(),
               faults[index].line, faults[index].camera);
        errors++;
      end
    end
    if (!found_used || !found_unused) begin
      $error("tb_fe: %s: fault in the used bank %0d, in the unused bank %0d", name, found_used,
             found_unused);
      errors++;
    end
    $display("tb_fe: %s: %0d fault pulses", name, faults.size());
  endtask

  initial begin
    #20000000;
    $fatal(1, "tb_fe: timeout");
  end

endmodule
