// Output writer against the reference and a randomized AXI slave.
module tb_out;

  timeunit 1ns; timeprecision 1ps;

  import da_pkg::*;
  import tb_out_ref::*;

  // SETTINGS FROM PLUSARGS
  int unsigned     seed = 1;
  int unsigned     gap_percent = 0;  // input cycles left idle
  bit              throughput = 0;  // one wide strip at full rate instead of the scenarios
  bit              throughput_ir = 0;  // the strip writes an IR plane
  int unsigned     b_delay_limit = 40;

  // CLOCK AND RESET
  logic            clk = 1'b0;
  logic            rst_n;
  logic            ctrl_all_abort = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  // An edge on rst_n before the first clock resets every flop.
  initial #0.5 rst_n = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  // DEVICE UNDER TEST
  frame_cfg_t     [  1:0] regs_all_frame;
  out_cfg_t       [  1:0] regs_out_cfg;
  logic                   tone_out_valid = 1'b0;
  disp_beat_t             tone_out_beat;
  logic                   out_tone_ready;
  logic                   out_ctrl_idle;

  logic           [  3:0] m_out_awid;
  logic           [ 39:0] m_out_awaddr;
  logic           [  7:0] m_out_awlen;
  logic           [  2:0] m_out_awsize;
  logic           [  1:0] m_out_awburst;
  logic                   m_out_awlock;
  logic           [  3:0] m_out_awcache;
  logic           [  2:0] m_out_awprot;
  logic           [  3:0] m_out_awqos;
  logic                   m_out_awvalid;
  logic                   m_out_awready = 1'b0;
  logic           [127:0] m_out_wdata;
  logic           [ 15:0] m_out_wstrb;
  logic                   m_out_wlast;
  logic                   m_out_wvalid;
  logic                   m_out_wready = 1'b0;
  logic           [  3:0] m_out_bid = '0;
  logic           [  1:0] m_out_bresp = '0;
  logic                   m_out_bvalid = 1'b0;
  logic                   m_out_bready;

  logic                   out_ctrl_sof_passed;
  logic                   out_ctrl_frame_done;
  plane_crc_t             out_ctrl_crc;
  fault_t                 out_ctrl_fault;
  event_count_t           out_regs_chroma_corrected;
  event_count_t           out_regs_chroma_uncorrectable;
  buffer_events_t         out_regs_buffer;

  da_out u_out (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .ctrl_all_abort               (ctrl_all_abort),
      .out_ctrl_idle                (out_ctrl_idle),
      .regs_all_frame               (regs_all_frame),
      .regs_out_cfg                 (regs_out_cfg),
      .tone_out_valid               (tone_out_valid),
      .tone_out_beat                (tone_out_beat),
      .out_tone_ready               (out_tone_ready),
      .m_out_awid                   (m_out_awid),
      .m_out_awaddr                 (m_out_awaddr),
      .m_out_awlen                  (m_out_awlen),
      .m_out_awsize                 (m_out_awsize),
      .m_out_awburst                (m_out_awburst),
      .m_out_awlock                 (m_out_awlock),
      .m_out_awcache                (m_out_awcache),
      .m_out_awprot                 (m_out_awprot),
      .m_out_awqos                  (m_out_awqos),
      .m_out_awvalid                (m_out_awvalid),
      .m_out_awready                (m_out_awready),
      .m_out_wdata                  (m_out_wdata),
      .m_out_wstrb                  (m_out_wstrb),
      .m_out_wlast                  (m_out_wlast),
      .m_out_wvalid                 (m_out_wvalid),
      .m_out_wready                 (m_out_wready),
      .m_out_bid                    (m_out_bid),
      .m_out_bresp                  (m_out_bresp),
      .m_out_bvalid                 (m_out_bvalid),
      .m_out_bready                 (m_out_bready),
      .out_ctrl_sof_passed          (out_ctrl_sof_passed),
      .out_ctrl_frame_done          (out_ctrl_frame_done),
      .out_ctrl_crc                 (out_ctrl_crc),
      .out_ctrl_fault               (out_ctrl_fault),
      .out_regs_chroma_corrected    (out_regs_chroma_corrected),
      .out_regs_chroma_uncorrectable(out_regs_chroma_uncorrectable),
      .out_regs_buffer              (out_regs_buffer)
  );

  int unsigned errors = 0;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $display("tb_out: ERROR at cycle %0d: %s", cycle, message);
  endfunction

  // Every IR plane of the tests lies within 1 MB of its base, away from the other planes.
  function automatic bit is_ir_addr(input addr_t addr);
    foreach (regs_out_cfg[ctx]) begin
      if (addr >= addr_t'(regs_out_cfg[ctx].ir_base) &&
          addr < addr_t'(regs_out_cfg[ctx].ir_base) + 64'h10_0000) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // AXI SLAVE
  typedef struct {
    addr_t addr;
    int unsigned beats;
  } aw_entry_t;

  typedef struct {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } w_entry_t;

  typedef struct {
    longint unsigned due;
    logic [1:0]      resp;
  } b_entry_t;

  int unsigned aw_ready_percent = 100;
  int unsigned w_ready_percent = 100;
  int unsigned b_delay_min = 0;
  int unsigned b_delay_max = 0;
  bit aw_waits_for_w = 0;  // awready only once the burst's first W beat was presented
  bit aw_hold = 0;  // awready held low
  int hold_aw_row = -1;  // send_frame holds awready low from this row on
  int unsigned error_burst[int unsigned];  // burst number to response code
  int unsigned error_ir_burst[int unsigned];  // IR burst number to response code

  aw_entry_t aw_queue[$];
  w_entry_t w_queue[$];
  b_entry_t b_queue[$];
  byte unsigned memory[addr_t];
  int unsigned bursts_accepted = 0;
  int unsigned bursts_written = 0;
  int unsigned ir_bursts_accepted = 0;
  int unsigned ir_bursts_written = 0;
  int unsigned w_bursts_seen = 0;
  bit w_mid_burst = 0;
  int unsigned zero_strobe_beats = 0;
  addr_t error_addr[$];
  bit watch_zero_strobes = 0;
  addr_t zero_strobe_addr[$];  // beats with zero strobes while watched

  always @(negedge clk) begin
    bit aw_allowed;
    aw_allowed = !aw_hold && ($urandom_range(99) < aw_ready_percent);
    if (aw_waits_for_w) aw_allowed = aw_allowed && (w_bursts_seen > bursts_accepted);
    m_out_awready <= rst_n && aw_allowed;
    m_out_wready  <= rst_n && ($urandom_range(99) < w_ready_percent);
    if (b_queue.size() != 0 && b_queue[0].due <= cycle) begin
      m_out_bvalid <= 1'b1;
      m_out_bresp  <= b_queue[0].resp;
    end else begin
      m_out_bvalid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_out_wvalid && !w_mid_burst) w_bursts_seen++;
      if (m_out_wvalid) w_mid_burst = !(m_out_wready && m_out_wlast);

      if (m_out_awvalid && m_out_awready) begin
        aw_queue.push_back('{addr: addr_t'(m_out_awaddr), beats: int'(m_out_awlen) + 1});
        bursts_accepted++;
        if (is_ir_addr(addr_t'(m_out_awaddr))) ir_bursts_accepted++;
      end
      if (m_out_wvalid && m_out_wready) begin
        w_queue.push_back('{data: m_out_wdata, strb: m_out_wstrb, last: m_out_wlast});
      end
      if (m_out_bvalid && m_out_bready) void'(b_queue.pop_front());

      // A burst is written once its address and all its beats are in.
      while (aw_queue.size() != 0 && w_queue.size() >= aw_queue[0].beats) begin
        aw_entry_t burst;
        b_entry_t  response;
        burst = aw_queue.pop_front();
        for (int unsigned beat = 0; beat < burst.beats; beat++) begin
          w_entry_t word;
          word = w_queue.pop_front();
          if (word.last != (beat == burst.beats - 1)) fail("wlast on the wrong beat");
          if (word.strb == '0) begin
            zero_strobe_beats++;
            if (watch_zero_strobes) zero_strobe_addr.push_back(burst.addr + 16 * beat);
          end
          for (int unsigned lane = 0; lane < 16; lane++) begin
            if (word.strb[lane]) memory[burst.addr+16*beat+lane] = word.data[8*lane+:8];
          end
        end
        response.due  = cycle + $urandom_range(b_delay_max, b_delay_min);
        response.resp = 2'b00;
        if (error_burst.exists(bursts_written)) begin
          response.resp = 2'(error_burst[bursts_written]);
          error_addr.push_back(burst.addr);
        end
        if (is_ir_addr(burst.addr)) begin
          if (error_ir_burst.exists(ir_bursts_written)) begin
            response.resp = 2'(error_ir_burst[ir_bursts_written]);
            error_addr.push_back(burst.addr);
          end
          ir_bursts_written++;
        end
        b_queue.push_back(response);
        bursts_written++;
      end
    end
  end

  // FRAME BOOKKEEPING
  frame_image  pending              [$];
  int unsigned frames_done = 0;
  int unsigned sof_passed = 0;
  int unsigned corrected = 0;
  int unsigned uncorrectable = 0;
  fault_t      faults               [$];
  int unsigned buffer_faults = 0;
  int unsigned buffer_corrected = 0;
  int unsigned input_stalls = 0;
  int unsigned aborted_frames = 0;
  int unsigned crc_checked = 0;
  int unsigned ir_frames_checked = 0;
  bit          stop_input = 0;

  function automatic void check_image(frame_image image, input bit partial);
    int unsigned missing;
    int unsigned wrong;
    missing = 0;
    wrong   = 0;
    foreach (image.bytes[addr]) begin
      if (!memory.exists(addr)) begin
        missing++;
      end else begin
        if (memory[addr] != image.bytes[addr]) begin
          wrong++;
          if (wrong <= 4) begin
            fail($sformatf(
                 "byte 0x%0h is 0x%02h, expected 0x%02h", addr, memory[addr], image.bytes[addr]));
          end
        end
        memory.delete(addr);
      end
    end
    if (!partial && missing != 0) fail($sformatf("%0d bytes of the frame never written", missing));
    if (wrong != 0) fail($sformatf("%0d bytes wrong", wrong));
  endfunction

  function automatic void check_crc(frame_image image);
    if (out_ctrl_crc.y != image.crc_y || out_ctrl_crc.uv != image.crc_uv ||
        out_ctrl_crc.ir != image.crc_ir) begin
      fail($sformatf(
           "plane CRCs %08h %08h %08h, expected %08h %08h %08h",
           out_ctrl_crc.y,
           out_ctrl_crc.uv,
           out_ctrl_crc.ir,
           image.crc_y,
           image.crc_uv,
           image.crc_ir
           ));
    end
    if (image.ir_plane) ir_frames_checked++;
    crc_checked++;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // A pulse in the first cycle of an abort is dropped by the sequencer.
      if (out_ctrl_frame_done && !ctrl_all_abort) begin
        frames_done++;
        if (pending.size() == 0) begin
          fail("frame done with no frame open");
        end else begin
          check_crc(pending[0]);
          check_image(pending.pop_front(), 1'b0);
        end
      end
      if (out_ctrl_sof_passed) sof_passed++;
      corrected += out_regs_chroma_corrected;
      uncorrectable += out_regs_chroma_uncorrectable;
      if (out_ctrl_fault.valid) faults.push_back(out_ctrl_fault);
      buffer_corrected += out_regs_buffer.corrected;
      if (out_regs_buffer.uncorrectable) buffer_faults++;
      if (tone_out_valid && !out_tone_ready) input_stalls++;
    end
  end

  // STIMULUS
  // The IR plane lies 8 MB above the UV plane unless given.
  function automatic out_cfg_t default_cfg(input addr_t y_base, input addr_t uv_base,
                                           input int unsigned y_stride,
                                           input int unsigned uv_stride,
                                           input addr_t ir_base = 0,
                                           input int unsigned ir_stride = 0);
    out_cfg_t cfg;
    cfg.coef[0] = {16'sd591, 16'sd5859, 16'sd1742};
    cfg.coef[1] = {16'sd4096, -16'sd3157, -16'sd939};
    cfg.coef[2] = {-16'sd376, -16'sd3720, 16'sd4096};
    cfg.offset = {10'd512, 10'd512, 10'd0};
    cfg.y_base = 40'(y_base);
    cfg.uv_base = 40'(uv_base);
    cfg.y_stride = 16'(y_stride);
    cfg.uv_stride = 16'(uv_stride);
    cfg.ir_base = 40'((ir_base != 0) ? ir_base : uv_base + 40'h80_0000);
    cfg.ir_stride = 16'((ir_stride != 0) ? ir_stride : uv_stride);
    cfg.ir_enable = 1'b1;
    return cfg;
  endfunction

  function automatic out_cfg_t random_cfg(input addr_t y_base, input addr_t uv_base,
                                          input int unsigned y_stride,
                                          input int unsigned uv_stride,
                                          input addr_t ir_base = 0,
                                          input int unsigned ir_stride = 0);
    out_cfg_t cfg;
    cfg = default_cfg(y_base, uv_base, y_stride, uv_stride, ir_base, ir_stride);
    for (int row = 0; row < 3; row++) begin
      for (int column = 0; column < 3; column++) begin
        if ($urandom_range(3) == 0) cfg.coef[row][column] = 16'($urandom);
        else cfg.coef[row][column] = 16'(int'($urandom_range(16384)) - 8192);
      end
      cfg.offset[row] = 10'($urandom);
    end
    return cfg;
  endfunction

  function automatic rgb_disp_t random_pixel();
    rgb_disp_t px;
    case ($urandom_range(
        7
    ))
      0: px = '{r: 12'd4095, g: 12'd4095, b: 12'd4095};
      1: px = '{r: 12'd0, g: 12'd0, b: 12'd0};
      default: px = rgb_disp_t'($urandom);
    endcase
    return px;
  endfunction

  function automatic int unsigned random_ir();
    case ($urandom_range(
        7
    ))
      0: return 1023;
      1: return 0;
      default: return $urandom_range(1023);
    endcase
  endfunction

  // Sends one frame. abort_at >= 0 starts an abort with that beat instead.
  // ir_rows gives the rows with IR samples (0 even, 1 odd, -1 none), and
  // ir_plane the stamp's flag; IR samples of a frame without it are dropped.
  task automatic send_frame(input logic ctx, input int unsigned width, input int unsigned height,
                            input lost_t lost, input int abort_at, input bit full_rate,
                            input int ir_rows = -1, input bit ir_plane = 1'b0);
    rgb_disp_t   pixels[][];
    int unsigned ir[][];
    frame_image  image;
    int unsigned index;
    pixels = new[height];
    for (int unsigned row = 0; row < height; row++) begin
      pixels[row] = new[width];
      for (int unsigned column = 0; column < width; column++) pixels[row][column] = random_pixel();
    end
    ir = new[height / 2];
    for (int unsigned ir_row = 0; ir_row < height / 2; ir_row++) begin
      ir[ir_row] = new[width / 2];
      foreach (ir[ir_row][column]) ir[ir_row][column] = random_ir();
    end
    image = build_image(regs_out_cfg[ctx], pixels, width, height, lost, ir,
                        ir_plane && ir_rows >= 0);

    // At most two frames are in flight.
    while (pending.size() >= 2) @(negedge clk);
    pending.push_back(image);
    index = 0;
    for (int unsigned row = 0; row < height; row++) begin
      for (int unsigned beat = 0; beat < width / 2; beat++) begin
        disp_beat_t data;
        if (index == 0 && abort_at >= 0) begin
          aw_hold = 1'b1;
          w_ready_percent = 0;
        end
        if (int'(row) == hold_aw_row && beat == 0) aw_hold = 1'b1;
        if (int'(index) == abort_at) begin
          tone_out_valid = 1'b0;
          abort_with_held_address(image);
          return;
        end
        if (stop_input) begin
          tone_out_valid = 1'b0;
          return;
        end
        while (!full_rate && $urandom_range(
            99
        ) < gap_percent) begin
          tone_out_valid = 1'b0;
          @(negedge clk);
        end
        data.mark.sof = (index == 0);
        data.mark.eol = (beat == width / 2 - 1);
        data.mark.eof = (row == height - 1) && data.mark.eol;
        data.stamp = stamp_t'($urandom);
        data.stamp.ctx = ctx;
        if (data.mark.sof) data.stamp.ir_plane = ir_plane;
        data.px[0] = pixels[row][2*beat];
        data.px[1] = pixels[row][2*beat+1];
        data.ir.valid = (ir_rows >= 0) && (int'(row % 2) == ir_rows);
        data.ir.value = data.ir.valid ? 10'(ir[row/2][beat]) : 10'($urandom);
        tone_out_valid = 1'b1;
        tone_out_beat = data;
        while (!out_tone_ready) @(negedge clk);
        @(negedge clk);
        index++;
      end
    end
    tone_out_valid = 1'b0;
  endtask

  // The signatures of the frame are queued when the abort comes, and its
  // last address is held, so no frame-done can take them first. The queue
  // must drop them for the next frame-done.
  task automatic abort_after_last_beat();
    frame_image  image;
    int unsigned waited;
    int unsigned done_before;
    done_before = frames_done;
    image = pending[$];
    waited = 0;
    while (u_out.crc_valid != 3'b111 && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    aw_hold = 1'b1;
    if (u_out.crc_valid != 3'b111) fail("signatures of the frame never queued");
    repeat (40) @(negedge clk);
    if (frames_done != done_before) fail("frame done with its last address held");
    ctrl_all_abort = 1'b1;
    repeat (12) @(negedge clk);
    aw_hold = 1'b0;
    waited  = 0;
    while ((!out_ctrl_idle || waited < 16) && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    if (!out_ctrl_idle) fail("not idle after the abort drained");
    if (u_out.crc_valid != 3'b000) fail("signatures left queued after the abort");
    ctrl_all_abort = 1'b0;
    @(negedge clk);
    aborted_frames++;
    void'(pending.pop_back());
    check_image(image, 1'b1);
  endtask

  // The abort lands while an address waits for awready, which stays low a
  // while into the abort. Both ready signals are low from the frame start,
  // so the held burst still has beats to send.
  task automatic abort_with_held_address(frame_image image);
    int unsigned waited;
    int unsigned issued_before;
    waited = 0;
    while (!m_out_awvalid && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    if (!m_out_awvalid) fail("no address came out before the abort");
    repeat (3) @(negedge clk);
    issued_before  = bursts_accepted + 1;
    ctrl_all_abort = 1'b1;
    repeat (12) @(negedge clk);
    if (!m_out_awvalid) fail("held address dropped during the abort");
    aw_hold = 1'b0;
    w_ready_percent = 75;
    waited = 0;
    while ((!out_ctrl_idle || waited < 16) && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    if (!out_ctrl_idle) fail("not idle after the abort drained");
    if (bursts_accepted != issued_before) begin
      fail($sformatf("%0d addresses after the abort began", bursts_accepted - issued_before));
    end
    if (b_queue.size() != 0 || aw_queue.size() != 0 || w_queue.size() != 0) begin
      fail("slave still holds work after the abort");
    end
    ctrl_all_abort = 1'b0;
    @(negedge clk);
    if (pending.size() != 0 && pending[$] == image) void'(pending.pop_back());
    check_image(image, 1'b1);
  endtask

  task automatic wait_done(input int unsigned frames);
    int unsigned waited;
    waited = 0;
    while ((frames_done < frames || !out_ctrl_idle) && waited < 200000) begin
      @(negedge clk);
      waited++;
    end
    if (frames_done < frames) fail($sformatf("only %0d of %0d frames done", frames_done, frames));
    if (!out_ctrl_idle) fail("not idle after the frames");
  endtask

  function automatic void random_slave(input int unsigned w_percent);
    aw_ready_percent = 60;
    w_ready_percent = w_percent;
    b_delay_max = b_delay_limit;
  endfunction

  // FLIPS IN THE CHROMA ROW BUFFER
  int ram_handle[2] = '{-1, -1};

  // Words 0 and up sit in the first row of tiles, split over its columns.
  function automatic void find_row_ram();
    for (int column = 0; column < 2; column++) begin
      string key;
      key = $sformatf("u_row_ram.gen_macros.gen_row[0].gen_column[%0d]", column);
      for (int handle = 0; handle < dv_ram_pkg::dv_ram_count(); handle++) begin
        string path;
        path = dv_ram_pkg::dv_ram_path(handle);
        for (int start = 0; start + key.len() <= path.len(); start++) begin
          if (path.substr(start, start + key.len() - 1) == key) ram_handle[column] = handle;
        end
      end
    end
  endfunction

  // Flips bit `bit_index` of row-buffer word `word`, which must sit in the first row of tiles.
  function automatic void flip(input int word, input int bit_index);
    int width;
    int column;
    width  = dv_ram_pkg::dv_ram_width(ram_handle[0]);
    column = bit_index / width;
    if (column > 1 || ram_handle[column] < 0 || word >= dv_ram_pkg::dv_ram_depth(
            ram_handle[column]
        )) begin
      fail("flip outside the first row of tiles of the row buffer");
    end else if (dv_ram_pkg::dv_ram_inject(
            dv_ram_pkg::dv_ram_path(ram_handle[column]), word, bit_index % width
        ) != 1) begin
      fail("flip not armed");
    end
  endfunction

  // FLIPS IN THE BURST BUFFERS
  // The flipper reaches into the writers' word FIFOs and flips stored bits of
  // the newest word, which is always unread.
  localparam int unsigned WORD_DEPTH = 32;
  localparam int unsigned STORED_W = 2 * secded_width(40);

  typedef logic [STORED_W-1:0] stored_t;

  int unsigned buffer_flips = 0;

  function automatic int unsigned buffer_count(input int unsigned plane);
    case (plane)
      0: return int'(u_out.u_y_writer.u_words.count);
      1: return int'(u_out.u_uv_writer.u_words.count);
      default: return int'(u_out.u_ir_writer.u_words.count);
    endcase
  endfunction

  function automatic int unsigned buffer_pushes(input int unsigned plane);
    case (plane)
      0: return int'(u_out.u_y_writer.u_words.write_ptr);
      1: return int'(u_out.u_uv_writer.u_words.write_ptr);
      default: return int'(u_out.u_ir_writer.u_words.write_ptr);
    endcase
  endfunction

  // Flips `bits` adjacent bits from `first` in the newest word of a plane's
  // buffer (0 Y, 1 UV, 2 IR), then waits for the next word so that flips never
  // share a word. The newest word is taken only behind another one, because
  // the FIFO checker holds a presented head stable.
  task automatic flip_buffer(input int unsigned plane, input int unsigned first,
                             input int unsigned bits);
    stored_t mask;
    int unsigned slot;
    int unsigned pushes;
    mask = '0;
    for (int unsigned offset = 0; offset < bits; offset++) mask[first+offset] = 1'b1;
    while (buffer_count(plane) < 2) @(negedge clk);
    pushes = buffer_pushes(plane);
    slot   = (pushes + WORD_DEPTH - 1) % WORD_DEPTH;
    case (plane)
      0: u_out.u_y_writer.u_words.slots[slot] <= u_out.u_y_writer.u_words.slots[slot] ^ mask;
      1: u_out.u_uv_writer.u_words.slots[slot] <= u_out.u_uv_writer.u_words.slots[slot] ^ mask;
      default:
      u_out.u_ir_writer.u_words.slots[slot] <= u_out.u_ir_writer.u_words.slots[slot] ^ mask;
    endcase
    buffer_flips++;
    while (buffer_pushes(plane) == pushes && !ctrl_all_abort) @(negedge clk);
  endtask

  // Planes lie in the order Y, UV, IR in memory.
  function automatic int unsigned plane_of(input out_cfg_t cfg, input addr_t addr);
    if (addr >= addr_t'(cfg.ir_base)) return 2;
    if (addr >= addr_t'(cfg.uv_base)) return 1;
    return 0;
  endfunction

  function automatic int unsigned plane_line(input out_cfg_t cfg, input addr_t addr);
    if (addr >= addr_t'(cfg.ir_base)) begin
      return 2 * int'((addr - addr_t'(cfg.ir_base)) / cfg.ir_stride) + 1;
    end
    if (addr >= addr_t'(cfg.uv_base)) begin
      return 2 * int'((addr - addr_t'(cfg.uv_base)) / cfg.uv_stride) + 1;
    end
    return int'((addr - addr_t'(cfg.y_base)) / cfg.y_stride);
  endfunction

  // The fault stands in for the sequencer, which starts the abort at the
  // next edge. The beats of the frame that were written must be right.
  task automatic abort_on_buffer_fault(input int unsigned faults_before);
    frame_image  image;
    int unsigned waited;
    waited = 0;
    while (buffer_faults == faults_before && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    if (buffer_faults == faults_before) begin
      fail("no burst-buffer fault for a flagged word");
      return;
    end
    stop_input = 1'b1;
    ctrl_all_abort = 1'b1;
    waited = 0;
    while ((!out_ctrl_idle || waited < 16) && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    if (!out_ctrl_idle) fail("not idle after the abort drained");
    ctrl_all_abort = 1'b0;
    @(negedge clk);
    stop_input = 1'b0;
    aborted_frames++;
    image = pending[$];
    pending.pop_back();
    check_image(image, 1'b1);
  endtask

  initial begin
    lost_t none;
    lost_t lost;
    out_cfg_t saved_cfg;
    int unsigned expected_faults;
    int unsigned frames;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("gap=%d", gap_percent));
    void'($value$plusargs("bdelay=%d", b_delay_limit));
    throughput = $test$plusargs("throughput");
    throughput_ir = $test$plusargs("ir");
    void'($urandom(seed));

    // CRC REFERENCE AGAINST THE KNOWN VECTOR
    if (crc_of_string("123456789") != 32'hCBF43926) begin
      fail($sformatf("reference CRC-32 of \"123456789\" is %08h", crc_of_string("123456789")));
    end

    regs_all_frame  = '0;
    regs_out_cfg[0] = default_cfg(40'h12_3456_7000, 40'h12_3460_0000, 128, 128);
    regs_out_cfg[1] = default_cfg(40'h00_0000_0000, 40'h00_0100_0000, 128, 128);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    frames = 0;

    if (throughput) begin
      // WIDE STRIP AT FULL RATE
      // IR samples on the odd rows, with the UV pairs, give the peak of all three planes.
      regs_out_cfg[0] = default_cfg(40'h40_0000_0000, 40'h40_1000_0000, 7680, 7680,
                                    40'h40_2000_0000, 3840);
      random_slave(75);
      send_frame(1'b0, 3840, 64, none, -1, 1'b1, throughput_ir ? 1 : -1, throughput_ir);
      frames++;
      wait_done(frames);
      if (input_stalls != 0) fail($sformatf("input stalled in %0d cycles", input_stalls));
    end else begin
      // DEFAULT MATRIX, SMALLEST FRAME, IDEAL SLAVE
      send_frame(1'b0, 64, 16, none, -1, 1'b0);
      frames++;
      wait_done(frames);

      // RANDOM MATRICES, ROWS ACROSS 4 KB, TWO FRAMES IN FLIGHT
      regs_out_cfg[0] = random_cfg(40'hA0_0000_0FC0, 40'hA0_0004_0F00, 496, 304);
      regs_out_cfg[1] = random_cfg(40'h01_2345_6FF0, 40'h01_2346_0FE0, 272, 1040);
      random_slave(75);
      send_frame(1'b0, 128, 16, none, -1, 1'b0);
      send_frame(1'b1, 64, 20, none, -1, 1'b0);
      send_frame(1'b0, 256, 16, none, -1, 1'b0);
      frames += 3;
      wait_done(frames);

      // SLAVE THAT WAITS FOR WVALID BEFORE AWREADY
      aw_waits_for_w = 1'b1;
      send_frame(1'b1, 64, 16, none, -1, 1'b0);
      send_frame(1'b0, 192, 18, none, -1, 1'b0);
      frames += 2;
      wait_done(frames);
      aw_waits_for_w = 1'b0;

      // ERROR RESPONSES
      error_burst[bursts_written+3] = 2;
      error_burst[bursts_written+8] = 3;
      send_frame(1'b1, 64, 16, none, -1, 1'b0);
      frames++;
      wait_done(frames);
      expected_faults = 2;
      if (faults.size() != expected_faults) begin
        fail($sformatf("%0d faults for %0d error responses", faults.size(), expected_faults));
      end
      foreach (faults[index]) begin
        addr_t addr;
        int unsigned line;
        addr = (index < error_addr.size()) ? error_addr[index] : 0;
        if (addr >= addr_t'(regs_out_cfg[1].uv_base)) begin
          line = 2 * int'((addr - addr_t'(regs_out_cfg[1].uv_base)) / regs_out_cfg[1].uv_stride) + 1;
        end else begin
          line = int'((addr - addr_t'(regs_out_cfg[1].y_base)) / regs_out_cfg[1].y_stride);
        end
        if (faults[index].cause != CAUSE_OUT_WRITE || faults[index].line != row_t'(line) ||
            faults[index].exposure != '0) begin
          fail($sformatf(
               "fault %0d is cause %0d line %0d, expected line %0d",
               index,
               faults[index].cause,
               faults[index].line,
               line
               ));
        end
      end
      error_burst.delete();

      // CHROMA ROW BUFFER FLIPS
      // Word 1: one flip in beat 2's U sum. Word 2: two flips in beat 5's V sum.
      find_row_ram();
      if (ram_handle[0] < 0) begin
        fail("chroma row buffer macro not found");
      end else begin
        flip(1, 2 * 3);
        flip(2, 32 + 2 * 3 + 1);
        flip(2, 32 + 2 * 5 + 1);
        lost[0][5] = 2'b10;
        send_frame(1'b0, 64, 16, lost, -1, 1'b0);
        frames++;
        wait_done(frames);
        if (corrected != 1 || uncorrectable != 1) begin
          fail($sformatf(
               "chroma events %0d corrected %0d uncorrectable, expected 1 and 1",
               corrected,
               uncorrectable
               ));
        end
      end

      // BURST BUFFER FLIPS
      // A single and an adjacent double flip in each writer's buffer go out
      // corrected, one count per corrected codeword.
      fork
        send_frame(1'b0, 64, 16, none, -1, 1'b0);
        begin
          repeat ($urandom_range(200, 20)) @(negedge clk);
          flip_buffer(1'b0, $urandom_range(STORED_W - 1), 1);
          flip_buffer(1'b0, $urandom_range(STORED_W - 2), 2);
          flip_buffer(1'b1, $urandom_range(STORED_W - 1), 1);
          flip_buffer(1'b1, $urandom_range(STORED_W - 2), 2);
        end
      join
      frames++;
      wait_done(frames);
      if (buffer_flips != 4 || buffer_corrected != 6 || buffer_faults != 0) begin
        fail($sformatf(
             "%0d buffer flips gave %0d corrected codewords and %0d faults, expected 4, 6 and 0",
             buffer_flips,
             buffer_corrected,
             buffer_faults
             ));
      end

      // FLAGGED BURST BUFFER WORD
      // Three adjacent flips leave two in one codeword and one in the other.
      // The word goes out with zero strobes and is reported uncorrectable.
      begin
        int unsigned corrected_before;
        bit plane;
        corrected_before = buffer_corrected;
        plane = 1'($urandom_range(1));
        watch_zero_strobes = 1'b1;
        fork
          send_frame(1'b1, 128, 16, none, -1, 1'b0);
          begin
            repeat ($urandom_range(200, 20)) @(negedge clk);
            flip_buffer(plane, $urandom_range(STORED_W - 3), 3);
          end
          abort_on_buffer_fault(0);
        join
        watch_zero_strobes = 1'b0;
        if (buffer_faults != 1 || zero_strobe_addr.size() == 0) begin
          fail($sformatf(
               "%0d burst-buffer faults and %0d zero-strobe beats for one flagged word",
               buffer_faults,
               zero_strobe_addr.size()
               ));
        end else begin
          if (plane_of(regs_out_cfg[1], zero_strobe_addr[0]) != int'(plane)) begin
            fail("flagged beat written in the other plane");
          end
        end
        if (buffer_corrected != corrected_before + 1) begin
          fail($sformatf(
               "%0d codewords corrected in the flagged word, expected 1",
               buffer_corrected - corrected_before
               ));
        end
        buffer_faults = 0;
        zero_strobe_addr.delete();
      end

      // ABORT WITH AN ADDRESS HELD BY AWREADY, THEN A CLEAN FRAME
      regs_out_cfg[1] = random_cfg(40'h00_7700_0000, 40'h00_7780_0000, 256, 256);
      send_frame(1'b1, 128, 16, none, 100, 1'b0);
      if (zero_strobe_beats == 0) fail("no beat went out with zero strobes during the abort");
      send_frame(1'b0, 64, 16, none, -1, 1'b0);
      frames++;
      wait_done(frames);

      // ABORT AFTER THE LAST BEAT, THEN A CLEAN FRAME
      send_frame(1'b1, 64, 16, none, -1, 1'b0);
      abort_after_last_beat();
      send_frame(1'b0, 128, 18, none, -1, 1'b0);
      frames++;
      wait_done(frames);

      // IR PLANES MIXED WITH FRAMES WITHOUT ONE
      // IR rows on either phase, rows across 4 KB, IR samples dropped in a
      // frame whose stamp has no IR plane, two frames in flight.
      regs_out_cfg[0] = random_cfg(40'hB0_0000_0FC0, 40'hB0_0004_0F00, 512, 512,
                                   40'hB0_0100_0F80, 272);
      regs_out_cfg[1] = random_cfg(40'h03_0000_0000, 40'h03_0010_0000, 256, 256,
                                   40'h03_0020_0FD0, 1040);
      send_frame(1'b0, 64, 16, none, -1, 1'b0, 1, 1'b1);
      send_frame(1'b1, 128, 20, none, -1, 1'b0, 0, 1'b1);
      send_frame(1'b0, 128, 16, none, -1, 1'b0, 1, 1'b0);
      send_frame(1'b1, 64, 16, none, -1, 1'b0, -1, 1'b0);
      send_frame(1'b0, 256, 18, none, -1, 1'b0, 0, 1'b1);
      send_frame(1'b1, 128, 16, none, -1, 1'b0, 0, 1'b0);
      send_frame(1'b0, 192, 16, none, -1, 1'b0, 1, 1'b1);
      frames += 7;
      wait_done(frames);

      // IR FINAL AFTER Y AND UV
      // Addresses wait from the last row on, which holds IR samples, and every
      // IR row is split into two bursts. After the release two Y bursts, one
      // UV burst and two IR bursts wait, so the round-robin issues the last
      // IR burst after the last Y and UV bursts in two of three grant states.
      saved_cfg = regs_out_cfg[0];
      regs_out_cfg[0] = default_cfg(40'h05_0000_0000, 40'h05_0010_0000, 128, 128,
                                    40'h05_0020_0FE0, 256);
      random_slave(100);
      aw_ready_percent = 100;
      b_delay_max = 0;
      for (int frame = 0; frame < 4; frame++) begin
        hold_aw_row = 15;
        send_frame(1'b0, 64, 16, none, -1, 1'b0, 1, 1'b1);
        hold_aw_row = -1;
        repeat (40) @(negedge clk);
        aw_hold = 1'b0;
        frames++;
        wait_done(frames);
      end
      regs_out_cfg[0] = saved_cfg;
      random_slave(75);

      // ERROR RESPONSES ON IR BURSTS
      faults.delete();
      error_addr.delete();
      error_ir_burst[ir_bursts_written+1] = 2;
      error_ir_burst[ir_bursts_written+6] = 3;
      send_frame(1'b1, 128, 16, none, -1, 1'b0, 1, 1'b1);
      frames++;
      wait_done(frames);
      if (faults.size() != 2 || error_addr.size() != 2) begin
        fail($sformatf("%0d faults for 2 IR error responses", faults.size()));
      end else begin
        foreach (faults[index]) begin
          int unsigned line;
          line = plane_line(regs_out_cfg[1], error_addr[index]);
          if (plane_of(regs_out_cfg[1], error_addr[index]) != 2) fail("error response off the IR plane");
          if (faults[index].cause != CAUSE_OUT_WRITE || faults[index].line != row_t'(line) ||
              faults[index].exposure != '0) begin
            fail($sformatf(
                 "IR fault %0d is cause %0d line %0d, expected line %0d",
                 index,
                 faults[index].cause,
                 faults[index].line,
                 line
                 ));
          end
        end
      end
      error_ir_burst.delete();
      faults.delete();

      // IR BURST BUFFER FLIPS
      begin
        int unsigned corrected_before;
        int unsigned flips_before;
        corrected_before = buffer_corrected;
        flips_before = buffer_flips;
        fork
          send_frame(1'b0, 128, 16, none, -1, 1'b0, 0, 1'b1);
          begin
            repeat ($urandom_range(200, 20)) @(negedge clk);
            flip_buffer(2, $urandom_range(STORED_W - 1), 1);
            flip_buffer(2, $urandom_range(STORED_W - 2), 2);
          end
        join
        frames++;
        wait_done(frames);
        if (buffer_flips != flips_before + 2 || buffer_corrected != corrected_before + 3 ||
            buffer_faults != 0) begin
          fail($sformatf(
               "IR buffer flips gave %0d corrected codewords and %0d faults, expected 3 and 0",
               buffer_corrected - corrected_before,
               buffer_faults
               ));
        end
      end

      // FLAGGED IR BURST BUFFER WORD
      watch_zero_strobes = 1'b1;
      fork
        send_frame(1'b1, 128, 16, none, -1, 1'b0, 1, 1'b1);
        begin
          repeat ($urandom_range(200, 20)) @(negedge clk);
          flip_buffer(2, $urandom_range(STORED_W - 3), 3);
        end
        abort_on_buffer_fault(0);
      join
      watch_zero_strobes = 1'b0;
      if (buffer_faults != 1 || zero_strobe_addr.size() == 0) begin
        fail($sformatf(
             "%0d burst-buffer faults and %0d zero-strobe beats for one flagged IR word",
             buffer_faults,
             zero_strobe_addr.size()
             ));
      end else if (plane_of(regs_out_cfg[1], zero_strobe_addr[0]) != 2) begin
        fail("flagged IR beat written in another plane");
      end
      if (faults.size() != 0) fail("write fault without an error response");
      buffer_faults = 0;
      zero_strobe_addr.delete();

      // ABORT WITH IR BURSTS OUTSTANDING, THEN CLEAN FRAMES
      // Responses wait at least 300 cycles, so the IR bursts that went out
      // are still outstanding when the abort starts.
      b_delay_min = 300;
      b_delay_max = 600;
      begin
        int unsigned ir_before;
        int unsigned waited;
        frame_image  image;
        ir_before = ir_bursts_accepted;
        fork
          send_frame(1'b0, 256, 16, none, -1, 1'b0, 0, 1'b1);
          begin
            waited = 0;
            while (ir_bursts_accepted < ir_before + 3 && waited < 20000) begin
              @(negedge clk);
              waited++;
            end
            if (ir_bursts_accepted < ir_before + 3) fail("no IR burst went out before the abort");
            if (b_queue.size() == 0 && aw_queue.size() == 0) fail("no burst outstanding at the abort");
            stop_input = 1'b1;
            ctrl_all_abort = 1'b1;
            waited = 0;
            while ((!out_ctrl_idle || waited < 16) && waited < 20000) begin
              @(negedge clk);
              waited++;
            end
            if (!out_ctrl_idle) fail("not idle after the abort drained");
            if (b_queue.size() != 0 || aw_queue.size() != 0 || w_queue.size() != 0) begin
              fail("slave still holds work after the abort");
            end
            if (u_out.crc_valid != 3'b000) fail("signatures left queued after the abort");
            ctrl_all_abort = 1'b0;
            @(negedge clk);
            stop_input = 1'b0;
          end
        join
        aborted_frames++;
        image = pending[$];
        pending.pop_back();
        check_image(image, 1'b1);
      end
      random_slave(75);
      send_frame(1'b0, 128, 16, none, -1, 1'b0, 0, 1'b1);
      send_frame(1'b1, 64, 16, none, -1, 1'b0, -1, 1'b0);
      frames += 2;
      wait_done(frames);
      if (faults.size() != 0) fail("write fault after the IR abort");
      if (ir_frames_checked == 0) fail("no IR plane checked");
    end

    if (crc_checked != frames_done) begin
      fail($sformatf("%0d CRC checks for %0d frames", crc_checked, frames_done));
    end
    if (sof_passed != frames + aborted_frames + (throughput ? 0 : 1)) begin
      fail($sformatf("%0d start-of-frame pulses", sof_passed));
    end
    if (memory.size() != 0) fail($sformatf("%0d bytes written outside every frame", memory.size()));
    $display(
        "tb_out: seed %0d gap %0d frames %0d bursts %0d zero-strobe beats %0d CRC checks %0d errors %0d",
        seed, gap_percent, frames_done, bursts_written, zero_strobe_beats, crc_checked, errors);
    if (errors != 0) $fatal(1, "tb_out: FAILED");
    $display("tb_out: PASSED");
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "tb_out: timeout");
  end

endmodule
