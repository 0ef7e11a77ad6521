// Cover points of the test plan, counted by the simulator's user coverage.
module tb_cover
  import da_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // INPUT STREAM
    input logic [31:0] s_axis_tdata,
    input logic [TUSER_W-1:0] s_axis_tuser,
    input logic        s_axis_tlast,
    input logic        s_axis_tvalid,
    input logic        s_axis_tready,

    // OUTPUT MASTER
    input logic [ 39:0] m_out_awaddr,
    input logic         m_out_awvalid,
    input logic         m_out_awready,
    input logic [ 15:0] m_out_wstrb,
    input logic         m_out_wvalid,
    input logic         m_out_wready,
    input logic         m_out_wlast,
    input logic [  1:0] m_out_bresp,
    input logic         m_out_bvalid,
    input logic         m_out_bready,

    // REFERENCE MASTER
    input logic         m_ref_awvalid,
    input logic         m_ref_awready,
    input logic         m_ref_wvalid,
    input logic         m_ref_wready,
    input logic         m_ref_wlast,
    input logic         m_ref_bvalid,
    input logic         m_ref_bready,
    input logic [  1:0] m_ref_bresp,
    input logic         m_ref_arvalid,
    input logic         m_ref_arready,
    input logic         m_ref_rvalid,
    input logic         m_ref_rready,
    input logic         m_ref_rlast,
    input logic [  1:0] m_ref_rresp,
    input logic [127:0] m_ref_rdata,

    // REGISTER PORT
    input logic [16:0] apb_paddr,
    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [31:0] apb_pwdata,
    input logic        apb_pready,
    input logic        apb_pslverr,

    // UNIT BOUNDARIES
    input logic                  ctrl_all_abort,
    input fault_t                align_ctrl_fault,
    input logic                  align_ctrl_frame_start,
    input logic                  align_ctrl_frame_accept,
    input logic                  align_fe_valid,
    input logic                  fe_align_ready,
    input raw_beat_t            align_fe_beat,
    input logic [da_align_pkg::SLOTS-1:0] align_pool_free,
    input logic                  align_pool_reserved,
    input logic                  merge_tnr_valid,
    input logic                  tnr_merge_ready,
    input hdr_beat_t             merge_tnr_beat,
    input event_count_t          merge_regs_ghost,
    input logic                  ref_tnr_valid,
    input logic                  tnr_ref_col_ready,
    input ref_col_t              ref_tnr_col,
    input logic                  ctrl_ref_valid,
    input stamp_t                ctrl_ref_stamp,
    input frame_cfg_t      [1:0] regs_all_frame,
    input align_cfg_t      [1:0] regs_align_cfg,
    input tnr_cfg_t        [1:0] regs_tnr_cfg,
    input fe_cfg_t         [1:0] regs_fe_cfg,
    input out_cfg_t        [1:0] regs_out_cfg,
    input logic                  tone_stats_valid,
    input rgb_beat_t             tone_stats_beat,
    input logic                  out_ctrl_sof_passed,
    input logic                  ctrl_stats_frame_done,
    input logic                  ref_ctrl_frame_done,
    input fault_t                out_ctrl_timeout_fault,
    input fault_t                ref_ctrl_timeout_fault,

    // REST SCRUB AND TABLE SCRUB
    input logic                  ctrl_ref_scrub,
    input logic        [CAMERAS-1:0] ref_regs_scrubbing,
    input ref_dma_events_t       ref_regs_events,
    input logic                  lsc_scrub_cancelled
);

  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] RESP_DECERR = 2'd3;
  localparam int unsigned HEAD_CODE_W = 11;
  // Columns of m[0] to m[10] and h[0] to h[2], row E in bit 0
  localparam logic [6:0] REF_COLUMNS[14] = '{
      7'h0d, 7'h26, 7'h31, 7'h2a, 7'h45, 7'h4a, 7'h19, 7'h52, 7'h61, 7'h1a, 7'h15, 7'h64, 7'h54, 7'h38
  };

  typedef enum logic [1:0] {
    STAGE_NONE,
    STAGE_BEFORE_OUTPUT,
    STAGE_MID_FRAME,
    STAGE_FLUSH_ROWS
  } frame_stage_e;

  // REFERENCE WORD CHECKS
  // An independent decode of the reference word, from the word formats of the specification.
  function automatic logic secded_bad(input logic [15:0] code, input int unsigned width);
    logic [3:0] syndrome;
    logic parity;
    syndrome = '0;
    parity   = code[0];
    for (int unsigned position = 1; position < width; position++) begin
      if (code[position]) syndrome ^= 4'(position);
      parity ^= code[position];
    end
    return !((syndrome == 0 && !parity) || (parity && 32'(syndrome) < width));
  endfunction

  function automatic logic word_broken(input ref_word_t word);
    logic [15:0] head;
    head = '0;
    for (int unsigned bit_index = 0; bit_index < HEAD_CODE_W; bit_index++) begin
      head[bit_index] = word[2*bit_index];
    end
    return secded_bad(head, HEAD_CODE_W);
  endfunction

  // Rows E, O and 0 to 4 of the mantissa-and-history code, each the XOR of its marked bits
  function automatic logic word_flagged(input ref_word_t word);
    logic [10:0] mantissa;
    logic [ 2:0] history;
    logic [ 6:0] rows;
    for (int unsigned index = 0; index < 11; index++) begin
      mantissa[index] = word[(index % 2) != 0 ? 4 * (index / 2) + 3 : 4 * (index / 2) + 1];
    end
    history = word[26:24];
    rows[0] = word[23] ^ mantissa[0] ^ mantissa[2] ^ mantissa[4] ^ mantissa[6] ^ mantissa[8] ^ mantissa[10];
    rows[1] = word[22] ^ mantissa[1] ^ mantissa[3] ^ mantissa[5] ^ mantissa[7] ^ mantissa[9];
    rows[2] = word[27] ^ mantissa[0] ^ mantissa[1] ^ mantissa[4] ^ mantissa[10] ^ history[0] ^ history[1];
    rows[3] = word[28] ^ mantissa[0] ^ mantissa[3] ^ mantissa[5] ^ mantissa[6] ^ mantissa[9] ^ history[2];
    rows[4] = word[29] ^ mantissa[2] ^ mantissa[6] ^ mantissa[7] ^ mantissa[9] ^ mantissa[10] ^ history[1] ^ history[2];
    rows[5] = word[30] ^ mantissa[1] ^ mantissa[2] ^ mantissa[3] ^ mantissa[8] ^ history[0] ^ history[2];
    rows[6] = word[31] ^ mantissa[4] ^ mantissa[5] ^ mantissa[7] ^ mantissa[8] ^ history[0] ^ history[1];
    if (rows == '0 || $onehot(rows)) return 1'b0;
    foreach (REF_COLUMNS[index]) if (rows == REF_COLUMNS[index]) return 1'b0;
    return 1'b1;
  endfunction

  // Histogram bin of the statistics chapter
  function automatic logic [7:0] hist_bin(input rgb_lin_t px);
    logic [19:0] luma;
    logic [27:0] sum;
    int unsigned lead;
    sum  = 28'(px.r) + 28'(px.g) * 2 + 28'(px.b);
    luma = 20'(sum >> 8);
    if (luma < 32) return 8'(luma >> 1);
    lead = 5;
    for (int unsigned position = 5; position < 20; position++) begin
      if (luma[position]) lead = position;
    end
    return 8'(16 * (lead - 4) + ((luma >> (lead - 4)) & 20'd15));
  endfunction

  // STREAM STATE
  logic       beat_taken;
  logic       line_open;
  logic [5:0] exposure0_lines;
  logic       exposure1_seen;
  logic       exposure2_seen;
  logic [5:0] lag;
  logic [1:0] last_exposure;
  logic [4:0] stagger_d2;

  assign beat_taken = s_axis_tvalid && s_axis_tready;
  assign lag = exposure0_lines - 6'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_open       <= 1'b0;
      exposure0_lines <= '0;
      exposure1_seen  <= 1'b0;
      exposure2_seen  <= 1'b0;
      last_exposure   <= '0;
      stagger_d2      <= '0;
    end else if (beat_taken) begin
      line_open     <= !s_axis_tlast;
      last_exposure <= s_axis_tuser[2:1];
      if (s_axis_tuser[0]) begin
        exposure0_lines <= 6'd1;
        exposure1_seen  <= 1'b0;
        exposure2_seen  <= 1'b0;
      end else if (!line_open) begin
        if (s_axis_tuser[2:1] == 2'd0 && exposure0_lines != '1) exposure0_lines <= exposure0_lines + 6'd1;
        if (s_axis_tuser[2:1] == 2'd1) exposure1_seen <= 1'b1;
        if (s_axis_tuser[2:1] == 2'd2) begin
          exposure2_seen <= 1'b1;
          if (!exposure2_seen) stagger_d2 <= 5'(lag);
        end
      end
    end
  end

  // STAGGER
  // The lag not being measured is set to the all-ones value, which no bin holds.
  logic [5:0] lag_d1;
  logic [5:0] lag_d2;

  covergroup cg_stagger;
    cp_d1: coverpoint lag_d1 {
      bins zero = {0};
      bins max = {16};
    }
    cp_d2: coverpoint lag_d2 {
      bins zero = {0};
      bins max = {16};
    }
  endgroup
  cg_stagger stagger_points = new();

  always_ff @(posedge clk) begin
    if (rst_n && beat_taken && !line_open && !s_axis_tuser[0]) begin
      if (s_axis_tuser[2:1] == 2'd1 && !exposure1_seen) begin
        lag_d1 = lag;
        lag_d2 = '1;
        stagger_points.sample();
      end
      if (s_axis_tuser[2:1] == 2'd2 && !exposure2_seen) begin
        lag_d1 = '1;
        lag_d2 = lag;
        stagger_points.sample();
      end
    end
  end

  // STREAM FAULTS
  // A late short exposure shows as a LINE_ORDER fault that expected exposure 2 at a line of
  // another exposure.
  logic late_short;

  covergroup cg_stream_fault;
    cp_cause: coverpoint align_ctrl_fault.cause {
      bins line_length = {CAUSE_LINE_LENGTH};
      bins line_order = {CAUSE_LINE_ORDER};
      bins exposure_index = {CAUSE_EXPOSURE_INDEX};
      bins frame_start = {CAUSE_FRAME_START};
      bins beat_gap = {CAUSE_BEAT_GAP};
      bins pool_overflow = {CAUSE_POOL_OVERFLOW};
    }
    cp_exposure: coverpoint align_ctrl_fault.exposure {
      bins exposure[] = {[0 : 3]};
    }
    cause_exposure: cross cp_cause, cp_exposure;
    cp_short_beyond_stagger: coverpoint late_short {
      bins seen = {1'b1};
    }
  endgroup
  cg_stream_fault stream_fault_points = new();

  always_ff @(posedge clk) begin
    if (rst_n && align_ctrl_fault.valid) begin
      late_short = align_ctrl_fault.cause == CAUSE_LINE_ORDER && align_ctrl_fault.exposure == 2'd2
                   && last_exposure != 2'd2;
      stream_fault_points.sample();
    end
  end

  // FRAME PROGRESS
  // Counts since the last abort: accepted starts, output starts, aligner ends and frame-done
  // events. The oldest frame in flight is frame number frames_done.
  logic [7:0] frames_accepted;
  logic [7:0] frames_output;
  logic [7:0] frames_read;
  logic [7:0] frames_done;
  logic       abort_seen;
  logic [7:0] out_bursts_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_accepted <= '0;
      frames_output   <= '0;
      frames_read     <= '0;
      frames_done     <= '0;
      abort_seen      <= 1'b0;
    end else if (ctrl_all_abort) begin
      frames_accepted <= '0;
      frames_output   <= '0;
      frames_read     <= '0;
      frames_done     <= '0;
      abort_seen      <= 1'b1;
    end else begin
      if (align_ctrl_frame_start && align_ctrl_frame_accept) frames_accepted <= frames_accepted + 8'd1;
      if (out_ctrl_sof_passed) frames_output <= frames_output + 8'd1;
      if (align_fe_valid && fe_align_ready && align_fe_beat.mark.eof) frames_read <= frames_read + 8'd1;
      if (ctrl_stats_frame_done) frames_done <= frames_done + 8'd1;
    end
  end

  // Write bursts of m_out with an address issued and no B response yet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_bursts_open <= '0;
    end else begin
      out_bursts_open <= out_bursts_open + 8'(m_out_awvalid && m_out_awready)
                         - 8'(m_out_bvalid && m_out_bready);
    end
  end

  // REFERENCE BURSTS
  logic [7:0] ref_reads_open;
  logic [7:0] ref_addresses;
  logic [7:0] ref_last_beats;
  logic [7:0] ref_responses;
  logic       ref_w_mid_burst;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_reads_open  <= '0;
      ref_addresses   <= '0;
      ref_last_beats  <= '0;
      ref_responses   <= '0;
      ref_w_mid_burst <= 1'b0;
    end else begin
      ref_reads_open <= ref_reads_open + 8'(m_ref_arvalid && m_ref_arready)
                        - 8'(m_ref_rvalid && m_ref_rready && m_ref_rlast);
      ref_addresses  <= ref_addresses + 8'(m_ref_awvalid && m_ref_awready);
      ref_last_beats <= ref_last_beats + 8'(m_ref_wvalid && m_ref_wready && m_ref_wlast);
      ref_responses  <= ref_responses + 8'(m_ref_bvalid && m_ref_bready);
      if (m_ref_wvalid && m_ref_wready) ref_w_mid_burst <= !m_ref_wlast;
    end
  end

  // ABORTS
  logic         abort_previous;
  frame_stage_e abort_stage;
  logic         abort_out_writes;
  logic         abort_ar_waiting;
  logic         abort_r_in_flight;
  logic         abort_aw_waiting;
  logic         abort_w_in_flight;
  logic         abort_b_owed;

  covergroup cg_abort;
    cp_frame_stage: coverpoint abort_stage {
      bins before_output = {STAGE_BEFORE_OUTPUT};
      bins mid_frame = {STAGE_MID_FRAME};
      bins flush_rows = {STAGE_FLUSH_ROWS};
    }
    cp_out_writes_outstanding: coverpoint abort_out_writes {bins seen = {1'b1};}
    cp_ref_ar_waiting: coverpoint abort_ar_waiting {bins seen = {1'b1};}
    cp_ref_r_in_flight: coverpoint abort_r_in_flight {bins seen = {1'b1};}
    cp_ref_aw_waiting: coverpoint abort_aw_waiting {bins seen = {1'b1};}
    cp_ref_w_in_flight: coverpoint abort_w_in_flight {bins seen = {1'b1};}
    cp_ref_b_owed: coverpoint abort_b_owed {bins seen = {1'b1};}
  endgroup
  cg_abort abort_points = new();

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) abort_previous <= 1'b0;
    else abort_previous <= ctrl_all_abort;
  end

  always_ff @(posedge clk) begin
    if (rst_n && ctrl_all_abort && !abort_previous) begin
      if (frames_accepted == frames_done) abort_stage = STAGE_NONE;
      else if (frames_output == frames_done) abort_stage = STAGE_BEFORE_OUTPUT;
      else if (frames_read == frames_done) abort_stage = STAGE_MID_FRAME;
      else abort_stage = STAGE_FLUSH_ROWS;
      abort_out_writes  = out_bursts_open != 0;
      abort_ar_waiting  = m_ref_arvalid && !m_ref_arready;
      abort_r_in_flight = ref_reads_open != 0;
      abort_aw_waiting  = m_ref_awvalid && !m_ref_awready;
      abort_w_in_flight = ref_w_mid_burst || ref_addresses != ref_last_beats;
      abort_b_owed      = (ref_addresses != ref_responses) && (ref_last_beats != ref_responses);
      abort_points.sample();
    end
  end

  // REFERENCE FALLBACK
  logic burst_slverr;
  logic burst_decerr;
  logic burst_broken;
  logic burst_flagged;
  logic beat_broken;
  logic beat_flagged;

  always_comb begin
    beat_broken  = 1'b0;
    beat_flagged = 1'b0;
    for (int unsigned word = 0; word < 4; word++) begin
      beat_broken  |= word_broken(m_ref_rdata[32*word+:32]);
      beat_flagged |= word_flagged(m_ref_rdata[32*word+:32]);
    end
  end

  covergroup cg_ref_burst;
    cp_slverr: coverpoint burst_slverr {bins seen = {1'b1};}
    cp_decerr: coverpoint burst_decerr {bins seen = {1'b1};}
    cp_broken_word: coverpoint burst_broken {bins seen = {1'b1};}
    cp_flagged_word: coverpoint burst_flagged {bins seen = {1'b1};}
  endgroup
  cg_ref_burst ref_burst_points = new();

  logic burst_slverr_q;
  logic burst_decerr_q;
  logic burst_broken_q;
  logic burst_flagged_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_slverr_q  <= 1'b0;
      burst_decerr_q  <= 1'b0;
      burst_broken_q  <= 1'b0;
      burst_flagged_q <= 1'b0;
    end else if (m_ref_rvalid && m_ref_rready) begin
      burst_slverr  = burst_slverr_q || m_ref_rresp == RESP_SLVERR;
      burst_decerr  = burst_decerr_q || m_ref_rresp == RESP_DECERR;
      burst_broken  = burst_broken_q || beat_broken;
      burst_flagged = burst_flagged_q || beat_flagged;
      if (m_ref_rlast && !ctrl_all_abort) ref_burst_points.sample();
      burst_slverr_q  <= burst_slverr && !m_ref_rlast;
      burst_decerr_q  <= burst_decerr && !m_ref_rlast;
      burst_broken_q  <= burst_broken && !m_ref_rlast;
      burst_flagged_q <= burst_flagged && !m_ref_rlast;
    end
  end

  // Columns at the frame edge: first row, first and last column of a row
  logic       column_taken;
  logic       column_row0;
  logic       column_first;
  logic       column_edge;
  logic       column_mixed;
  logic       column_flagged;
  logic       edge_fallback;
  logic       edge_flagged;

  assign column_taken = ref_tnr_valid && tnr_ref_col_ready;
  assign column_edge  = ref_tnr_col.mark.sof || column_row0 || column_first || ref_tnr_col.mark.eol;
  assign column_mixed = ref_tnr_col.usable != '0 && ref_tnr_col.usable != '1;

  always_comb begin
    column_flagged = 1'b0;
    for (int unsigned row = 0; row < REF_ROWS; row++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        column_flagged |= ref_tnr_col.usable[row][lane] && word_flagged(ref_tnr_col.word[row][lane]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_row0  <= 1'b0;
      column_first <= 1'b0;
    end else if (ctrl_all_abort) begin
      column_row0  <= 1'b0;
      column_first <= 1'b0;
    end else if (column_taken) begin
      if (ref_tnr_col.mark.sof) column_row0 <= 1'b1;
      if (ref_tnr_col.mark.eol) column_row0 <= 1'b0;
      column_first <= ref_tnr_col.mark.eol;
    end
  end

  covergroup cg_ref_edge;
    cp_fallback_tile_at_edge: coverpoint edge_fallback {bins seen = {1'b1};}
    cp_flagged_word_at_edge: coverpoint edge_flagged {bins seen = {1'b1};}
  endgroup
  cg_ref_edge ref_edge_points = new();

  always_ff @(posedge clk) begin
    if (rst_n && column_taken && column_edge && !ctrl_all_abort) begin
      edge_fallback = column_mixed;
      edge_flagged  = column_flagged;
      ref_edge_points.sample();
    end
  end

  // HISTOGRAM
  logic pair_one_bin;

  covergroup cg_histogram;
    cp_both_pixels_one_bin: coverpoint pair_one_bin {bins seen = {1'b1};}
  endgroup
  cg_histogram histogram_points = new();

  always_ff @(posedge clk) begin
    if (rst_n && tone_stats_valid) begin
      pair_one_bin = hist_bin(tone_stats_beat.px[0]) == hist_bin(tone_stats_beat.px[1]);
      histogram_points.sample();
    end
  end

  // BUS TIMEOUTS
  covergroup cg_bus_timeout_out;
    cp_channel: coverpoint out_ctrl_timeout_fault.line {
      bins aw = {0};
      bins w = {1};
      bins b = {2};
    }
  endgroup
  cg_bus_timeout_out bus_timeout_out_points = new();

  covergroup cg_bus_timeout_ref;
    cp_channel: coverpoint ref_ctrl_timeout_fault.line {
      bins aw = {0};
      bins w = {1};
      bins b = {2};
      bins ar = {3};
      bins r = {4};
    }
  endgroup
  cg_bus_timeout_ref bus_timeout_ref_points = new();

  always_ff @(posedge clk) begin
    if (rst_n && out_ctrl_timeout_fault.valid) bus_timeout_out_points.sample();
    if (rst_n && ref_ctrl_timeout_fault.valid) bus_timeout_ref_points.sample();
  end

  // FRAME SETTINGS
  // Sampled a few cycles after the start pulse, when the context that the start filled holds.
  localparam int unsigned SETTLE_CYCLES = 4;

  logic [SETTLE_CYCLES-1:0] start_delay;
  stamp_t                   start_stamp;
  logic                     start_seen;
  frame_cfg_t               previous_frame;
  align_cfg_t               previous_align;
  logic                     previous_tnr;
  logic [TABLES-1:0]        previous_bank;
  logic                     start_after_abort;
  logic                     size_change;
  logic                     stagger_change;
  logic                     tnr_change;
  logic                     bank_change;
  logic                     context_index;
  logic                     no_history_after_abort;
  frame_cfg_t               start_frame;

  assign start_frame = regs_all_frame[start_stamp.ctx];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_delay <= '0;
      start_stamp <= '0;
    end else begin
      start_delay <= {start_delay[SETTLE_CYCLES-2:0], ctrl_ref_valid};
      if (ctrl_ref_valid) start_stamp <= ctrl_ref_stamp;
    end
  end

  covergroup cg_settings;
    cp_context: coverpoint context_index {bins context_index[] = {0, 1};}
    cp_size_change: coverpoint size_change {bins seen = {1'b1};}
    cp_stagger_change: coverpoint stagger_change {bins seen = {1'b1};}
    cp_tnr_enable_change: coverpoint tnr_change {bins seen = {1'b1};}
    cp_table_bank_change: coverpoint bank_change {bins seen = {1'b1};}
    cp_no_history_after_abort: coverpoint no_history_after_abort {bins seen = {1'b1};}
  endgroup
  cg_settings settings_points = new();

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_seen        <= 1'b0;
      start_after_abort <= 1'b0;
      previous_frame    <= '0;
      previous_align    <= '0;
      previous_tnr      <= 1'b0;
      previous_bank     <= '0;
    end else begin
      if (ctrl_all_abort) start_after_abort <= 1'b1;
      if (start_delay[SETTLE_CYCLES-1]) begin
        context_index  = start_stamp.ctx;
        size_change    = start_seen && (start_frame.width != previous_frame.width
                                        || start_frame.height != previous_frame.height);
        stagger_change = start_seen && (regs_align_cfg[start_stamp.ctx].d1 != previous_align.d1
                                        || regs_align_cfg[start_stamp.ctx].d2 != previous_align.d2);
        tnr_change     = start_seen && regs_tnr_cfg[start_stamp.ctx].enable != previous_tnr;
        bank_change    = start_seen && start_stamp.bank != previous_bank;
        no_history_after_abort = start_after_abort && start_stamp.no_history
                                 && regs_tnr_cfg[start_stamp.ctx].enable;
        settings_points.sample();
        start_seen        <= 1'b1;
        start_after_abort <= 1'b0;
        previous_frame    <= start_frame;
        previous_align    <= regs_align_cfg[start_stamp.ctx];
        previous_tnr      <= regs_tnr_cfg[start_stamp.ctx].enable;
        previous_bank     <= start_stamp.bank;
      end
    end
  end

  // RGB-IR FRAMES
  // Sampled with the frame settings. The 4x4 edge bins mark an odd tile row or column, the
  // rows and columns of G and IR sites, as the first or last of the frame.
  logic         rgbir_odd_top;
  logic         rgbir_odd_bottom;
  logic         rgbir_odd_left;
  logic         rgbir_odd_right;
  logic         bayer_ir_enable;
  frame_cfg_t   rgbir_frame;

  covergroup cg_rgbir_frame;
    cp_pattern: coverpoint rgbir_frame.pattern {
      bins bayer = {PATTERN_BAYER};
      bins rgbir_2x2 = {PATTERN_RGBIR_2};
      bins rgbir_4x4 = {PATTERN_RGBIR_4};
    }
    cp_odd_tile_row_top: coverpoint rgbir_odd_top {bins seen = {1'b1};}
    cp_odd_tile_row_bottom: coverpoint rgbir_odd_bottom {bins seen = {1'b1};}
    cp_odd_tile_column_left: coverpoint rgbir_odd_left {bins seen = {1'b1};}
    cp_odd_tile_column_right: coverpoint rgbir_odd_right {bins seen = {1'b1};}
    cp_bayer_ir_enable: coverpoint bayer_ir_enable {bins seen = {1'b1};}
  endgroup
  cg_rgbir_frame rgbir_frame_points = new();

  always_ff @(posedge clk) begin
    if (rst_n && start_delay[SETTLE_CYCLES-1]) begin
      rgbir_frame      = regs_all_frame[start_stamp.ctx];
      rgbir_odd_top    = rgbir_frame.pattern == PATTERN_RGBIR_4 && rgbir_frame.phase[2];
      rgbir_odd_left   = rgbir_frame.pattern == PATTERN_RGBIR_4 && rgbir_frame.phase[0];
      rgbir_odd_bottom = rgbir_frame.pattern == PATTERN_RGBIR_4 && !(rgbir_frame.height[0] ^ rgbir_frame.phase[2]);
      rgbir_odd_right  = rgbir_frame.pattern == PATTERN_RGBIR_4 && !(rgbir_frame.width[0] ^ rgbir_frame.phase[0]);
      bayer_ir_enable  = rgbir_frame.pattern == PATTERN_BAYER && regs_out_cfg[start_stamp.ctx].ir_enable;
      rgbir_frame_points.sample();
    end
  end

  // IR WRITER FAULTS
  // Every m_out burst uses ID 0, so W beats and B responses follow the address order. A burst is
  // an IR burst when its address lies in the IR plane of a context with an RGB-IR pattern and
  // the plane enabled. A W beat can come before its burst's address is accepted, and then
  // belongs to the address on the bus.
  localparam int unsigned OUT_BURST_SLOTS = 32;

  logic [OUT_BURST_SLOTS-1:0] out_burst_ir;
  logic [4:0]                 out_aw_number;
  logic [4:0]                 out_w_number;
  logic [4:0]                 out_b_number;
  logic                       aw_is_ir;
  logic                       w_is_ir;
  logic                       ir_error_response;
  logic                       ir_bus_timeout;
  logic                       ir_zero_strobe_beat;

  function automatic logic in_ir_plane(input out_cfg_t out, input frame_cfg_t frame, input logic [39:0] address);
    logic [47:0] plane_end;
    plane_end = 48'(out.ir_base) + 48'(frame.height >> 1) * 48'(out.ir_stride);
    return frame.pattern != PATTERN_BAYER && out.ir_enable && 48'(address) >= 48'(out.ir_base)
           && 48'(address) < plane_end;
  endfunction

  assign aw_is_ir = in_ir_plane(regs_out_cfg[0], regs_all_frame[0], m_out_awaddr)
                    || in_ir_plane(regs_out_cfg[1], regs_all_frame[1], m_out_awaddr);
  assign w_is_ir = out_w_number == out_aw_number ? m_out_awvalid && aw_is_ir : out_burst_ir[out_w_number];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_burst_ir  <= '0;
      out_aw_number <= '0;
      out_w_number  <= '0;
      out_b_number  <= '0;
    end else begin
      if (m_out_awvalid && m_out_awready) begin
        out_burst_ir[out_aw_number] <= aw_is_ir;
        out_aw_number <= out_aw_number + 5'd1;
      end
      if (m_out_wvalid && m_out_wready && m_out_wlast) out_w_number <= out_w_number + 5'd1;
      if (m_out_bvalid && m_out_bready) out_b_number <= out_b_number + 5'd1;
    end
  end

  covergroup cg_ir_writer;
    cp_error_response: coverpoint ir_error_response {bins seen = {1'b1};}
    cp_bus_timeout: coverpoint ir_bus_timeout {bins seen = {1'b1};}
    cp_uncorrectable_word: coverpoint ir_zero_strobe_beat {bins seen = {1'b1};}
  endgroup
  cg_ir_writer ir_writer_points = new();

  always_ff @(posedge clk) begin
    if (rst_n) begin
      ir_error_response = m_out_bvalid && m_out_bready && m_out_bresp[1] && out_burst_ir[out_b_number];
      ir_zero_strobe_beat = m_out_wvalid && m_out_wready && m_out_wstrb == '0 && !ctrl_all_abort && w_is_ir;
      ir_bus_timeout = 1'b0;
      if (out_ctrl_timeout_fault.valid) begin
        unique case (out_ctrl_timeout_fault.line)
          0: ir_bus_timeout = m_out_awvalid && aw_is_ir;
          1: ir_bus_timeout = w_is_ir;
          default: ir_bus_timeout = out_b_number != out_aw_number && out_burst_ir[out_b_number];
        endcase
      end
      if (ir_error_response || ir_zero_strobe_beat || ir_bus_timeout) ir_writer_points.sample();
    end
  end

  // EXPOSURE MODES
  // A mode switch compares the accepted start with the one before it, also across an abort.
  localparam int unsigned POOL_PEAK_FOUR = 53;  // 3 * D3 - D1 - D2 + 5 at D1 = D2 = 0, D3 = 16

  logic        mode_four;
  logic        mode_seen;
  logic        mode_before;
  logic        switch_to_four;
  logic        switch_to_three;
  int unsigned pool_held;
  logic        pool_peak;
  logic        pool_peak_before;

  covergroup cg_exposure_mode;
    cp_mode: coverpoint mode_four {bins three = {1'b0}; bins four = {1'b1};}
    cp_switch_to_four: coverpoint switch_to_four {bins seen = {1'b1};}
    cp_switch_to_three: coverpoint switch_to_three {bins seen = {1'b1};}
  endgroup
  cg_exposure_mode exposure_mode_points = new();

  covergroup cg_pool_peak;
    cp_four_exposure_peak: coverpoint pool_peak {bins seen = {1'b1};}
  endgroup
  cg_pool_peak pool_peak_points = new();

  assign pool_held = da_align_pkg::SLOTS - $countones(align_pool_free) - 32'(align_pool_reserved);
  assign pool_peak = pool_held >= POOL_PEAK_FOUR;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_seen        <= 1'b0;
      mode_before      <= 1'b0;
      pool_peak_before <= 1'b0;
    end else begin
      pool_peak_before <= pool_peak;
      if (pool_peak && !pool_peak_before) pool_peak_points.sample();
      if (start_delay[SETTLE_CYCLES-1]) begin
        mode_four       = regs_all_frame[start_stamp.ctx].four_exposures;
        switch_to_four  = mode_seen && mode_four && !mode_before;
        switch_to_three = mode_seen && !mode_four && mode_before;
        exposure_mode_points.sample();
        mode_seen   <= 1'b1;
        mode_before <= mode_four;
      end
    end
  end

  // CAMERAS
  // Accepted starts come from ctrl_ref_valid and the stamp, two cycles after their beat. Commit
  // requests and the enable are mirrored from the APB port. A start takes the requests that were
  // pending in the cycle of its beat, so the mirror keeps a copy from that cycle.
  localparam logic [13:0] CTRL_WORD = 14'd1;
  localparam int unsigned ORDER_RUN_MAX = 3;

  logic       apb_ctrl_write;
  logic [1:0] commit_written;
  logic [1:0] commit_pending;
  logic [1:0] commit_at_beat;
  logic [1:0] commit_since_beat;
  logic       enable_bit;
  logic       start_beat;

  assign apb_ctrl_write = apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr
                          && apb_paddr[15:2] == CTRL_WORD && apb_pwdata[1];
  assign commit_written = apb_ctrl_write ? (apb_paddr[16] ? 2'b10 : 2'b01) : 2'b00;
  assign start_beat     = beat_taken && s_axis_tuser[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pending    <= '0;
      commit_at_beat    <= '0;
      commit_since_beat <= '0;
    end else begin
      if (start_beat) begin
        commit_at_beat    <= commit_pending | commit_written;
        commit_since_beat <= '0;
      end else begin
        commit_since_beat <= commit_since_beat | commit_written;
      end
      commit_pending <= commit_pending | commit_written;
      if (ctrl_ref_valid) begin
        commit_pending[ctrl_ref_stamp.camera] <= commit_since_beat[ctrl_ref_stamp.camera]
                                                 | commit_written[ctrl_ref_stamp.camera];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_bit <= 1'b0;
    end else if (apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_paddr[16]
                 && apb_paddr[15:2] == CTRL_WORD) begin
      enable_bit <= apb_pwdata[0];
    end
  end

  // Camera order: the run of starts of one camera that a start of the other ends
  logic       camera_started;
  logic       last_camera;
  logic [1:0] camera_run;
  logic       order_sample;
  logic [1:0] order_run;
  logic       first_camera_one;
  logic [2:0] camera_pair;
  logic [1:0] switch_commits;

  // Pairs are {start before seen, camera before, camera now}
  covergroup cg_camera_order;
    cp_first_start_camera_one: coverpoint first_camera_one {bins seen = {1'b1};}
    cp_camera_after_camera: coverpoint camera_pair {
      bins a_after_a = {3'b100};
      bins b_after_a = {3'b101};
      bins a_after_b = {3'b110};
      bins b_after_b = {3'b111};
    }
    cp_run_before_switch: coverpoint order_run {
      bins one = {1};
      bins two = {2};
      bins three_or_more = {3};
    }
  endgroup
  cg_camera_order camera_order_points = new();

  // Requests pending at a switch of camera, own and other seen from the starting camera
  covergroup cg_camera_switch;
    cp_pending_commits: coverpoint switch_commits {
      bins none = {2'b00};
      bins own = {2'b01};
      bins other = {2'b10};
      bins both = {2'b11};
    }
  endgroup
  cg_camera_switch camera_switch_points = new();

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      camera_started <= 1'b0;
      last_camera    <= 1'b0;
      camera_run     <= '0;
    end else if (ctrl_ref_valid) begin
      first_camera_one = !camera_started && ctrl_ref_stamp.camera;
      camera_pair      = {camera_started, last_camera, ctrl_ref_stamp.camera};
      order_sample     = camera_started && ctrl_ref_stamp.camera != last_camera;
      order_run        = order_sample ? camera_run : 2'd0;
      switch_commits   = {commit_at_beat[!ctrl_ref_stamp.camera], commit_at_beat[ctrl_ref_stamp.camera]};
      camera_order_points.sample();
      if (order_sample) camera_switch_points.sample();
      camera_started <= 1'b1;
      last_camera    <= ctrl_ref_stamp.camera;
      if (!camera_started || ctrl_ref_stamp.camera != last_camera) begin
        camera_run <= 2'd1;
      end else if (camera_run != 2'(ORDER_RUN_MAX)) begin
        camera_run <= camera_run + 2'd1;
      end
    end
  end

  // No-history causes of each camera, from its own previous start. A reference write error is
  // given to the oldest frame whose reference DMA has not finished, and shows as a start with
  // the temporal denoiser on and the stamp's flag clear.
  typedef struct packed {
    frame_cfg_t frame;
    tnr_cfg_t tnr;
  } camera_view_t;

  logic [1:0]         camera_seen;
  logic [1:0]         enable_since;
  logic [1:0]         abort_since;
  logic [1:0]         write_error_since;
  camera_view_t [1:0] camera_previous;
  camera_view_t       camera_now;
  logic [1:0]         ref_queue;
  logic [1:0]         ref_queue_count;
  logic               history_camera;
  logic               lost_reset;
  logic               lost_enable;
  logic               lost_abort;
  logic               lost_size;
  logic               lost_tnr_enable;
  logic               lost_ref_base;
  logic               lost_write_error;

  assign camera_now = '{frame: regs_all_frame[start_stamp.ctx], tnr: regs_tnr_cfg[start_stamp.ctx]};

  covergroup cg_camera_history;
    cp_camera: coverpoint history_camera {bins camera[] = {0, 1};}
    cp_reset: coverpoint lost_reset {bins seen = {1'b1};}
    cp_enable: coverpoint lost_enable {bins seen = {1'b1};}
    cp_abort: coverpoint lost_abort {bins seen = {1'b1};}
    cp_size: coverpoint lost_size {bins seen = {1'b1};}
    cp_tnr_enable: coverpoint lost_tnr_enable {bins seen = {1'b1};}
    cp_ref_base: coverpoint lost_ref_base {bins seen = {1'b1};}
    cp_write_error: coverpoint lost_write_error {bins seen = {1'b1};}
    reset_camera: cross cp_reset, cp_camera;
    enable_camera: cross cp_enable, cp_camera;
    abort_camera: cross cp_abort, cp_camera;
    size_camera: cross cp_size, cp_camera;
    tnr_enable_camera: cross cp_tnr_enable, cp_camera;
    ref_base_camera: cross cp_ref_base, cp_camera;
    write_error_camera: cross cp_write_error, cp_camera;
  endgroup
  cg_camera_history camera_history_points = new();

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_queue       <= '0;
      ref_queue_count <= '0;
    end else if (ctrl_all_abort) begin
      ref_queue_count <= '0;
    end else begin
      case ({ctrl_ref_valid, ref_ctrl_frame_done && ref_queue_count != '0})
        2'b10: begin
          ref_queue[ref_queue_count[0]] <= ctrl_ref_stamp.camera;
          ref_queue_count <= ref_queue_count + 2'd1;
        end
        2'b01: begin
          ref_queue[0]    <= ref_queue[1];
          ref_queue_count <= ref_queue_count - 2'd1;
        end
        2'b11: begin
          ref_queue[0] <= ref_queue_count == 2'd1 ? ctrl_ref_stamp.camera : ref_queue[1];
          ref_queue[1] <= ctrl_ref_stamp.camera;
        end
        default: ;
      endcase
    end
  end

  // Events since the camera's previous start are taken at the start itself, because an abort can
  // begin between the start and the settled sample.
  logic [1:0] enable_event;
  logic [1:0] abort_event;
  logic [1:0] write_error_event;
  logic       start_enable;
  logic       start_abort;
  logic       start_write_error;

  assign enable_event = apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_paddr[16]
                        && apb_paddr[15:2] == CTRL_WORD && apb_pwdata[0] && !enable_bit ? 2'b11 : 2'b00;
  assign abort_event = ctrl_all_abort ? 2'b11 : 2'b00;
  assign write_error_event = m_ref_bvalid && m_ref_bready && m_ref_bresp[1] && ref_queue_count != '0
                             ? (ref_queue[0] ? 2'b10 : 2'b01) : 2'b00;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_since      <= '0;
      abort_since       <= '0;
      write_error_since <= '0;
      start_enable      <= 1'b0;
      start_abort       <= 1'b0;
      start_write_error <= 1'b0;
    end else begin
      enable_since      <= enable_since | enable_event;
      abort_since       <= abort_since | abort_event;
      write_error_since <= write_error_since | write_error_event;
      if (ctrl_ref_valid) begin
        start_enable      <= enable_since[ctrl_ref_stamp.camera];
        start_abort       <= abort_since[ctrl_ref_stamp.camera];
        start_write_error <= write_error_since[ctrl_ref_stamp.camera];
        enable_since[ctrl_ref_stamp.camera]      <= enable_event[ctrl_ref_stamp.camera];
        abort_since[ctrl_ref_stamp.camera]       <= abort_event[ctrl_ref_stamp.camera];
        write_error_since[ctrl_ref_stamp.camera] <= write_error_event[ctrl_ref_stamp.camera];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      camera_seen     <= '0;
      camera_previous <= '0;
    end else if (start_delay[SETTLE_CYCLES-1]) begin
      history_camera   = start_stamp.camera;
      lost_reset       = start_stamp.no_history && !camera_seen[history_camera];
      lost_enable      = start_stamp.no_history && start_enable;
      lost_abort       = start_stamp.no_history && start_abort;
      lost_size        = start_stamp.no_history && camera_seen[history_camera]
                         && (camera_now.frame.width != camera_previous[history_camera].frame.width
                             || camera_now.frame.height != camera_previous[history_camera].frame.height);
      lost_tnr_enable  = start_stamp.no_history && camera_seen[history_camera]
                         && camera_now.tnr.enable != camera_previous[history_camera].tnr.enable;
      lost_ref_base    = start_stamp.no_history && camera_seen[history_camera]
                         && (camera_now.tnr.ref_base != camera_previous[history_camera].tnr.ref_base
                             || camera_now.tnr.ref_stride != camera_previous[history_camera].tnr.ref_stride);
      lost_write_error = !start_stamp.no_history && camera_now.tnr.enable && start_write_error;
      camera_history_points.sample();
      camera_seen[history_camera]     <= 1'b1;
      camera_previous[history_camera] <= camera_now;
    end
  end

  // A beat of a frame that carries the other camera's index, for each camera of the frame
  covergroup cg_camera_index;
    cp_camera: coverpoint align_ctrl_fault.camera {bins camera[] = {0, 1};}
  endgroup
  cg_camera_index camera_index_points = new();

  always_ff @(posedge clk) begin
    if (rst_n && align_ctrl_fault.valid && align_ctrl_fault.cause == CAUSE_CAMERA_INDEX) begin
      camera_index_points.sample();
    end
  end

  // CORNER CASES
  // Long exposure at or above its white level with the short one at or below its black level
  // in the same merged pixel
  logic align_ctx;
  logic align_row_odd;
  logic beat_ctx;
  logic beat_row_odd;
  logic saturated_long_dark_short;

  assign beat_ctx     = align_fe_beat.mark.sof ? align_fe_beat.stamp.ctx : align_ctx;
  assign beat_row_odd = align_fe_beat.mark.sof ? 1'b0 : align_row_odd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_ctx     <= 1'b0;
      align_row_odd <= 1'b0;
    end else if (align_fe_valid && fe_align_ready) begin
      align_ctx     <= beat_ctx;
      align_row_odd <= beat_row_odd ^ align_fe_beat.mark.eol;
    end
  end

  always_comb begin
    saturated_long_dark_short = 1'b0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      saturated_long_dark_short |=
          align_fe_beat.px[0][lane].value >= regs_fe_cfg[beat_ctx].white[0]
          && align_fe_beat.px[2][lane].value <= regs_fe_cfg[beat_ctx].black[2][{beat_row_odd, lane[0]}]
          && !align_fe_beat.px[0][lane].flag && !align_fe_beat.px[2][lane].flag;
    end
  end

  // Ghost fallbacks in one frame on both sides of merged row D2, where the short exposure
  // starts to arrive.
  row_t merge_row;
  logic ghost_above;
  logic ghost_below;
  logic ghost_across;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_row   <= '0;
      ghost_above <= 1'b0;
      ghost_below <= 1'b0;
    end else if (ctrl_all_abort) begin
      merge_row   <= '0;
      ghost_above <= 1'b0;
      ghost_below <= 1'b0;
    end else begin
      if (merge_tnr_valid && tnr_merge_ready && merge_tnr_beat.mark.sof) begin
        merge_row   <= '0;
        ghost_above <= 1'b0;
        ghost_below <= 1'b0;
      end else if (merge_tnr_valid && tnr_merge_ready && merge_tnr_beat.mark.eol) begin
        merge_row <= merge_row + row_t'(1);
      end
      if (merge_regs_ghost != '0 && stagger_d2 != '0) begin
        if (32'(merge_row) + 1 < 32'(stagger_d2)) ghost_above <= 1'b1;
        if (32'(merge_row) > 32'(stagger_d2)) ghost_below <= 1'b1;
      end
    end
  end

  assign ghost_across = ghost_above && ghost_below;

  covergroup cg_corner_pixel;
    cp_long_saturated_short_zero: coverpoint saturated_long_dark_short {bins seen = {1'b1};}
  endgroup
  cg_corner_pixel corner_pixel_points = new();

  covergroup cg_corner_frame;
    cp_ghost_across_stagger: coverpoint ghost_across {bins seen = {1'b1};}
  endgroup
  cg_corner_frame corner_frame_points = new();

  always_ff @(posedge clk) begin
    if (rst_n && align_fe_valid && fe_align_ready) corner_pixel_points.sample();
    if (rst_n && merge_tnr_valid && tnr_merge_ready && merge_tnr_beat.mark.eof && !ctrl_all_abort) begin
      corner_frame_points.sample();
    end
  end

  // REST SCRUB
  // A start that sweeps nothing, with a commit of the resting camera pending at
  // its beat, after a start that swept that camera, is a stopped sweep.
  logic [CAMERAS-1:0] swept_before;  // per resting camera
  logic scrub_at_rest_start;
  logic scrub_stopped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swept_before <= '0;
    end else if (ctrl_all_abort) begin
      swept_before <= '0;
    end else if (ctrl_ref_valid) begin
      swept_before[!ctrl_ref_stamp.camera] <= ctrl_ref_scrub;
      swept_before[ctrl_ref_stamp.camera]  <= 1'b0;
    end
  end

  assign scrub_at_rest_start = ctrl_ref_valid && ref_regs_scrubbing[ctrl_ref_stamp.camera];
  assign scrub_stopped = ctrl_ref_valid && !ctrl_ref_scrub && swept_before[!ctrl_ref_stamp.camera] &&
                         commit_at_beat[!ctrl_ref_stamp.camera];

  covergroup cg_rest_scrub;
    cp_sweep_completed: coverpoint ref_regs_events.scrub.sweep_done {bins seen = {1'b1};}
    cp_word_corrected: coverpoint (ref_regs_events.scrub.corrected != '0) {bins seen = {1'b1};}
    cp_read_error: coverpoint ref_regs_events.scrub.read_error {bins seen = {1'b1};}
    cp_write_error: coverpoint ref_regs_events.scrub.write_error {bins seen = {1'b1};}
    cp_sweep_at_rest_start: coverpoint scrub_at_rest_start {bins seen = {1'b1};}
    cp_commit_stops_sweep: coverpoint scrub_stopped {bins seen = {1'b1};}
  endgroup
  cg_rest_scrub rest_scrub_points = new();

  covergroup cg_table_scrub;
    cp_write_cancels_write_back: coverpoint lsc_scrub_cancelled {bins seen = {1'b1};}
  endgroup
  cg_table_scrub table_scrub_points = new();

  always_ff @(posedge clk) begin
    if (rst_n) begin
      rest_scrub_points.sample();
      table_scrub_points.sample();
    end
  end

endmodule

bind da_top tb_cover u_cover (
    .clk                    (clk),
    .rst_n                  (rst_sync_n),
    .s_axis_tdata           (s_axis_tdata),
    .s_axis_tuser           (s_axis_tuser),
    .s_axis_tlast           (s_axis_tlast),
    .s_axis_tvalid          (s_axis_tvalid),
    .s_axis_tready          (s_axis_tready),
    .m_out_awaddr           (m_out_awaddr),
    .m_out_awvalid          (m_out_awvalid),
    .m_out_awready          (m_out_awready),
    .m_out_wstrb            (m_out_wstrb),
    .m_out_wvalid           (m_out_wvalid),
    .m_out_wready           (m_out_wready),
    .m_out_wlast            (m_out_wlast),
    .m_out_bresp            (m_out_bresp),
    .m_out_bvalid           (m_out_bvalid),
    .m_out_bready           (m_out_bready),
    .m_ref_awvalid          (m_ref_awvalid),
    .m_ref_awready          (m_ref_awready),
    .m_ref_wvalid           (m_ref_wvalid),
    .m_ref_wready           (m_ref_wready),
    .m_ref_wlast            (m_ref_wlast),
    .m_ref_bvalid           (m_ref_bvalid),
    .m_ref_bready           (m_ref_bready),
    .m_ref_bresp            (m_ref_bresp),
    .m_ref_arvalid          (m_ref_arvalid),
    .m_ref_arready          (m_ref_arready),
    .m_ref_rvalid           (m_ref_rvalid),
    .m_ref_rready           (m_ref_rready),
    .m_ref_rlast            (m_ref_rlast),
    .m_ref_rresp            (m_ref_rresp),
    .m_ref_rdata            (m_ref_rdata),
    .apb_paddr              (apb_paddr),
    .apb_psel               (apb_psel),
    .apb_penable            (apb_penable),
    .apb_pwrite             (apb_pwrite),
    .apb_pwdata             (apb_pwdata),
    .apb_pready             (apb_pready),
    .apb_pslverr            (apb_pslverr),
    .ctrl_all_abort         (ctrl_all_abort),
    .align_ctrl_fault       (align_ctrl_fault),
    .align_ctrl_frame_start (align_ctrl_frame_start),
    .align_ctrl_frame_accept(align_ctrl_frame_accept),
    .align_fe_valid         (align_fe_valid),
    .fe_align_ready         (fe_align_ready),
    .align_fe_beat          (align_fe_beat),
    .align_pool_free        (u_align.pool_free_mask),
    .align_pool_reserved    (u_align.pool_reserve_valid),
    .merge_tnr_valid        (merge_tnr_valid),
    .tnr_merge_ready        (tnr_merge_ready),
    .merge_tnr_beat         (merge_tnr_beat),
    .merge_regs_ghost       (merge_regs_ghost),
    .ref_tnr_valid          (ref_tnr_valid),
    .tnr_ref_col_ready      (tnr_ref_col_ready),
    .ref_tnr_col            (ref_tnr_col),
    .ctrl_ref_valid         (ctrl_ref_valid),
    .ctrl_ref_stamp         (ctrl_ref_stamp),
    .regs_all_frame         (regs_all_frame),
    .regs_align_cfg         (regs_align_cfg),
    .regs_tnr_cfg           (regs_tnr_cfg),
    .regs_fe_cfg            (regs_fe_cfg),
    .regs_out_cfg           (regs_out_cfg),
    .tone_stats_valid       (tone_stats_valid),
    .tone_stats_beat        (tone_stats_beat),
    .out_ctrl_sof_passed    (out_ctrl_sof_passed),
    .ctrl_stats_frame_done  (ctrl_stats_frame_done),
    .ref_ctrl_frame_done    (ref_ctrl_frame_done),
    .out_ctrl_timeout_fault (out_ctrl_timeout_fault),
    .ref_ctrl_timeout_fault (ref_ctrl_timeout_fault),
    .ctrl_ref_scrub         (ctrl_ref_scrub),
    .ref_regs_scrubbing     (ref_regs_scrubbing),
    .ref_regs_events        (all_regs_events.ref_dma),
    .lsc_scrub_cancelled    (u_fe.u_lsc.u_table.scrub_cancelled)
);
