// Reference DMA against a memory model, a randomized AXI slave and a denoiser model.
module tb_ref;

  timeunit 1ns; timeprecision 1ps;

  import da_pkg::*;
  import dv_ram_pkg::*;

  import "DPI-C" function void dv_ram_stored_words(
    input string path_substring,
    input int data_bits,
    input int word_bits
  );
  import "DPI-C" function longint unsigned dv_ram_placed_waiting();
  import "DPI-C" function longint unsigned dv_ram_placed_dropped();

  // SETTINGS FROM PLUSARGS
  int unsigned     seed = 1;
  int unsigned     width = 256;
  int unsigned     height = 16;
  int unsigned     frames = 6;  // frames per session
  int unsigned     sessions = 1;  // sessions end with an abort or a reset, the last one normally
  bit              use_reset = 0;  // end sessions with a reset instead of an abort
  int unsigned     latency = 256;  // cycles from AR to the first R beat
  int unsigned     r_delay = 16;  // extra random read delay
  int unsigned     b_delay = 40;
  int unsigned     ar_stall = 10;  // percent of cycles with arready low
  int unsigned     aw_stall = 10;
  int unsigned     w_stall = 25;
  int unsigned     r_gap = 5;
  int unsigned     col_stall = 10;
  int unsigned     beat_gap = 10;
  int unsigned     read_error_permille = 0;  // per read burst
  int unsigned     write_error_permille = 0;  // per write burst
  int unsigned     broken_permille = 0;  // per reference word
  int unsigned     disable_permille = 0;  // per frame, TNR enable clear
  bit              aw_waits_for_w = 0;
  bit              expect_full_reads = 0;  // the read limit must be reached
  int unsigned     flip_permille = 0;  // cache RAM words with a single flip, per frame
  int unsigned     plant_count = 0;  // planted cache words per frame with reads
  string           order = "A";  // camera of each frame, cycled, or "random"
  bit              scrub_enable = 0;  // frame starts carry the sweep decision of the controller
  int unsigned     scrub_plant = 0;  // flips planted in the resting buffer ahead of a sweep
  int unsigned     scrub_write_error_permille = 0;  // per scrub write burst
  int              disable_camera = -1;  // camera whose frames have TNR enable clear
  bit              expect_sweeps = 0;  // the run must complete sweeps
  bit              expect_rest_wait = 0;  // a sweep must outlast the frame that starts it
  bit              error_frame[int];  // frames of a session whose first write response fails

  // CLOCK AND RESET
  logic            clk = 1'b0;
  logic            rst_n;
  logic            ctrl_all_abort = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  initial #0.5 rst_n = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  // DEVICE UNDER TEST
  frame_cfg_t [1:0] regs_all_frame;
  tnr_cfg_t [1:0] regs_tnr_cfg;
  logic ctrl_ref_valid = 1'b0;
  stamp_t ctrl_ref_stamp = '0;
  logic ctrl_ref_scrub = 1'b0;
  logic ctrl_ref_scrub_buffer = 1'b0;
  frame_cfg_t [1:0] regs_ref_active_frame;
  tnr_cfg_t [1:0] regs_ref_active_tnr;
  logic [1:0] ref_regs_scrubbing;
  logic ref_ctrl_idle;
  logic ref_tnr_valid;
  ref_col_t ref_tnr_col;
  logic tnr_ref_col_ready = 1'b0;
  logic tnr_ref_valid = 1'b0;
  ref_beat_t tnr_ref_beat = '0;
  logic ref_tnr_ready;
  logic ref_ctrl_frame_done;
  ref_dma_events_t ref_regs_events;

  logic [3:0] m_ref_awid;
  logic [39:0] m_ref_awaddr;
  logic [7:0] m_ref_awlen;
  logic [2:0] m_ref_awsize;
  logic [1:0] m_ref_awburst;
  logic m_ref_awlock;
  logic [3:0] m_ref_awcache;
  logic [2:0] m_ref_awprot;
  logic [3:0] m_ref_awqos;
  logic m_ref_awvalid;
  logic m_ref_awready = 1'b0;
  logic [127:0] m_ref_wdata;
  logic [15:0] m_ref_wstrb;
  logic m_ref_wlast;
  logic m_ref_wvalid;
  logic m_ref_wready = 1'b0;
  logic [3:0] m_ref_bid = '0;
  logic [1:0] m_ref_bresp = '0;
  logic m_ref_bvalid = 1'b0;
  logic m_ref_bready;
  logic [3:0] m_ref_arid;
  logic [39:0] m_ref_araddr;
  logic [7:0] m_ref_arlen;
  logic [2:0] m_ref_arsize;
  logic [1:0] m_ref_arburst;
  logic m_ref_arlock;
  logic [3:0] m_ref_arcache;
  logic [2:0] m_ref_arprot;
  logic [3:0] m_ref_arqos;
  logic m_ref_arvalid;
  logic m_ref_arready = 1'b0;
  logic [3:0] m_ref_rid = '0;
  logic [127:0] m_ref_rdata = '0;
  logic [1:0] m_ref_rresp = '0;
  logic m_ref_rlast = 1'b0;
  logic m_ref_rvalid = 1'b0;
  logic m_ref_rready;

  da_ref_dma u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctrl_all_abort     (ctrl_all_abort),
      .ref_ctrl_idle      (ref_ctrl_idle),
      .regs_all_frame     (regs_all_frame),
      .regs_tnr_cfg       (regs_tnr_cfg),
      .ctrl_ref_valid     (ctrl_ref_valid),
      .ctrl_ref_stamp     (ctrl_ref_stamp),
      .ctrl_ref_scrub       (ctrl_ref_scrub),
      .ctrl_ref_scrub_buffer(ctrl_ref_scrub_buffer),
      .regs_ref_active_frame(regs_ref_active_frame),
      .regs_ref_active_tnr  (regs_ref_active_tnr),
      .ref_regs_scrubbing   (ref_regs_scrubbing),
      .ref_tnr_valid      (ref_tnr_valid),
      .ref_tnr_col        (ref_tnr_col),
      .tnr_ref_col_ready  (tnr_ref_col_ready),
      .tnr_ref_valid      (tnr_ref_valid),
      .tnr_ref_beat       (tnr_ref_beat),
      .ref_tnr_ready      (ref_tnr_ready),
      .m_ref_awid         (m_ref_awid),
      .m_ref_awaddr       (m_ref_awaddr),
      .m_ref_awlen        (m_ref_awlen),
      .m_ref_awsize       (m_ref_awsize),
      .m_ref_awburst      (m_ref_awburst),
      .m_ref_awlock       (m_ref_awlock),
      .m_ref_awcache      (m_ref_awcache),
      .m_ref_awprot       (m_ref_awprot),
      .m_ref_awqos        (m_ref_awqos),
      .m_ref_awvalid      (m_ref_awvalid),
      .m_ref_awready      (m_ref_awready),
      .m_ref_wdata        (m_ref_wdata),
      .m_ref_wstrb        (m_ref_wstrb),
      .m_ref_wlast        (m_ref_wlast),
      .m_ref_wvalid       (m_ref_wvalid),
      .m_ref_wready       (m_ref_wready),
      .m_ref_bid          (m_ref_bid),
      .m_ref_bresp        (m_ref_bresp),
      .m_ref_bvalid       (m_ref_bvalid),
      .m_ref_bready       (m_ref_bready),
      .m_ref_arid         (m_ref_arid),
      .m_ref_araddr       (m_ref_araddr),
      .m_ref_arlen        (m_ref_arlen),
      .m_ref_arsize       (m_ref_arsize),
      .m_ref_arburst      (m_ref_arburst),
      .m_ref_arlock       (m_ref_arlock),
      .m_ref_arcache      (m_ref_arcache),
      .m_ref_arprot       (m_ref_arprot),
      .m_ref_arqos        (m_ref_arqos),
      .m_ref_arvalid      (m_ref_arvalid),
      .m_ref_arready      (m_ref_arready),
      .m_ref_rid          (m_ref_rid),
      .m_ref_rdata        (m_ref_rdata),
      .m_ref_rresp        (m_ref_rresp),
      .m_ref_rlast        (m_ref_rlast),
      .m_ref_rvalid       (m_ref_rvalid),
      .m_ref_rready       (m_ref_rready),
      .ref_ctrl_frame_done(ref_ctrl_frame_done),
      .ref_regs_events    (ref_regs_events)
  );

  int unsigned errors = 0;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $display("tb_ref: ERROR at cycle %0d: %s", cycle, message);
  endfunction

  function automatic bit chance(input int unsigned permille);
    return $urandom_range(999) < permille;
  endfunction

  // LAYOUT
  // Each camera has its own two buffers and its own stride.
  localparam logic [39:0] BASE_0 = 40'h12_3400_0000;
  int unsigned stride[2];
  logic [39:0] base[2][2];  // [camera][buffer]

  function automatic logic [39:0] word_address(input int camera, input int buffer, input int x,
                                               input int y);
    return base[camera][buffer] + 40'(y) * 40'(stride[camera]) + 40'(4 * x);
  endfunction

  function automatic bit outside_buffer(input int camera, input int buffer,
                                        input logic [39:0] addr);
    longint unsigned offset;
    offset = longint'(addr - base[camera][buffer]);
    return addr < base[camera][buffer] || offset / stride[camera] >= height ||
        (offset % stride[camera]) / 4 >= width;
  endfunction

  // REFERENCE WORDS
  // Words follow from a hash of frame, pixel and seed, so no frame is stored.
  function automatic int unsigned mix(input int unsigned a, input int unsigned b,
                                      input int unsigned c, input int unsigned d);
    int unsigned h;
    h = a * 32'h9e3779b1 ^ b * 32'h85ebca77 ^ c * 32'hc2b2ae3d ^ d * 32'h27d4eb2f;
    h ^= h >> 15;
    h *= 32'h2c1b3c6d;
    h ^= h >> 12;
    h *= 32'h297a2d39;
    h ^= h >> 15;
    return h;
  endfunction

  // Hamming code with the overall parity in bit 0, as the interface specification builds it.
  function automatic logic [15:0] secded_encode(input logic [15:0] data, input int code_w);
    logic [15:0] code;
    int unsigned next;
    code = '0;
    next = 0;
    for (int position = 1; position < code_w; position++) begin
      if ((position & (position - 1)) != 0) begin
        code[position] = data[next];
        next++;
      end
    end
    for (int check = 1; check < code_w; check <<= 1) begin
      for (int position = 1; position < code_w; position++) begin
        if ((position & check) != 0 && position != check) code[check] ^= code[position];
      end
    end
    code[0] = ^code;
    return code;
  endfunction

  function automatic bit secded_uncorrectable(input logic [15:0] code, input int code_w);
    int unsigned syndrome;
    bit parity;
    syndrome = 0;
    parity   = 0;
    for (int position = 0; position < code_w; position++) begin
      if (code[position]) begin
        parity ^= 1'b1;
        syndrome ^= position;
      end
    end
    if (syndrome == 0 && !parity) return 0;
    if (parity && syndrome < code_w) return 0;
    return 1;
  endfunction

  // Data bits of the check rows c[0] to c[4] over {h, m}, from the row table
  // of the reference word.
  localparam logic [13:0] CHECK_ROWS[5] = '{14'h1C13, 14'h2269, 14'h36C4, 14'h290E, 14'h19B0};

  function automatic ref_word_t reference_word(input int unsigned uid, input int x, input int y);
    int unsigned h;
    int unsigned fault;
    logic [15:0] head;
    logic [10:0] mantissa;
    logic [2:0] history;
    ref_word_t word;
    h = mix(seed, uid, x, y);
    fault = mix(seed + 7, uid, x, y) % 1000;
    head = secded_encode(16'(h[5:0]), 11);
    word = ref_word_t'(h) ^ ref_word_t'(mix(uid, y, x, 3));
    for (int i = 0; i < 11; i++) begin
      word[2*i] = head[i];
      mantissa[i] = word[2*i+1];
    end
    history = word[26:24];
    word[22] = ^(mantissa & 11'h2AA);
    word[23] = ^(mantissa & 11'h555);
    for (int row = 0; row < 5; row++) word[27+row] = ^({history, mantissa} & CHECK_ROWS[row]);
    if (fault < broken_permille) begin
      if (h[20]) word[2:0] ^= 3'b101;  // two head bits, broken
      else word[25:24] ^= 2'b11;  // two history bits, flagged only
    end else if (fault < broken_permille + 20) begin
      word[4] ^= 1'b1;  // one head bit, corrected
    end
    return word;
  endfunction

  function automatic bit word_broken(input ref_word_t word);
    logic [15:0] head;
    head = '0;
    for (int i = 0; i < 11; i++) head[i] = word[2*i];
    return secded_uncorrectable(head, 11);
  endfunction

  // REFERENCE CODE MODEL
  // Head code over the even bits, and the mantissa-and-history code over the
  // odd bits 1 to 21, the history and bits 22, 23 and 27 to 31, as the word
  // generator above builds them. A word is fixed when one code corrected a flip
  // and neither failed.
  typedef struct {
    bit fixed;
    bit failed;
    logic [31:0] word;
  } decoded_word_t;

  function automatic decoded_word_t decode_word(input logic [31:0] word);
    decoded_word_t result;
    int unsigned syndrome;
    bit parity;
    logic [13:0] data;
    logic [6:0] rows;
    bit head_fixed;
    bit code_fixed;
    result.word = word;
    result.fixed = 0;
    result.failed = 0;
    head_fixed = 0;
    code_fixed = 0;

    syndrome = 0;
    parity = 0;
    for (int position = 0; position < 11; position++) begin
      if (word[2*position]) begin
        parity ^= 1'b1;
        syndrome ^= position;
      end
    end
    if (syndrome != 0 || parity) begin
      if (parity && syndrome < 11) begin
        result.word[2*syndrome] ^= 1'b1;
        head_fixed = 1;
      end else begin
        result.failed = 1;
      end
    end

    for (int i = 0; i < 11; i++) data[i] = word[2*i+1];
    data[13:11] = word[26:24];
    rows[0] = word[22] ^ (^(data[10:0] & 11'h2AA));
    rows[1] = word[23] ^ (^(data[10:0] & 11'h555));
    for (int row = 0; row < 5; row++) rows[2+row] = word[27+row] ^ (^(data & CHECK_ROWS[row]));
    if (rows != 0) begin
      int hits;
      hits = 0;
      for (int j = 0; j < 14; j++) begin
        logic [6:0] column;
        column[0] = (j < 11) && ((11'h2AA >> (j % 11)) & 1) != 0;
        column[1] = (j < 11) && ((11'h555 >> (j % 11)) & 1) != 0;
        for (int row = 0; row < 5; row++) column[2+row] = CHECK_ROWS[row][j];
        if (column == rows) begin
          hits++;
          if (j < 11) result.word[2*j+1] ^= 1'b1;
          else result.word[24+j-11] ^= 1'b1;
        end
      end
      if ($countones(rows) == 1) begin
        hits++;
        for (int row = 0; row < 7; row++) begin
          if (rows[row]) result.word[(row == 0) ? 22 : (row == 1) ? 23 : 27 + row - 2] ^= 1'b1;
        end
      end
      if (hits == 1) code_fixed = 1;
      else result.failed = 1;
    end
    result.fixed = (head_fixed || code_fixed) && !result.failed;
    if (!result.fixed) result.word = word;
    return result;
  endfunction

  // MEMORY
  logic [31:0] memory[longint unsigned];
  bit touched[longint unsigned];  // words that a scrub or a planted flip changed since their write
  int unsigned writes_seen[longint unsigned];  // word address to writes in the current frame

  function automatic logic [31:0] memory_word(input logic [39:0] addr);
    return memory.exists(longint'(addr)) ? memory[longint'(addr)] : 32'h0;
  endfunction

  // SESSION STATE
  int unsigned uid_next = 1;
  int unsigned ctx_next = 0;
  int unsigned announced = 0;
  int unsigned done_count = 0;
  int unsigned consumed_frames = 0;
  longint unsigned columns_taken = 0;
  int unsigned frame_uid[int];
  int unsigned frame_ctx[int];
  int unsigned frame_camera[int];
  int unsigned frame_read_buffer[int];
  int unsigned frame_write_buffer[int];
  int frame_previous[int];  // the previous frame of the same camera, -1 for none
  int last_of_camera[2] = '{-1, -1};
  bit camera_select[2] = '{0, 0};  // buffer that each camera's next frame writes
  bit frame_enable[int];
  bit frame_no_history[int];
  bit frame_write_error[int];
  bit read_error_at[longint unsigned];  // tile address to injected read error, current frame
  bit tile_read[longint unsigned];
  int unsigned first_read_frame = 0;
  bit frame_sweeps[int];  // frame start carried a sweep that the unit accepts
  bit frame_sweep_ended[int];
  bit frame_scrub_denied[int];  // a scrub write error of its camera keeps it from the reference
  bit scrub_error_since[2] = '{0, 0};

  // A word read by frame n: as its camera's previous frame wrote it, or as a
  // planted flip or a checked scrub write left it.
  function automatic ref_word_t read_word(input int n, input int x, input int y);
    logic [39:0] addr;
    addr = word_address(frame_camera[n], frame_read_buffer[n], x, y);
    if (touched.exists(longint'(addr))) return memory_word(addr);
    return reference_word(frame_uid[frame_previous[n]], x, y);
  endfunction

  // REST SCRUB MODEL
  typedef struct {
    int frame;
    int camera;
    int buffer;
    int unsigned issued;
    int unsigned bursts;
    longint unsigned first_cycle;
  } sweep_model_t;

  typedef struct {
    logic [39:0] addr;
    int unsigned beats;
    logic [63:0] fix;
    logic [31:0] words[64];
  } scrub_write_t;

  sweep_model_t sweeps[$];  // accepted sweeps in order, the head one runs
  scrub_write_t scrub_expected[$];
  bit scrub_error_burst[longint unsigned];
  int unsigned scrub_reads_outstanding = 0;
  int unsigned scrub_aw_accepted = 0;
  int unsigned scrub_b_sent = 0;
  int unsigned scrub_reads_peak = 0;
  int unsigned scrub_writes_outstanding = 0;
  int unsigned scrub_read_errors_injected = 0;
  int unsigned scrub_write_errors_injected = 0;
  int unsigned scrub_read_error_seen = 0;
  int unsigned scrub_write_error_seen = 0;
  int unsigned scrub_corrected_seen = 0;
  int unsigned scrub_corrected_sent = 0;
  int unsigned scrub_corrected_expected = 0;
  int unsigned sweeps_requested = 0;
  int unsigned sweeps_done_seen = 0;
  int unsigned sweeps_dropped = 0;
  int unsigned scrub_bursts_written = 0;
  int unsigned flips_planted = 0;
  int unsigned flips_corrected = 0;
  int unsigned frames_denied_by_scrub = 0;
  int unsigned aborts_in_sweep = 0;
  int unsigned done_waits = 0;  // frames whose writes were done before their sweep
  longint unsigned sweep_bytes = 0;
  longint unsigned sweep_cycles = 0;
  longint unsigned scrub_error_cycle = 0;

  function automatic int unsigned bursts_per_row();
    return (width + 63) / 64;
  endfunction

  function automatic logic [39:0] sweep_address(input sweep_model_t sweep, input int unsigned k);
    return word_address(sweep.camera, sweep.buffer, 64 * (k % bursts_per_row()),
                        k / bursts_per_row());
  endfunction

  function automatic int unsigned sweep_beats(input int unsigned k);
    int unsigned left;
    left = width / 4 - 16 * (k % bursts_per_row());
    return left > 16 ? 16 : left;
  endfunction

  function automatic bit in_sweep_buffer(input logic [39:0] addr);
    if (sweeps.size() == 0) return 0;
    return !outside_buffer(sweeps[0].camera, sweeps[0].buffer, addr);
  endfunction

  // The write error flag of the unit: the camera's last frame failed, or a
  // scrub write of it failed since.
  function automatic bit camera_flag(input int camera);
    int last;
    last = last_of_camera[camera];
    return (last >= 0 && frame_write_error.exists(last)) || scrub_error_since[camera];
  endfunction

  // A queued sweep whose camera failed a scrub write meanwhile does not start.
  function automatic void drop_failed_sweeps();
    while (sweeps.size() != 0 && sweeps[0].issued == 0 && camera_flag(sweeps[0].camera)) begin
      frame_sweep_ended[sweeps[0].frame] = 1;
      sweeps_dropped++;
      void'(sweeps.pop_front());
    end
  endfunction

  // Every word of the swept buffer now decodes clean or failed, outside bursts
  // with a read error.
  function automatic void check_swept_buffer(input sweep_model_t sweep);
    int mismatches;
    mismatches = 0;
    for (int y = 0; y < int'(height); y++) begin
      for (int x = 0; x < int'(width); x++) begin
        logic [39:0] addr;
        logic [39:0] burst_addr;
        decoded_word_t decoded;
        addr = word_address(sweep.camera, sweep.buffer, x, y);
        burst_addr = word_address(sweep.camera, sweep.buffer, 64 * (x / 64), y);
        decoded = decode_word(memory_word(addr));
        if (decoded.fixed && !scrub_error_burst.exists(longint'(burst_addr)) && mismatches++ < 4) begin
          fail($sformatf("camera %0d buffer %0d pixel (%0d, %0d) still correctable after its sweep",
                         sweep.camera, sweep.buffer, x, y));
        end
      end
    end
  endfunction

  function automatic void plant_in_buffer(input int camera, input int buffer);
    for (int i = 0; i < int'(scrub_plant); i++) begin
      int x;
      int y;
      int bit_index;
      logic [39:0] addr;
      logic [31:0] word;
      x = $urandom_range(int'(width) - 1);
      y = $urandom_range(int'(height) - 1);
      addr = word_address(camera, buffer, x, y);
      word = memory_word(addr);
      if (!memory.exists(longint'(addr)) || decode_word(word).fixed || decode_word(word).failed)
        continue;
      bit_index = $urandom_range(30);
      word[bit_index] ^= 1'b1;
      if (i % 4 == 3) word[bit_index+1] ^= 1'b1;
      memory[longint'(addr)] = word;
      touched[longint'(addr)] = 1;
      flips_planted++;
    end
  endfunction

  // COUNTS
  int unsigned reads_outstanding = 0;
  int unsigned reads_peak = 0;
  int unsigned read_errors_injected = 0;
  int unsigned write_errors_injected = 0;
  int unsigned fallback_expected = 0;
  int unsigned fallback_seen = 0;
  int unsigned read_error_seen = 0;
  int unsigned write_error_seen = 0;
  int unsigned aw_accepted = 0;
  int unsigned b_sent = 0;
  int unsigned frames_checked = 0;
  int unsigned taps_flagged = 0;
  int unsigned singles_planted = 0;
  int unsigned doubles_planted = 0;
  int unsigned late_planted = 0;
  int unsigned bits_planted = 0;
  int unsigned late_counted = 0;  // late doubles counted at a top-row read after their centre read
  int unsigned cache_flagged_expected = 0;
  int unsigned cache_flagged_seen = 0;
  int unsigned reads_checked = 0;
  int unsigned camera_frames[2] = '{0, 0};
  int unsigned camera_reads[2] = '{0, 0};  // frames with reads, per camera
  int unsigned error_skips = 0;  // frames without reference only for their camera's write error
  int unsigned error_recoveries = 0;  // frames with reads two frames after an error
  int unsigned cross_uses = 0;  // frames with reads while the other camera's last frame failed
  int unsigned aborts_both_cameras = 0;  // aborts with frames of both cameras in flight
  int unsigned error_frames_injected = 0;
  bit strict_counts = 1;
  longint unsigned row_cycles_sum = 0;  // output row period of frames with reads
  int unsigned row_cycles_frames = 0;

  // READ SLAVE
  typedef struct {
    logic [39:0] addr;
    longint unsigned due;
    int unsigned beats;
    int unsigned error_beat;  // beats when no error
    logic [1:0] error_code;
    bit scrub;
  } read_burst_t;

  read_burst_t read_queue[$];
  int unsigned read_beat = 0;
  bit hold_ar = 0;
  bit hold_aw = 0;
  logic arvalid_seen = 1'b0;
  bit ar_scrub = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_queue.delete();
      read_beat = 0;
      reads_outstanding = 0;
      scrub_reads_outstanding = 0;
      m_ref_arready <= 1'b0;
      m_ref_rvalid  <= 1'b0;
      arvalid_seen  <= 1'b0;
    end else begin
      // outstanding from the cycle arvalid rises
      if (m_ref_arvalid && !arvalid_seen) begin
        ar_scrub = sweeps.size() != 0 && sweeps[0].issued < sweeps[0].bursts &&
            m_ref_araddr == sweep_address(sweeps[0], sweeps[0].issued);
        if (ar_scrub) begin
          on_scrub_read_issue();
        end else begin
          reads_outstanding++;
          if (reads_outstanding > reads_peak) reads_peak = reads_outstanding;
          on_read_issue();
        end
      end
      arvalid_seen <= m_ref_arvalid && !m_ref_arready;

      if (m_ref_arvalid && m_ref_arready) begin
        read_burst_t burst;
        burst.addr = m_ref_araddr;
        burst.due = cycle + latency + $urandom_range(r_delay);
        burst.beats = m_ref_arlen + 1;
        burst.error_beat = burst.beats;
        burst.error_code = 2'b00;
        burst.scrub = ar_scrub;
        if (chance(read_error_permille)) begin
          burst.error_beat = $urandom_range(burst.beats - 1);
          burst.error_code = $urandom_range(1) ? 2'b10 : 2'b11;
          if (ar_scrub) begin
            scrub_read_errors_injected++;
            scrub_error_burst[longint'(m_ref_araddr)] = 1;
          end else begin
            read_errors_injected++;
            read_error_at[longint'(m_ref_araddr)] = 1;
          end
        end
        if (ar_scrub) begin
          expect_scrub_write(m_ref_araddr, burst.beats, burst.error_beat != burst.beats);
        end else begin
          if (m_ref_arlen != 8'd3) fail($sformatf("read burst of %0d beats", m_ref_arlen + 1));
          if (m_ref_araddr[5:0] != 0)
            fail($sformatf("read at 0x%0h not tile aligned", m_ref_araddr));
        end
        read_queue.push_back(burst);
      end
      m_ref_arready <= !hold_ar && ($urandom_range(99) >= ar_stall);

      if (m_ref_rvalid && m_ref_rready) begin
        if (m_ref_rlast) begin
          if (read_queue[0].scrub) scrub_reads_outstanding--;
          else reads_outstanding--;
          void'(read_queue.pop_front());
          read_beat = 0;
        end else begin
          read_beat++;
        end
      end
      if (!m_ref_rvalid || m_ref_rready) begin
        if (read_queue.size() != 0 && cycle >= read_queue[0].due && $urandom_range(
                99
            ) >= r_gap) begin
          logic [127:0] data;
          for (int word = 0; word < 4; word++) begin
            data[32*word+:32] = memory_word(read_queue[0].addr + 40'(16 * read_beat + 4 * word));
          end
          m_ref_rvalid <= 1'b1;
          m_ref_rdata <= data;
          m_ref_rresp <= (read_beat == read_queue[0].error_beat) ? read_queue[0].error_code : 2'b00;
          m_ref_rlast <= (read_beat == read_queue[0].beats - 1);
        end else begin
          m_ref_rvalid <= 1'b0;
        end
      end
    end
  end

  // WRITE SLAVE
  typedef struct {
    logic [39:0] addr;
    int unsigned beats;
    bit scrub;
  } write_address_t;

  typedef struct {
    longint unsigned due;
    logic [1:0] resp;
    bit scrub;
    int camera;
  } write_response_t;

  // Bursts in the order of their awvalid, which their W beats must follow.
  write_address_t w_order[$];
  int unsigned w_beat = 0;
  logic awvalid_seen = 1'b0;
  bit aw_scrub = 0;

  write_address_t aw_queue[$];
  logic [127:0] w_data[$];
  logic [15:0] w_strb[$];
  int unsigned w_bursts_done = 0;
  int unsigned w_bursts_started = 0;
  bit w_in_burst = 0;
  write_response_t b_queue[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_queue.delete();
      w_data.delete();
      w_strb.delete();
      b_queue.delete();
      w_bursts_done = 0;
      w_bursts_started = 0;
      w_in_burst = 0;
      w_order.delete();
      w_beat = 0;
      awvalid_seen <= 1'b0;
      scrub_writes_outstanding = 0;
      aw_accepted = 0;
      b_sent = 0;
      scrub_aw_accepted = 0;
      scrub_b_sent = 0;
      m_ref_awready <= 1'b0;
      m_ref_wready  <= 1'b0;
      m_ref_bvalid  <= 1'b0;
    end else begin
      if (m_ref_awvalid && !awvalid_seen) begin
        aw_scrub = in_sweep_buffer(m_ref_awaddr);
        w_order.push_back('{addr: m_ref_awaddr, beats: m_ref_awlen + 1, scrub: aw_scrub});
        if (aw_scrub) scrub_writes_outstanding++;
      end
      awvalid_seen <= m_ref_awvalid && !m_ref_awready;
      if (m_ref_wvalid) check_w_beat();
      if (m_ref_wvalid && !w_in_burst) begin
        w_in_burst = 1;
        w_bursts_started++;
      end
      if (m_ref_awvalid && m_ref_awready) begin
        aw_queue.push_back('{addr: m_ref_awaddr, beats: m_ref_awlen + 1, scrub: aw_scrub});
        aw_accepted++;
        scrub_aw_accepted += 32'(aw_scrub);
      end
      if (m_ref_wvalid && m_ref_wready) begin
        if (w_order.size() != 0 && w_order[0].scrub && !ctrl_all_abort) begin
          for (int word = 0; word < 4; word++) scrub_corrected_sent += 32'(m_ref_wstrb[4*word]);
        end
        w_beat++;
        if (m_ref_wlast && w_order.size() != 0) begin
          void'(w_order.pop_front());
          w_beat = 0;
        end
        w_data.push_back(m_ref_wdata);
        w_strb.push_back(m_ref_wstrb);
        if (m_ref_wlast) begin
          w_bursts_done++;
          w_in_burst = 0;
        end
      end

      // a burst is applied once its address and all its beats are in
      if (aw_queue.size() != 0 && w_data.size() >= aw_queue[0].beats && w_bursts_done != 0) begin
        write_address_t  burst;
        write_response_t response;
        burst = aw_queue.pop_front();
        w_bursts_done--;
        response.due = cycle + $urandom_range(b_delay);
        response.resp = 2'b00;
        response.scrub = burst.scrub;
        response.camera = sweeps.size() != 0 ? sweeps[0].camera : 0;
        if (burst.scrub) begin
          apply_scrub_write(burst);
          if (chance(scrub_write_error_permille)) begin
            response.resp = $urandom_range(1) ? 2'b10 : 2'b11;
            scrub_write_errors_injected++;
          end
        end else begin
          for (int beat = 0; beat < burst.beats; beat++) begin
            logic [127:0] data;
            logic [ 15:0] strb;
            data = w_data.pop_front();
            strb = w_strb.pop_front();
            if (strb == 16'hffff) begin
              for (int word = 0; word < 4; word++) begin
                apply_write(burst.addr + 40'(16 * beat + 4 * word), data[32*word+:32]);
              end
            end
          end
        end
        if (burst.scrub) begin
          // scrub responses take no frame error
        end else if (chance(write_error_permille) ||
            (error_frame.exists(done_count) && !frame_write_error.exists(done_count))) begin
          if (error_frame.exists(done_count) && !frame_write_error.exists(done_count)) begin
            error_frames_injected++;
          end
          response.resp = $urandom_range(1) ? 2'b10 : 2'b11;
          write_errors_injected++;
          frame_write_error[done_count] = 1;
        end
        b_queue.push_back(response);
      end

      m_ref_awready <= !hold_aw && ($urandom_range(
          99
      ) >= aw_stall) &&
          (!aw_waits_for_w || w_bursts_started > aw_accepted + 32'(m_ref_awvalid && m_ref_awready));
      m_ref_wready <= ($urandom_range(99) >= w_stall);

      if (m_ref_bvalid && m_ref_bready) begin
        if (b_queue[0].scrub) begin
          scrub_writes_outstanding--;
          scrub_b_sent++;
          if (b_queue[0].resp[1] && !ctrl_all_abort) on_scrub_write_error(b_queue[0].camera);
        end
        void'(b_queue.pop_front());
        b_sent++;
      end
      if (!m_ref_bvalid || m_ref_bready) begin
        if (b_queue.size() != 0 && cycle >= b_queue[0].due) begin
          m_ref_bvalid <= 1'b1;
          m_ref_bresp  <= b_queue[0].resp;
        end else begin
          m_ref_bvalid <= 1'b0;
        end
      end
    end
  end

  // WRITE CHECKS
  // The write error that counts is the one of the camera's previous frame,
  // whatever frames of the other camera came between.
  function automatic bit frame_uses_reference(input int n);
    if (!frame_enable[n] || frame_no_history[n]) return 0;
    if (frame_previous[n] >= 0 && frame_write_error.exists(frame_previous[n])) return 0;
    if (frame_scrub_denied.exists(n)) return 0;
    return 1;
  endfunction

  function automatic void apply_write(input logic [39:0] addr, input logic [31:0] data);
    int n;
    n = done_count;
    if (!frame_enable.exists(n)) begin
      if (!ctrl_all_abort) fail($sformatf("write to 0x%0h with no frame open", addr));
    end else begin
      if (!frame_enable[n])
        fail($sformatf("write to 0x%0h in frame %0d with TNR enable clear", addr, n));
      if (outside_buffer(frame_camera[n], frame_write_buffer[n], addr)) begin
        fail($sformatf("write to 0x%0h outside camera %0d buffer %0d", addr, frame_camera[n],
                       frame_write_buffer[n]));
      end
    end
    if (writes_seen.exists(longint'(addr))) writes_seen[longint'(addr)]++;
    else writes_seen[longint'(addr)] = 1;
    memory[longint'(addr)] = data;
    touched.delete(longint'(addr));
  endfunction

  // SCRUB CHECKS
  // A scrub read burst is expected back as a write when the testbench's own
  // decoder fixes a word in it and no beat had an error.
  function automatic void on_scrub_read_issue();
    if (ctrl_all_abort) fail("scrub read issued during an abort");
    if (m_ref_arlen != 8'(sweep_beats(sweeps[0].issued) - 1)) begin
      fail($sformatf("scrub read at 0x%0h of %0d beats, expected %0d", m_ref_araddr,
                     m_ref_arlen + 1, sweep_beats(sweeps[0].issued)));
    end
    if (sweeps[0].issued == 0) sweeps[0].first_cycle = cycle;
    sweeps[0].issued++;
    scrub_reads_outstanding++;
    if (scrub_reads_outstanding > scrub_reads_peak) scrub_reads_peak = scrub_reads_outstanding;
  endfunction

  function automatic void expect_scrub_write(input logic [39:0] addr, input int unsigned beats,
                                             input bit error);
    scrub_write_t write;
    write.addr  = addr;
    write.beats = beats;
    write.fix   = '0;
    for (int word = 0; word < 4 * int'(beats); word++) begin
      decoded_word_t decoded;
      decoded = decode_word(memory_word(addr + 40'(4 * word)));
      write.fix[word] = decoded.fixed;
      write.words[word] = decoded.word;
    end
    if (write.fix != 0 && !error) scrub_expected.push_back(write);
  endfunction

  // W beats in the order of the addresses, and never ahead of their own.
  function automatic void check_w_beat();
    if (w_order.size() == 0) begin
      fail("W beat with no write address presented");
      return;
    end
    if (m_ref_wlast != (w_beat == w_order[0].beats - 1)) begin
      fail($sformatf("W beat %0d of a %0d-beat burst at 0x%0h with wlast %0b", w_beat,
                     w_order[0].beats, w_order[0].addr, m_ref_wlast));
    end
    if (w_order[0].scrub) begin
      for (int word = 0; word < 4; word++) begin
        if (m_ref_wstrb[4*word+:4] != 4'h0 && m_ref_wstrb[4*word+:4] != 4'hf)
          fail($sformatf("scrub beat with strobes 0x%0h", m_ref_wstrb));
      end
    end else if (m_ref_wstrb != 16'hffff && !ctrl_all_abort && !abort_seen) begin
      fail($sformatf("write beat with strobes 0x%0h outside an abort", m_ref_wstrb));
    end
  endfunction

  function automatic void apply_scrub_write(input write_address_t burst);
    scrub_write_t expected;
    bit cut;
    bit have;
    have = scrub_expected.size() != 0 && scrub_expected[0].addr == burst.addr;
    if (!have) begin
      fail($sformatf("scrub write at 0x%0h with no corrected read burst there", burst.addr));
    end else begin
      expected = scrub_expected.pop_front();
      if (expected.beats != burst.beats) begin
        fail($sformatf("scrub write at 0x%0h of %0d beats, read %0d", burst.addr, burst.beats,
                       expected.beats));
      end
    end
    cut = ctrl_all_abort || abort_seen;
    scrub_bursts_written++;
    for (int beat = 0; beat < int'(burst.beats); beat++) begin
      logic [127:0] data;
      logic [ 15:0] strb;
      data = w_data.pop_front();
      strb = w_strb.pop_front();
      for (int word = 0; word < 4; word++) begin
        int index;
        logic [39:0] addr;
        index = 4 * beat + word;
        addr  = burst.addr + 40'(4 * index);
        if (!have) continue;
        if (strb[4*word] && (!expected.fix[index] || data[32*word+:32] != expected.words[index])) begin
          fail($sformatf("scrub write of 0x%0h to 0x%0h, expected %s 0x%0h", data[32*word+:32],
                         addr, expected.fix[index] ? "fixed" : "no write", expected.words[index]));
        end
        if (!strb[4*word] && expected.fix[index] && !cut) begin
          fail($sformatf("corrected word at 0x%0h not written back", addr));
        end
        if (strb[4*word]) begin
          memory[longint'(addr)] = data[32*word+:32];
          touched[longint'(addr)] = 1;
          flips_corrected++;
        end
        if (!cut) scrub_corrected_expected += 32'(expected.fix[index]);
      end
    end
  endfunction

  // A failed scrub write keeps every frame of the camera from the reference
  // whose previous frame is done, until the camera's next frame is done.
  function automatic void on_scrub_write_error(input int camera);
    scrub_error_since[camera] = 1;
    scrub_error_cycle = cycle;
    for (int n = int'(consumed_frames); n < int'(announced); n++) begin
      if (frame_camera[n] == camera && (frame_previous[n] < int'(done_count))) begin
        frame_scrub_denied[n] = 1;
      end
    end
  endfunction

  // Frame n is done: its buffer holds exactly the words the denoiser sent.
  function automatic void check_frame_done();
    int n;
    int mismatches;
    n = done_count;
    mismatches = 0;
    if (n >= int'(announced)) fail("frame done before its frame start");
    if (frame_sweeps.exists(n) && !frame_sweep_ended.exists(n)) begin
      fail($sformatf("frame %0d done before its sweep ended", n));
    end
    if (frame_camera.exists(n)) scrub_error_since[frame_camera[n]] = 0;
    if (frame_enable[n]) begin
      if (writes_seen.size() != width * height) begin
        fail($sformatf(
             "frame %0d wrote %0d words, expected %0d", n, writes_seen.size(), width * height));
      end
      for (int y = 0; y < int'(height); y++) begin
        for (int x = 0; x < int'(width); x++) begin
          logic [39:0] addr;
          addr = word_address(frame_camera[n], frame_write_buffer[n], x, y);
          if (memory_word(
                  addr
              ) != reference_word(
                  frame_uid[n], x, y
              ) || !writes_seen.exists(
                  longint'(addr)
              ) || writes_seen[longint'(addr)] != 1) begin
            if (mismatches++ < 4)
              fail($sformatf("frame %0d pixel (%0d, %0d) written wrong", n, x, y));
          end
        end
      end
    end else if (writes_seen.size() != 0) begin
      fail($sformatf("frame %0d with TNR enable clear wrote %0d words", n, writes_seen.size()));
    end
    writes_seen.delete();
    frames_checked++;
    done_count++;
  endfunction

  // A done pulse in the first cycle of an abort is dropped by the sequencer.
  logic abort_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n && ref_ctrl_frame_done && ctrl_all_abort && abort_seen) begin
      fail("frame done after the first cycle of an abort");
    end
    if (rst_n && ref_ctrl_frame_done && !ctrl_all_abort) check_frame_done();
    if (rst_n) begin
      fallback_seen += 32'(ref_regs_events.fallback);
      cache_flagged_seen += 32'(ref_regs_events.cache_flagged);
      read_error_seen += 32'(ref_regs_events.read_error);
      write_error_seen += 32'(ref_regs_events.write_error);
      scrub_read_error_seen += 32'(ref_regs_events.scrub.read_error);
      scrub_write_error_seen += 32'(ref_regs_events.scrub.write_error);
      scrub_corrected_seen += 32'(ref_regs_events.scrub.corrected);
      if (ref_regs_events.scrub.sweep_done) on_sweep_done();
      if ((ref_regs_events.scrub.read_error || ref_regs_events.scrub.write_error ||
           ref_regs_events.scrub.corrected != 0) && sweeps.size() != 0 &&
          ref_regs_events.scrub.camera != 1'(sweeps[0].camera)) begin
        fail("scrub event with the wrong camera");
      end
      if (sweeps.size() != 0 && sweeps[0].issued != 0 && !ctrl_all_abort &&
          !ref_regs_scrubbing[sweeps[0].camera]) begin
        fail($sformatf("camera %0d not shown scrubbing while its sweep runs", sweeps[0].camera));
      end
      if (sweeps.size() == 0 && quiet_cycles > 3 && ref_regs_scrubbing != 0) begin
        fail("scrubbing shown with no sweep");
      end
      quiet_cycles <= (sweeps.size() == 0 && !ctrl_all_abort) ? quiet_cycles + 1 : 0;
    end
  end

  int unsigned quiet_cycles = 0;

  function automatic void on_sweep_done();
    if (sweeps.size() == 0 || sweeps[0].issued != sweeps[0].bursts) begin
      fail("sweep done with no complete sweep");
      return;
    end
    if (ctrl_all_abort) fail("sweep done during an abort");
    if (scrub_expected.size() != 0) fail("sweep done with a corrected burst not written");
    if (scrub_reads_outstanding != 0 || scrub_writes_outstanding != 0) begin
      fail("sweep done with a scrub transaction outstanding");
    end
    if (ref_regs_events.scrub.camera != 1'(sweeps[0].camera)) fail("sweep done of the wrong camera");
    check_swept_buffer(sweeps[0]);
    sweep_bytes += longint'(4 * width * height);
    sweep_cycles += cycle - sweeps[0].first_cycle;
    frame_sweep_ended[sweeps[0].frame] = 1;
    if (int'(consumed_frames) > sweeps[0].frame) done_waits++;
    sweeps_done_seen++;
    void'(sweeps.pop_front());
    drop_failed_sweeps();
  endfunction

  // Zero strobes only on the beats of an abort.
  always @(posedge clk) begin
    abort_seen <= ctrl_all_abort;
  end

  // READ CHECKS
  // Reads of frame n start only after frame n - 1 is done, and the consumer
  // has then finished frame n - 1.
  function automatic void on_read_issue();
    int n;
    logic [39:0] addr;
    n = consumed_frames;
    addr = m_ref_araddr;
    if (ctrl_all_abort) return;
    if (!frame_enable.exists(n)) begin
      fail($sformatf("read of 0x%0h with no frame", addr));
      return;
    end
    if (done_count < n) fail($sformatf("read of frame %0d before frame %0d is done", n, n - 1));
    if (sweeps.size() != 0 && sweeps[0].camera == int'(frame_camera[n]) &&
        (scrub_reads_outstanding != 0 || scrub_writes_outstanding != 0 || sweeps[0].issued != 0)) begin
      fail($sformatf("read of frame %0d while a sweep of its camera is outstanding", n));
    end
    if (tile_read.size() == 0 && (aw_accepted - scrub_aw_accepted != b_sent - scrub_b_sent ||
                                  (m_ref_awvalid && !in_sweep_buffer(m_ref_awaddr)))) begin
      fail($sformatf("first read of frame %0d with a write outstanding", n));
    end
    if (!frame_uses_reference(n))
      fail($sformatf("read of 0x%0h in frame %0d without reference", addr, n));
    if (outside_buffer(frame_camera[n], frame_read_buffer[n], addr)) begin
      fail($sformatf("read of 0x%0h outside camera %0d buffer %0d", addr, frame_camera[n],
                     frame_read_buffer[n]));
    end
    if (tile_read.exists(longint'(addr))) fail($sformatf("tile 0x%0h read twice", addr));
    tile_read[longint'(addr)] = 1;
  endfunction

  // DENOISER MODEL: COLUMNS
  bit tile_bad[int];

  function automatic int mirror(input int row);
    if (row < 0) return 1;
    if (row >= int'(height)) return int'(height) - 2;
    return row;
  endfunction

  function automatic bit tile_falls_back(input int n, input int row, input int tile);
    int key;
    bit bad;
    key = row * 1024 + tile;
    if (tile_bad.exists(key)) return tile_bad[key];
    bad = read_error_at.exists(longint'(word_address(
        frame_camera[n], frame_read_buffer[n], 16 * tile, row)));
    for (int x = 16 * tile; x < 16 * tile + 16; x++) begin
      bad |= word_broken(read_word(n, x, row));
    end
    tile_bad[key] = bad;
    return bad;
  endfunction

  // CACHE READS OF A ROW
  // A stored row is read once by every output row whose three taps name it,
  // once only where the mirror names it twice. Its last read decides its count.
  function automatic int reads_of_row(input int row);
    int reads;
    reads = 0;
    for (int y = 0; y < int'(height); y++) begin
      if (mirror(y - 1) == row || y == row || mirror(y + 1) == row) reads++;
    end
    return reads;
  endfunction

  function automatic int read_index(input int row, input int output_row);
    int index;
    index = 0;
    for (int y = 0; y <= output_row; y++) begin
      if (mirror(y - 1) == row || y == row || mirror(y + 1) == row) index++;
    end
    return index;
  endfunction

  // PLANTED CACHE FLIPS
  // Each planted bit names its stored row and the read of that row at which it
  // lands. Two landed bits in one cache codeword make it uncorrectable.
  typedef struct {
    int unsigned bits;
    int land[2];
    bit late;  // second bit lands at the last read of its row
  } planted_word_t;

  planted_word_t planted[int];  // row * 4096 + x, for the frame being read
  planted_word_t planted_next[int];  // the same for the frame after it
  bit failed_seen[int];  // words seen failed in this frame, under random flips
  bit counted[int];  // words counted at their last read in this frame

  function automatic bit planted_failed(input int key, input int index);
    int landed;
    if (!planted.exists(key)) return 0;
    landed = 0;
    for (int flip = 0; flip < int'(planted[key].bits); flip++) begin
      landed += int'(planted[key].land[flip] <= index);
    end
    return landed >= 2;
  endfunction

  function automatic void check_column(input int n, input bit use_ref, input int y, input int beat,
                                       input ref_col_t column);
    int beats;
    beats = int'(width) / 2;
    if (column.mark.sof != (y == 0 && beat == 0) || column.mark.eol != (beat == beats - 1) ||
        column.mark.eof != (beat == beats - 1 && y == int'(height) - 1)) begin
      fail($sformatf("frame %0d column (%0d, %0d) has marks %b", n, beat, y, column.mark));
    end
    for (int k = 0; k < 3; k++) begin
      int row;
      int index;
      row   = mirror(y - 1 + k);
      index = read_index(row, y);
      for (int lane = 0; lane < 2; lane++) begin
        int x;
        int key;
        ref_word_t word;
        bit usable;
        bit tile_usable;
        bit cache_fail;
        bit seen_fail;
        x = 2 * beat + lane;
        key = row * 4096 + x;
        word = '0;
        tile_usable = 0;
        cache_fail = 0;
        if (use_ref) begin
          word = read_word(n, x, row);
          tile_usable = !tile_falls_back(n, row, x / 16);
          if (k == 1 && lane == 0 && beat % 8 == 0) fallback_expected += 32'(!tile_usable);
          cache_fail = planted_failed(key, index);
        end

        // Under random flips only the column tells which words failed. A word
        // that failed at one read holds its flips and fails at every later one.
        seen_fail = use_ref && flip_permille != 0 && word !== da_ref_pkg::FLAGGED_WORD &&
            column.word[k][lane] === da_ref_pkg::FLAGGED_WORD && column.usable[k][lane] === 1'b0;
        if (flip_permille != 0 && use_ref) begin
          if (!seen_fail && failed_seen.exists(key)) begin
            fail($sformatf("frame %0d row %0d pixel %0d failed at an earlier read, not at read %0d",
                           n, row, x, index));
          end
          if (seen_fail) failed_seen[key] = 1;
          cache_fail |= seen_fail;
        end

        // A word that the cache code cannot correct leaves as FLAGGED_WORD and is never usable.
        if (cache_fail) begin
          taps_flagged++;
          word = da_ref_pkg::FLAGGED_WORD;
        end
        usable = tile_usable && !cache_fail;
        if (column.word[k][lane] !== word || column.usable[k][lane] !== usable) begin
          fail($sformatf(
               "frame %0d beat %0d row %0d tap %0d lane %0d: word 0x%0h usable %0b, expected 0x%0h %0b",
               n,
               beat,
               y,
               k,
               lane,
               column.word[k][lane],
               column.usable[k][lane],
               word,
               usable
               ));
        end

        // Counted once, at the last read, outside fallback tiles.
        if (cache_fail && tile_usable && index == reads_of_row(row) && !counted.exists(key)) begin
          counted[key] = 1;
          cache_flagged_expected++;
          if (planted.exists(key) && planted[key].late && reads_of_row(row) == 3) late_counted++;
        end
      end
    end
  endfunction

  function automatic bit contains(input string text, input string part);
    for (int i = 0; i + part.len() <= text.len(); i++) begin
      if (text.substr(i, i + part.len() - 1) == part) return 1;
    end
    return 0;
  endfunction

  // Plants the flips of the next frame once every read of this frame is done.
  // Row r is the (r / 4 + 1)-th fill of its slot address in a frame, so each
  // flip waits for that many writes and then for its read.
  function automatic void plant_flips();
    int macro_width;
    int macro_depth;
    planted_next.delete();
    macro_width = 0;
    macro_depth = 0;
    for (int handle = 0; handle < dv_ram_count(); handle++) begin
      if (macro_width == 0 && contains(dv_ram_path(handle), "u_cache.gen_slot")) begin
        macro_width = dv_ram_width(handle);
        macro_depth = dv_ram_depth(handle);
      end
    end
    if (macro_width == 0) fail("no cache macro to plant flips in");
    for (int i = 0; i < int'(plant_count); i++) begin
      int row;
      int addr;
      int word;
      int key;
      int reads;
      int bit_index[2];
      planted_word_t plant;
      row = $urandom_range(int'(height) - 1);
      addr = $urandom_range(int'(width) / da_ref_pkg::WORDS_PER_BEAT - 1);
      word = $urandom_range(da_ref_pkg::WORDS_PER_BEAT - 1);
      key = row * 4096 + addr * da_ref_pkg::WORDS_PER_BEAT + word;
      if (planted_next.exists(key)) continue;
      reads = reads_of_row(row);
      plant.late = 0;
      case (i % 3)
        0: begin
          plant.bits = 1;
          plant.land[0] = $urandom_range(reads, 1);
          singles_planted++;
        end
        1: begin
          plant.bits = 2;
          plant.land[0] = $urandom_range(reads, 1);
          plant.land[1] = plant.land[0];
          doubles_planted++;
        end
        default: begin
          plant.bits = 2;
          plant.land[0] = 1;
          plant.land[1] = reads;
          plant.late = 1;
          late_planted++;
        end
      endcase
      bit_index[0] = $urandom_range(da_ref_pkg::CACHE_CODE_W - 1);
      do bit_index[1] = $urandom_range(da_ref_pkg::CACHE_CODE_W - 1);
      while (bit_index[1] == bit_index[0]);
      for (int flip = 0; flip < int'(plant.bits); flip++) begin
        int ram_bit;
        string path;
        ram_bit = word * da_ref_pkg::CACHE_CODE_W + bit_index[flip];
        path = $sformatf("u_cache.gen_slot[%0d].u_ram.gen_macros.gen_row[%0d].gen_column[%0d].",
                         row % da_ref_pkg::SLOTS, addr / macro_depth, ram_bit / macro_width);
        if (dv_ram_inject_after_reads(
                path, addr % macro_depth, ram_bit % macro_width, row / da_ref_pkg::SLOTS + 1,
                plant.land[flip] - 1
            ) != 1) begin
          fail($sformatf("planted flip at %s word %0d bit %0d not armed once", path,
                         addr % macro_depth, ram_bit % macro_width));
        end
        bits_planted++;
      end
      planted_next[key] = plant;
    end
  endfunction

  task automatic consume();
    longint unsigned last_take;
    longint unsigned row_start;
    last_take = 0;
    row_start = 0;
    for (int n = 0; n < int'(frames); n++) begin
      bit use_ref;
      use_ref = 0;
      for (int y = 0; y < int'(height); y++) begin
        for (int beat = 0; beat < int'(width) / 2; beat++) begin
          forever begin
            @(negedge clk);
            tnr_ref_col_ready = ($urandom_range(99) >= col_stall);
            if (tnr_ref_col_ready && ref_tnr_valid) break;
          end
          if (!(y == 0 && beat == 0) && !use_ref && col_stall == 0 && cycle != last_take + 1) begin
            fail($sformatf(
                 "frame %0d without reference: column gap of %0d cycles", n, cycle - last_take));
          end
          last_take = cycle;
          if (y == 0 && beat == 0) begin
            if (done_count < n)
              fail($sformatf("frame %0d columns before frame %0d is done", n, n - 1));
            use_ref = frame_uses_reference(n);
            if (frame_scrub_denied.exists(n) && frame_enable[n] && !frame_no_history[n]) begin
              frames_denied_by_scrub++;
            end
            count_camera_cases(n, use_ref);
            tile_bad.delete();
            failed_seen.delete();
            counted.delete();
            planted = planted_next;
            planted_next.delete();
          end
          if (use_ref && beat == 0 && y == 1) row_start = cycle;
          if (use_ref && beat == 0 && y == int'(height) - 1) begin
            row_cycles_sum += (cycle - row_start) / longint'(height - 2);
            row_cycles_frames++;
          end
          check_column(n, use_ref, y, beat, ref_tnr_col);
          columns_taken++;
        end
      end
      if (use_ref && tile_read.size() != width * height / 16) begin
        fail($sformatf(
             "frame %0d read %0d tiles, expected %0d", n, tile_read.size(), width * height / 16));
      end
      if (use_ref) begin
        reads_checked++;
        camera_reads[frame_camera[n]]++;
      end
      if (!use_ref && tile_read.size() != 0) fail($sformatf("frame %0d without reference read", n));
      tile_read.delete();
      read_error_at.delete();
      if (plant_count != 0 && n + 1 < int'(frames)) plant_flips();
      // The last count follows the last column by three cycles at most. The
      // column is taken at the edge after the loop ends, so ready drops later.
      if (strict_counts) begin
        @(negedge clk);
        tnr_ref_col_ready = 1'b0;
        repeat (3) @(negedge clk);
        if (cache_flagged_seen != cache_flagged_expected) begin
          fail($sformatf("frame %0d: %0d cache failures counted, %0d expected", n,
                         cache_flagged_seen, cache_flagged_expected));
        end
      end
      consumed_frames++;
      // The next frame's reads start only now, so every cached word draws its flips once.
      if (flip_permille != 0) dv_ram_next_frame();
    end
    @(negedge clk);
    tnr_ref_col_ready = 1'b0;
  endtask

  // DENOISER MODEL: NEW REFERENCE BEATS
  // The beat of an output beat follows its column, as in the denoiser.
  task automatic produce();
    longint unsigned index;
    index = 0;
    for (int n = 0; n < int'(frames); n++) begin
      for (int y = 0; y < int'(height); y++) begin
        for (int beat = 0; beat < int'(width) / 2; beat++) begin
          ref_beat_t next;
          do @(negedge clk); while (columns_taken <= index || chance(10 * beat_gap));
          next.mark.sof = (y == 0 && beat == 0);
          next.mark.eol = (beat == int'(width) / 2 - 1);
          next.mark.eof = next.mark.eol && (y == int'(height) - 1);
          next.stamp = next.mark.sof ? stamp_of(n) : stamp_t'($urandom);
          next.word[0] = reference_word(frame_uid[n], 2 * beat, y);
          next.word[1] = reference_word(frame_uid[n], 2 * beat + 1, y);
          tnr_ref_valid = 1'b1;
          tnr_ref_beat = next;
          while (!ref_tnr_ready) @(negedge clk);
          @(negedge clk);
          tnr_ref_valid = 1'b0;
          index++;
        end
      end
    end
  endtask

  // FRAME STARTS
  function automatic stamp_t stamp_of(input int n);
    stamp_t stamp;
    stamp = '0;
    stamp.camera = frame_camera[n][0];
    stamp.tag = 4'(frame_uid[n]);
    stamp.ctx = frame_ctx[n][0];
    stamp.bank = 5'($urandom);
    stamp.ref_read = frame_read_buffer[n][0];
    stamp.ref_write = frame_write_buffer[n][0];
    stamp.no_history = frame_no_history[n];
    return stamp;
  endfunction

  function automatic int unsigned camera_of(input int n);
    if (order == "random") return $urandom_range(1);
    return (order.getc(n % order.len()) == "B") ? 1 : 0;
  endfunction

  // Cases of the write-error rule that a run must reach: a frame that only
  // its camera's write error keeps from the reference, a frame that reads again
  // one frame later, and a frame that reads while the other camera's last
  // frame failed.
  function automatic void count_camera_cases(input int n, input bit use_ref);
    int previous;
    int other;
    previous = frame_previous[n];
    camera_frames[frame_camera[n]]++;
    if (frame_enable[n] && !frame_no_history[n] && previous >= 0 &&
        frame_write_error.exists(previous)) begin
      error_skips++;
    end
    if (use_ref && previous >= 0 && frame_previous[previous] >= 0 &&
        frame_write_error.exists(frame_previous[previous])) begin
      error_recoveries++;
    end
    other = -1;
    for (int k = n - 1; k >= 0; k--) begin
      if (frame_camera[k] != frame_camera[n]) begin
        other = k;
        break;
      end
    end
    if (use_ref && other >= 0 && frame_write_error.exists(other)) cross_uses++;
  endfunction

  task automatic announce();
    for (int n = 0; n < int'(frames); n++) begin
      do @(negedge clk);
      while (announced - done_count >= 2 || chance(100) || cycle < scrub_error_cycle + 4);
      frame_uid[n] = uid_next++;
      frame_ctx[n] = ctx_next;
      ctx_next ^= 1;
      frame_camera[n] = camera_of(n);
      frame_write_buffer[n] = camera_select[frame_camera[n]];
      frame_read_buffer[n] = !camera_select[frame_camera[n]];
      camera_select[frame_camera[n]] ^= 1'b1;
      frame_previous[n] = last_of_camera[frame_camera[n]];
      last_of_camera[frame_camera[n]] = n;
      frame_enable[n] = !chance(disable_permille) && (int'(frame_camera[n]) != disable_camera);
      frame_no_history[n] = (frame_previous[n] < 0) ||
          (frame_enable[n] != frame_enable[frame_previous[n]]);
      // The context takes the settings of its frame's camera.
      regs_tnr_cfg[frame_ctx[n]].enable = frame_enable[n];
      regs_tnr_cfg[frame_ctx[n]].ref_base[0] = base[frame_camera[n]][0];
      regs_tnr_cfg[frame_ctx[n]].ref_base[1] = base[frame_camera[n]][1];
      regs_tnr_cfg[frame_ctx[n]].ref_stride = 16'(stride[frame_camera[n]]);
      regs_ref_active_tnr[frame_camera[n]] = regs_tnr_cfg[frame_ctx[n]];
      ctrl_ref_scrub = scrub_enable && sweep_rule(n);
      ctrl_ref_scrub_buffer = !camera_select[1-frame_camera[n]];
      if (frame_scrub_denied_at_start(n)) frame_scrub_denied[n] = 1;
      if (ctrl_ref_scrub && !camera_flag(1 - int'(frame_camera[n]))) begin
        sweep_model_t sweep;
        sweep.frame = n;
        sweep.camera = 1 - int'(frame_camera[n]);
        sweep.buffer = ctrl_ref_scrub_buffer;
        sweep.issued = 0;
        sweep.bursts = height * bursts_per_row();
        if (sweeps.size() == 0 && scrub_plant != 0) plant_in_buffer(sweep.camera, sweep.buffer);
        sweeps.push_back(sweep);
        frame_sweeps[n] = 1;
        sweeps_requested++;
      end
      ctrl_ref_valid = 1'b1;
      ctrl_ref_stamp = stamp_of(n);
      @(negedge clk);
      ctrl_ref_valid = 1'b0;
      ctrl_ref_scrub = 1'b0;
      announced++;
    end
  endtask

  // The controller's part of the sweep rule: the frame before this one in the
  // session was of the same camera, and the other camera had a frame earlier,
  // whose active set has TNR enable set.
  function automatic bit sweep_rule(input int n);
    int other;
    if (n == 0 || frame_camera[n-1] != frame_camera[n]) return 0;
    other = last_of_camera[1-frame_camera[n]];
    return other >= 0 && frame_enable[other];
  endfunction

  // A frame whose camera failed a scrub write after its previous frame was done.
  function automatic bit frame_scrub_denied_at_start(input int n);
    return scrub_error_since[frame_camera[n]] && frame_previous[n] < int'(done_count);
  endfunction

  // SESSIONS
  bit [5:0] abort_stages = '0;  // AR waiting, R in a burst, AW waiting, W in a burst, B awaited,
                                // frame done just before

  task automatic clear_session();
    announced = 0;
    done_count = 0;
    consumed_frames = 0;
    columns_taken = 0;
    frame_uid.delete();
    frame_ctx.delete();
    frame_camera.delete();
    frame_read_buffer.delete();
    frame_write_buffer.delete();
    frame_previous.delete();
    last_of_camera = '{-1, -1};
    frame_enable.delete();
    frame_no_history.delete();
    frame_write_error.delete();
    writes_seen.delete();
    tile_read.delete();
    read_error_at.delete();
    frame_sweeps.delete();
    frame_sweep_ended.delete();
    frame_scrub_denied.delete();
    scrub_error_since = '{0, 0};
    sweeps.delete();
    scrub_expected.delete();
    scrub_error_burst.delete();
  endtask

  task automatic interrupt_session();
    tnr_ref_valid = 1'b0;
    tnr_ref_col_ready = 1'b0;
    ctrl_ref_valid = 1'b0;
    if (use_reset) begin
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      ctx_next = 0;
      camera_select = '{0, 0};
      return;
    end
    if (frames_in_flight_of_camera(0) && frames_in_flight_of_camera(1)) aborts_both_cameras++;
    if (sweeps.size() != 0 && sweeps[0].issued != 0) aborts_in_sweep++;
    abort_stages[0] |= m_ref_arvalid && !m_ref_arready;
    abort_stages[1] |= m_ref_rvalid && read_beat != 0;
    abort_stages[2] |= m_ref_awvalid && !m_ref_awready;
    abort_stages[3] |= w_in_burst;
    abort_stages[4] |= aw_accepted != b_sent;
    abort_stages[5] |= u_dut.write_frame_done;
    ctrl_all_abort = 1'b1;
    repeat ($urandom_range(200)) @(negedge clk);
    hold_ar = 0;
    hold_aw = 0;
    for (int wait_cycles = 0;; wait_cycles++) begin
      @(negedge clk);
      if (ref_ctrl_idle && read_queue.size() == 0 && b_queue.size() == 0 && aw_queue.size() == 0 &&
          !m_ref_bvalid && !m_ref_rvalid)
        break;
      if (wait_cycles == 20000) begin
        fail("no idle within 20,000 cycles of the abort");
        break;
      end
    end
    ctrl_all_abort = 1'b0;
  endtask

  function automatic bit frames_in_flight_of_camera(input int camera);
    for (int n = int'(done_count); n < int'(announced); n++) begin
      if (frame_camera[n] == camera) return 1;
    end
    return 0;
  endfunction

  // Each abort waits a while for one of the stages, in turn.
  function automatic bit stage_present(input int stage);
    case (stage)
      0: return m_ref_arvalid && !m_ref_arready;
      1: return m_ref_rvalid && read_beat != 0;
      2: return m_ref_awvalid && !m_ref_awready;
      3: return w_in_burst;
      4: return aw_accepted != b_sent;
      default: return u_dut.write_frame_done;
    endcase
  endfunction

  task automatic run_session(input bit interrupted, input int target_stage);
    clear_session();
    if (!interrupted) begin
      fork
        announce();
        consume();
        produce();
      join
      return;
    end
    fork
      begin : traffic
        fork
          announce();
          consume();
          produce();
        join
      end
      begin
        repeat ($urandom_range(frames * width * height, 100)) @(negedge clk);
        // Addresses are left waiting while traffic runs, so that the abort meets them.
        if (!use_reset) begin
          hold_ar = ($urandom_range(2) == 0) || (target_stage == 0);
          hold_aw = ($urandom_range(1) || (target_stage == 2)) && (target_stage != 5);
          repeat ($urandom_range(300)) @(negedge clk);
          for (
              int wait_cycles = 0; wait_cycles < 4000 && !stage_present(target_stage); wait_cycles++
          ) begin
            @(negedge clk);
          end
        end
      end
    join_any
    disable fork;
    interrupt_session();
  endtask

  // MAIN
  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("width=%d", width));
    void'($value$plusargs("height=%d", height));
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("sessions=%d", sessions));
    void'($value$plusargs("latency=%d", latency));
    void'($value$plusargs("rdelay=%d", r_delay));
    void'($value$plusargs("bdelay=%d", b_delay));
    void'($value$plusargs("arstall=%d", ar_stall));
    void'($value$plusargs("awstall=%d", aw_stall));
    void'($value$plusargs("wstall=%d", w_stall));
    void'($value$plusargs("colstall=%d", col_stall));
    void'($value$plusargs("beatgap=%d", beat_gap));
    void'($value$plusargs("readerr=%d", read_error_permille));
    void'($value$plusargs("writeerr=%d", write_error_permille));
    void'($value$plusargs("broken=%d", broken_permille));
    void'($value$plusargs("disable=%d", disable_permille));
    use_reset = $test$plusargs("reset");
    aw_waits_for_w = $test$plusargs("wfirst");
    expect_full_reads = $test$plusargs("fullreads");
    void'($value$plusargs("flips=%d", flip_permille));
    void'($value$plusargs("plant=%d", plant_count));
    void'($value$plusargs("order=%s", order));
    scrub_enable = $test$plusargs("scrub");
    expect_sweeps = $test$plusargs("sweeps");
    expect_rest_wait = $test$plusargs("restwait");
    void'($value$plusargs("scrubplant=%d", scrub_plant));
    void'($value$plusargs("scruberr=%d", scrub_write_error_permille));
    void'($value$plusargs("disablecamera=%d", disable_camera));
    void'($value$plusargs("rgap=%d", r_gap));
    begin
      string list;
      int value;
      value = -1;
      // frame numbers of a session, split by any other character
      if ($value$plusargs("errorframes=%s", list)) begin
        for (int i = 0; i <= list.len(); i++) begin
          if (i < list.len() && list.getc(i) >= "0" && list.getc(i) <= "9") begin
            value = (value < 0 ? 0 : 10 * value) + int'(list.getc(i) - "0");
          end else if (value >= 0) begin
            error_frame[value] = 1;
            value = -1;
          end
        end
      end
    end

    stride[0] = ((4 * width + 255) / 256) * 256 + 256;
    stride[1] = stride[0] + 256;
    base[0][0] = BASE_0;
    base[0][1] = BASE_0 + 40'(stride[0]) * 40'(height) + 40'h1_0000;
    base[1][0] = base[0][1] + 40'(stride[0]) * 40'(height) + 40'h20_0000;
    base[1][1] = base[1][0] + 40'(stride[1]) * 40'(height) + 40'h1_0000;
    for (int ctx = 0; ctx < 2; ctx++) begin
      regs_all_frame[ctx].width = COL_W'(width);
      regs_all_frame[ctx].height = ROW_W'(height);
      regs_all_frame[ctx].cfa = CFA_RGGB;
      regs_tnr_cfg[ctx] = '0;
      regs_tnr_cfg[ctx].enable = 1'b1;
      regs_tnr_cfg[ctx].hist_max = 3'd4;
      regs_tnr_cfg[ctx].ref_base[0] = base[0][0];
      regs_tnr_cfg[ctx].ref_base[1] = base[0][1];
      regs_tnr_cfg[ctx].ref_stride = 16'(stride[0]);
      regs_ref_active_frame[ctx] = regs_all_frame[ctx];
      regs_ref_active_tnr[ctx] = regs_tnr_cfg[ctx];
    end
    strict_counts = (sessions == 1);
    // Planted flips wait for the fills of the next frame, which must read.
    if (plant_count != 0 && (sessions != 1 || disable_permille != 0 || write_error_permille != 0 ||
                             error_frame.size() != 0 || order != "A")) begin
      $fatal(1, "tb_ref: planted flips need one session and frames that all read");
    end

    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // Flips in the cache RAMs only, one draw per stored word and frame.
    // Random draws go per cache codeword, which the slot RAMs split over macros.
    if (flip_permille != 0) begin
      dv_ram_stored_words("u_cache", da_ref_pkg::CACHE_W, da_ref_pkg::CACHE_CODE_W);
      dv_ram_select("u_cache");
      dv_ram_inject_random(longint'(seed), real'(flip_permille) / 1000.0,
                           real'(flip_permille) / 4000.0);
    end

    for (int session = 0; session < int'(sessions); session++) begin
      run_session(session != int'(sessions) - 1, session % 6);
    end
    repeat (b_delay + 20) @(negedge clk);

    // SUMMARY
    if (!ref_ctrl_idle) fail("not idle at the end");
    if (reads_peak > REF_READS_MAX) fail($sformatf("%0d reads outstanding", reads_peak));
    if (expect_full_reads && reads_peak != REF_READS_MAX) begin
      fail($sformatf("read limit not reached, peak %0d", reads_peak));
    end
    if (scrub_reads_peak > da_ref_pkg::SCRUB_READS_MAX) begin
      fail($sformatf("%0d scrub reads outstanding", scrub_reads_peak));
    end
    if (scrub_read_error_seen != scrub_read_errors_injected) begin
      fail($sformatf("%0d scrub read error events, %0d bursts injected", scrub_read_error_seen,
                     scrub_read_errors_injected));
    end
    if (scrub_write_error_seen != scrub_write_errors_injected) begin
      fail($sformatf("%0d scrub write error events, %0d injected", scrub_write_error_seen,
                     scrub_write_errors_injected));
    end
    if (scrub_corrected_seen != scrub_corrected_sent ||
        (strict_counts && scrub_corrected_seen != scrub_corrected_expected)) begin
      fail($sformatf("%0d corrected words counted, %0d sent, %0d expected", scrub_corrected_seen,
                     scrub_corrected_sent, scrub_corrected_expected));
    end
    if (scrub_enable) begin
      $display("tb_ref: %0d sweeps accepted, %0d done, %0d dropped, peak scrub reads %0d",
               sweeps_requested, sweeps_done_seen, sweeps_dropped, scrub_reads_peak);
      $display("tb_ref: %0d flips planted, %0d scrub bursts written, %0d words written back",
               flips_planted, scrub_bursts_written, flips_corrected);
      $display("tb_ref: scrub events corrected %0d, read error %0d, write error %0d",
               scrub_corrected_seen, scrub_read_error_seen, scrub_write_error_seen);
      if (sweep_cycles != 0) begin
        $display("tb_ref: sweep rate %0.2f bytes per cycle", real'(sweep_bytes) / real'(sweep_cycles));
      end
      $display("tb_ref: %0d sweeps outlasted the columns of their frame", done_waits);
      if (expect_sweeps && sweeps_done_seen == 0) fail("no sweep completed");
      if (expect_rest_wait && done_waits == 0) fail("no frame waited for its sweep");
      if (frames_denied_by_scrub != 0 || scrub_write_error_permille != 0) begin
        $display("tb_ref: %0d frames kept from the reference by a scrub write error",
                 frames_denied_by_scrub);
      end
      if (scrub_write_error_permille != 0 && frames_denied_by_scrub == 0) begin
        fail("no frame lost the reference to a scrub write error");
      end
      if (!expect_sweeps && sweeps_requested != 0) fail("a sweep was started");
      if (scrub_plant != 0 && (flips_planted == 0 || scrub_corrected_seen == 0)) begin
        fail("no planted flip was written back");
      end
      if (scrub_write_error_permille != 0 && scrub_write_errors_injected == 0) begin
        fail("no scrub write error injected");
      end
      if (sessions > 1 && !use_reset) begin
        $display("tb_ref: %0d aborts during a sweep", aborts_in_sweep);
        if (aborts_in_sweep == 0) fail("no abort met a running sweep");
      end
    end
    if (read_error_seen != read_errors_injected) begin
      fail($sformatf(
           "%0d read error events, %0d bursts injected", read_error_seen, read_errors_injected));
    end
    if (!use_reset && write_error_seen != write_errors_injected) begin
      fail($sformatf("%0d write error events, %0d injected", write_error_seen, write_errors_injected
           ));
    end
    if (strict_counts && fallback_seen != fallback_expected) begin
      fail($sformatf("%0d fallback events, %0d expected", fallback_seen, fallback_expected));
    end
    if (sessions > 1 && !use_reset) begin
      $display("tb_ref: abort stages hit %b (done, B wait, W burst, AW wait, R burst, AR wait)",
               abort_stages);
      if (abort_stages != '1) fail("an abort stage was never hit");
    end
    $display("tb_ref: %0d x %0d, %0d frames done and checked, %0d with reads, peak reads %0d",
             width, height, frames_checked, reads_checked, reads_peak);
    if (order != "A") begin
      $display("tb_ref: order %s, frames per camera %0d and %0d, with reads %0d and %0d", order,
               camera_frames[0], camera_frames[1], camera_reads[0], camera_reads[1]);
      if ((camera_reads[0] == 0 && disable_camera != 0) || (camera_reads[1] == 0 && disable_camera != 1))
        fail("a camera never read its reference");
    end
    if (error_frame.size() != 0 || write_error_permille != 0) begin
      $display("tb_ref: %0d error frames, %0d frames kept from the reference, %0d read again, %0d read beside the other camera's error",
               error_frames_injected, error_skips, error_recoveries, cross_uses);
    end
    if (error_frame.size() != 0) begin
      if (error_frames_injected == 0 || error_skips == 0 || error_recoveries == 0) begin
        fail("the write-error cases were not reached");
      end
      if (order != "A" && cross_uses == 0) fail("no frame read beside the other camera's error");
    end
    if (sessions > 1 && !use_reset && order != "A") begin
      $display("tb_ref: %0d aborts with frames of both cameras in flight", aborts_both_cameras);
      if (aborts_both_cameras == 0) fail("no abort met frames of both cameras");
    end
    if (flip_permille != 0) begin
      $display("tb_ref: %0d cache bits flipped, %0d single and %0d double, %0d taps flagged",
               dv_ram_flipped_bits(), dv_ram_single_flips(), dv_ram_double_flips(), taps_flagged);
      if (dv_ram_flipped_bits() == 0) fail("no bit flipped in the cache");
    end
    if (plant_count != 0) begin
      $display("tb_ref: %0d single, %0d double and %0d late double words planted, %0d of %0d bits",
               singles_planted, doubles_planted, late_planted, dv_ram_flipped_bits(), bits_planted);
      $display("tb_ref: %0d taps flagged, %0d late doubles counted after their centre read",
               taps_flagged, late_counted);
      if (dv_ram_flipped_bits() != longint'(bits_planted) || dv_ram_placed_waiting() != 0 ||
          dv_ram_placed_dropped() != 0) begin
        fail($sformatf("planted flips: %0d landed, %0d waiting, %0d dropped, %0d planted",
                       dv_ram_flipped_bits(), dv_ram_placed_waiting(), dv_ram_placed_dropped(),
                       bits_planted));
      end
      if (doubles_planted == 0 || taps_flagged == 0) fail("no double flip reached a column");
      if (late_counted == 0) fail("no late double counted at its top-row read");
    end
    if (strict_counts && cache_flagged_seen != cache_flagged_expected) begin
      fail($sformatf("%0d cache failures counted, %0d expected", cache_flagged_seen,
                     cache_flagged_expected));
    end
    if (row_cycles_frames != 0) begin
      $display("tb_ref: %0d cycles per output row in frames with reads",
               row_cycles_sum / row_cycles_frames);
    end
    $display("tb_ref: events fallback %0d, read error %0d, write error %0d, cache failures %0d",
             fallback_seen, read_error_seen, write_error_seen, cache_flagged_seen);
    if (errors != 0) $fatal(1, "tb_ref: FAILED with %0d errors", errors);
    $display("tb_ref: PASSED");
    $finish;
  end

  // WATCHDOG
  // A hung unit stops every handshake, so the run ends a few thousand cycles after a hang
  // rather than at the end of the whole run's time budget.
  localparam int unsigned STALL_LIMIT = 5000;

  longint unsigned last_handshake = 0;

  always @(posedge clk) begin
    if (!rst_n || ctrl_ref_valid || (ref_tnr_valid && tnr_ref_col_ready)
        || (tnr_ref_valid && ref_tnr_ready) || (m_ref_awvalid && m_ref_awready)
        || (m_ref_wvalid && m_ref_wready) || (m_ref_bvalid && m_ref_bready)
        || (m_ref_arvalid && m_ref_arready) || (m_ref_rvalid && m_ref_rready)) begin
      last_handshake <= cycle;
    end else if (cycle - last_handshake > STALL_LIMIT) begin
      $fatal(1, "tb_ref: no handshake on any port since cycle %0d", last_handshake);
    end
  end

  initial begin
    #200_000_000;
    $fatal(1, "tb_ref: timeout");
  end

endmodule

// Bus rules on the reference master.
bind da_ref_dma da_axi_read_checker #(
    .ADDR_W(da_ref_pkg::ADDR_W),
    .DATA_W(da_ref_pkg::DATA_W)
) u_read_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .arid   (m_ref_arid),
    .araddr (m_ref_araddr),
    .arlen  (m_ref_arlen),
    .arsize (m_ref_arsize),
    .arburst(m_ref_arburst),
    .arlock (m_ref_arlock),
    .arcache(m_ref_arcache),
    .arprot (m_ref_arprot),
    .arqos  (m_ref_arqos),
    .arvalid(m_ref_arvalid),
    .arready(m_ref_arready),
    .rvalid (m_ref_rvalid),
    .rready (m_ref_rready),
    .rlast  (m_ref_rlast)
);

bind da_ref_dma da_axi_write_checker #(
    .ADDR_W         (da_ref_pkg::ADDR_W),
    .DATA_W         (da_ref_pkg::DATA_W),
    .MAX_OUTSTANDING(da_ref_pkg::WRITE_ORDER_MAX)
) u_write_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .awid   (m_ref_awid),
    .awaddr (m_ref_awaddr),
    .awlen  (m_ref_awlen),
    .awsize (m_ref_awsize),
    .awburst(m_ref_awburst),
    .awlock (m_ref_awlock),
    .awcache(m_ref_awcache),
    .awprot (m_ref_awprot),
    .awqos  (m_ref_awqos),
    .awvalid(m_ref_awvalid),
    .awready(m_ref_awready),
    .wdata  (m_ref_wdata),
    // Scrub beats strobe corrected words only; the reference checker checks them word by word.
    .wstrb  ((m_ref_wstrb != '0) ? {da_ref_pkg::STRB_W{1'b1}} : '0),
    .wlast  (m_ref_wlast),
    .wvalid (m_ref_wvalid),
    .wready (m_ref_wready),
    .bid    (m_ref_bid),
    .bvalid (m_ref_bvalid),
    .bready (m_ref_bready)
);
