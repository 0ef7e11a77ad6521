// Rest scrub: sweeps the resting camera's read buffer and writes corrected words back.
module da_ref_scrub
  import da_pkg::*;
  import da_ref_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_abort,

    // SWEEP REQUESTS
    input  logic                     ctrl_ref_valid,
    input  logic                     ctrl_ref_camera,        // of the frame start
    input  logic                     ctrl_ref_scrub,
    input  logic                     ctrl_ref_scrub_buffer,
    input  frame_cfg_t [CAMERAS-1:0] regs_ref_active_frame,
    input  tnr_cfg_t   [CAMERAS-1:0] regs_ref_active_tnr,
    input  logic       [CAMERAS-1:0] camera_write_error,
    output logic                     sweep_request,          // with ctrl_ref_valid
    output logic                     sweep_end,              // of the oldest sweeping frame
    output logic       [CAMERAS-1:0] ref_regs_scrubbing,

    // READ ADDRESS
    input  logic        read_issue,
    input  logic        read_arvalid,
    input  logic        m_ref_arready,
    output logic        scrub_arvalid,
    output addr_t       scrub_araddr,
    output logic  [7:0] scrub_arlen,

    // READ DATA
    input logic        scrub_rvalid,
    input data_t       m_ref_rdata,
    input logic  [1:0] m_ref_rresp,
    input logic        m_ref_rlast,

    // WRITE-BACK
    output logic              scrub_aw_valid,
    output burst_t            scrub_aw,
    input  logic              scrub_aw_grant,
    output logic              scrub_w_valid,
    output scrub_beat_t       scrub_w_beat,
    input  logic              scrub_w_take,
    input  logic              scrub_response,
    input  logic        [1:0] m_ref_bresp,

    // EVENTS
    output logic scrub_camera,
    output logic scrub_sweep_done,
    output logic scrub_read_error,
    output logic scrub_write_error,
    output logic scrub_idle
);

  localparam int unsigned PAIRS = REF_BURST_BEATS / 2;  // buffer words per slot
  localparam int unsigned RAM_DEPTH = SCRUB_READS_MAX * PAIRS;
  localparam int unsigned PAIR_W = 2 * $bits(scrub_beat_t);
  localparam int unsigned PREFETCH_DEPTH = 4;
  localparam int unsigned BURST_BYTES = REF_BURST_BEATS * BEAT_BYTES;

  typedef logic [$clog2(PAIRS)-1:0] pair_t;
  typedef logic [$clog2(RAM_DEPTH)-1:0] ram_addr_t;
  typedef logic [$clog2(PREFETCH_DEPTH+1)-1:0] prefetch_count_t;

  typedef struct packed {
    scrub_beat_t high;
    scrub_beat_t low;
  } pair_word_t;

  // REQUESTS
  logic swept;
  logic pending_valid;
  sweep_t pending;
  logic start;
  logic start_run;
  logic start_drop;
  logic active;
  logic hold;  // an abort met a sweep
  logic hold_camera;

  // ADDRESSES
  logic issuing;
  logic issue;
  row_t row;
  row_t row_last;
  row_beats_t row_beats;
  row_beats_t beats_left;
  addr_t fetch_addr;
  addr_t next_row_addr;
  logic [15:0] stride;
  logic row_end;
  burst_len_t issue_len;
  scrub_slot_t issue_slot;
  scrub_slot_t issued_slot;
  logic issued;
  scrub_count_t slots_used;
  scrub_count_t reads_out;
  scrub_count_t writes_out;
  addr_t [SCRUB_READS_MAX-1:0] slot_addr;
  burst_len_t [SCRUB_READS_MAX-1:0] slot_len;

  // RECEIVE
  logic burst_end;
  logic burst_ended;  // registered, so the R port meets one flop only
  logic burst_error;
  scrub_slot_t receive_slot;
  burst_len_t receive_beat;

  logic beat_valid;
  data_t beat_data;
  logic beat_error;
  logic beat_last;
  scrub_slot_t beat_slot;
  burst_len_t beat_index;

  // DECODED BEAT
  hdr_t [WORDS_PER_BEAT-1:0] beat_sample;
  logic [WORDS_PER_BEAT-1:0][HIST_W-1:0] beat_history;
  word_flags_t beat_fix;

  logic decoded_valid;
  data_t decoded_data;
  hdr_t [WORDS_PER_BEAT-1:0] decoded_sample;
  logic [WORDS_PER_BEAT-1:0][HIST_W-1:0] decoded_history;
  word_flags_t decoded_fix;
  logic decoded_error;
  logic decoded_last;
  scrub_slot_t decoded_slot;
  burst_len_t decoded_index;
  scrub_beat_t decoded_beat;
  logic burst_fix;
  logic burst_bad;

  // BUFFER
  logic [SCRUB_READS_MAX-1:0] slot_ready;
  logic [SCRUB_READS_MAX-1:0] slot_write;
  scrub_beat_t low_beat;
  logic ram_write_next;
  logic ram_read_next;
  logic ram_en;
  logic ram_we;
  ram_addr_t ram_addr;
  pair_word_t ram_wdata;
  pair_word_t ram_rdata;
  logic rdata_valid;

  // WRITE-BACK
  scrub_slot_t retire_slot;
  logic head_ready;
  logic head_write;
  logic aw_done;
  logic read_all;
  pair_t read_pair;
  logic retire;
  logic prefetch_room;
  logic prefetch_valid;
  pair_word_t prefetch_word;
  logic w_high;

  /* verilator lint_off UNUSEDSIGNAL */
  logic prefetch_in_ready;  // reads wait for room
  prefetch_count_t prefetch_count;
  logic okay_bits_unused;  // SLVERR and DECERR both have bit 1 set
  /* verilator lint_on UNUSEDSIGNAL */

  assign okay_bits_unused = m_ref_rresp[0] ^ m_ref_bresp[0];

  // SWEEP REQUESTS
  // A frame start can queue a sweep while the sweep of the frame before it runs.
  // A third sweeping frame is accepted only after the first frame is done,
  // which waits for its sweep, so one queued request is enough.
  assign swept = !ctrl_ref_camera;
  assign sweep_request = ctrl_ref_valid && !ctrl_all_abort && ctrl_ref_scrub &&
                         !camera_write_error[swept];

  assign start = pending_valid && !active && !ctrl_all_abort;
  assign start_drop = start && camera_write_error[pending.camera];
  assign start_run = start && !start_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid <= 1'b0;
    end else if (ctrl_all_abort) begin
      pending_valid <= 1'b0;
    end else if (sweep_request) begin
      pending_valid <= 1'b1;
    end else if (start) begin
      pending_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (sweep_request) begin
      pending.camera <= swept;
      pending.base   <= regs_ref_active_tnr[swept].ref_base[ctrl_ref_scrub_buffer];
      pending.stride <= regs_ref_active_tnr[swept].ref_stride;
      pending.width  <= regs_ref_active_frame[swept].width;
      pending.height <= regs_ref_active_frame[swept].height;
    end
  end

  // SWEEP STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active           <= 1'b0;
      scrub_camera     <= 1'b0;
      hold             <= 1'b0;
      hold_camera      <= 1'b0;
      scrub_sweep_done <= 1'b0;
      sweep_end        <= 1'b0;
    end else begin
      scrub_sweep_done <= 1'b0;
      sweep_end        <= start_drop;
      if (ctrl_all_abort) begin
        active <= 1'b0;
        if (active || pending_valid) begin
          hold        <= 1'b1;
          hold_camera <= active ? scrub_camera : pending.camera;
        end
      end else begin
        hold <= 1'b0;
        if (start_run) begin
          active       <= 1'b1;
          scrub_camera <= pending.camera;
        end else if (active && !issuing && (reads_out == '0) && (slots_used == '0) &&
                     (writes_out == '0)) begin
          active           <= 1'b0;
          scrub_sweep_done <= 1'b1;
          sweep_end        <= 1'b1;
        end
      end
    end
  end

  for (genvar camera = 0; camera < CAMERAS; camera++) begin : gen_scrubbing
    assign ref_regs_scrubbing[camera] = (active && (scrub_camera == 1'(camera))) ||
                                        (pending_valid && (pending.camera == 1'(camera))) ||
                                        (hold && (hold_camera == 1'(camera)));
  end

  // ADDRESS ISSUE
  // Frame reads win the channel, so a scrub address is raised only in a cycle
  // in which the read engine raises none.
  assign row_end = beats_left <= row_beats_t'(REF_BURST_BEATS);
  assign issue_len = row_end ? burst_len_t'(beats_left - 1'b1) : burst_len_t'(REF_BURST_BEATS - 1);
  assign issue = issuing && !ctrl_all_abort && !read_issue &&
                 (slots_used != scrub_count_t'(SCRUB_READS_MAX)) &&
                 (!(read_arvalid || scrub_arvalid) || m_ref_arready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing       <= 1'b0;
      scrub_arvalid <= 1'b0;
    end else begin
      if (ctrl_all_abort) begin
        issuing <= 1'b0;
      end else if (start_run) begin
        issuing <= 1'b1;
      end else if (issue && row_end && (row == row_last)) begin
        issuing <= 1'b0;
      end

      if (issue) begin
        scrub_arvalid <= 1'b1;
      end else if (m_ref_arready) begin
        scrub_arvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_run) begin
      row           <= '0;
      row_last      <= pending.height - 1'b1;
      row_beats     <= row_beats_t'(pending.width >> $clog2(WORDS_PER_BEAT));
      beats_left    <= row_beats_t'(pending.width >> $clog2(WORDS_PER_BEAT));
      fetch_addr    <= pending.base;
      next_row_addr <= pending.base + addr_t'(pending.stride);
      stride        <= pending.stride;
    end else if (issue) begin
      if (row_end) begin
        row           <= row + 1'b1;
        beats_left    <= row_beats;
        fetch_addr    <= next_row_addr;
        next_row_addr <= next_row_addr + addr_t'(stride);
      end else begin
        beats_left <= beats_left - row_beats_t'(REF_BURST_BEATS);
        fetch_addr <= fetch_addr + addr_t'(BURST_BYTES);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      scrub_araddr <= fetch_addr;
      scrub_arlen  <= 8'(issue_len);
      issued_slot  <= issue_slot;
    end
  end

  // The slot takes its address a cycle later, from the address register, which
  // keeps the slot decode off the issue path. It is read only once the slot is
  // marked, after its last beat.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued <= 1'b0;
    end else begin
      issued <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issued) begin
      slot_addr[issued_slot] <= scrub_araddr;
      slot_len[issued_slot]  <= burst_len_t'(scrub_arlen);
    end
  end

  // SLOTS AND OUTSTANDING BURSTS
  // A burst holds its buffer slot from its address until its data has left, so
  // every R beat finds room and rready never drops.
  assign burst_end = scrub_rvalid && m_ref_rlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_slot  <= '0;
      slots_used  <= '0;
      burst_ended <= 1'b0;
      reads_out   <= '0;
      writes_out  <= '0;
    end else begin
      burst_ended <= burst_end;
      reads_out   <= reads_out + scrub_count_t'(issue) - scrub_count_t'(burst_ended);
      writes_out  <= writes_out + scrub_count_t'(scrub_aw_grant) - scrub_count_t'(scrub_response);
      if (ctrl_all_abort) begin
        issue_slot <= '0;
        slots_used <= '0;
      end else begin
        issue_slot <= issue_slot + scrub_slot_t'(issue);
        slots_used <= slots_used + scrub_count_t'(issue) - scrub_count_t'(retire);
      end
    end
  end

  // RECEIVE POSITION AND READ ERRORS
  // A burst with an error beat counts during an abort too.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      receive_slot     <= '0;
      receive_beat     <= '0;
      burst_error      <= 1'b0;
      scrub_read_error <= 1'b0;
      beat_valid       <= 1'b0;
    end else begin
      scrub_read_error <= burst_end && (burst_error || m_ref_rresp[1]);
      if (burst_end) begin
        burst_error <= 1'b0;
      end else if (scrub_rvalid && m_ref_rresp[1]) begin
        burst_error <= 1'b1;
      end

      beat_valid <= scrub_rvalid && !ctrl_all_abort;
      if (ctrl_all_abort) begin
        receive_slot <= '0;
        receive_beat <= '0;
      end else if (scrub_rvalid) begin
        receive_beat <= m_ref_rlast ? '0 : receive_beat + 1'b1;
        if (m_ref_rlast) receive_slot <= receive_slot + 1'b1;
      end
    end
  end

  // BEAT REGISTER
  // The beat is registered ahead of the four decoders.
  always_ff @(posedge clk) begin
    if (scrub_rvalid) begin
      beat_data  <= m_ref_rdata;
      beat_error <= m_ref_rresp[1];
      beat_last  <= m_ref_rlast;
      beat_slot  <= receive_slot;
      beat_index <= receive_beat;
    end
  end

  // DECODE
  // A word counts as corrected only when neither code is uncorrectable.
  for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : gen_decode
    ref_status_t status;

    da_ref_dec u_decode (
        .word   (beat_data[word*REF_W+:REF_W]),
        .sample (beat_sample[word]),
        .history(beat_history[word]),
        .status (status)
    );

    assign beat_fix[word] = status.corrected && !status.broken && !status.flagged;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decoded_valid <= 1'b0;
    end else begin
      decoded_valid <= beat_valid && !ctrl_all_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      decoded_data    <= beat_data;
      decoded_sample  <= beat_sample;
      decoded_history <= beat_history;
      decoded_fix     <= beat_fix;
      decoded_error   <= beat_error;
      decoded_last    <= beat_last;
      decoded_slot    <= beat_slot;
      decoded_index   <= beat_index;
    end
  end

  // ENCODE
  // A word that was not corrected is kept as read, so a flip of its flag in
  // the buffer writes back the value that DRAM already holds.
  for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : gen_encode
    ref_word_t encoded;

    da_ref_enc u_encode (
        .sample (decoded_sample[word]),
        .history(decoded_history[word]),
        .word   (encoded)
    );

    assign decoded_beat.data[word*REF_W+:REF_W] = decoded_fix[word] ?
        encoded : decoded_data[word*REF_W+:REF_W];
  end

  assign decoded_beat.corrected = decoded_fix;

  // BURST FLAGS
  // The slot is marked once its last beat is decoded. Its last buffer word is
  // written in the next cycle, before any read of the slot can follow.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_fix  <= 1'b0;
      burst_bad  <= 1'b0;
      slot_ready <= '0;
      slot_write <= '0;
    end else if (ctrl_all_abort) begin
      burst_fix  <= 1'b0;
      burst_bad  <= 1'b0;
      slot_ready <= '0;
    end else begin
      if (decoded_valid) begin
        burst_fix <= !decoded_last && (burst_fix || (|decoded_fix));
        burst_bad <= !decoded_last && (burst_bad || decoded_error);
      end
      if (decoded_valid && decoded_last) begin
        slot_ready[decoded_slot] <= 1'b1;
        slot_write[decoded_slot] <= (burst_fix || (|decoded_fix)) && !(burst_bad || decoded_error);
      end
      if (retire) slot_ready[retire_slot] <= 1'b0;
    end
  end

  // BUFFER
  // Two beats form one buffer word. A write comes at most every second cycle,
  // and the reads of the write-back take the cycles in between. Address, data
  // and enables reach the RAM from flops.
  always_ff @(posedge clk) begin
    if (decoded_valid && !decoded_index[0]) low_beat <= decoded_beat;
  end

  assign ram_write_next = decoded_valid && decoded_index[0] && !ctrl_all_abort;
  assign ram_read_next = head_ready && head_write && !read_all && prefetch_room &&
                         !ram_write_next && !ctrl_all_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_en      <= 1'b0;
      ram_we      <= 1'b0;
      rdata_valid <= 1'b0;
    end else begin
      ram_en      <= ram_write_next || ram_read_next;
      ram_we      <= ram_write_next;
      rdata_valid <= ram_en && !ram_we && !ctrl_all_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_write_next) begin
      ram_addr  <= {decoded_slot, pair_t'(decoded_index >> 1)};
      ram_wdata <= {decoded_beat, low_beat};
    end else if (ram_read_next) begin
      ram_addr <= {retire_slot, read_pair};
    end
  end

  da_ram_sp #(
      .WIDTH(PAIR_W),
      .DEPTH(RAM_DEPTH)
  ) u_buffer (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // WRITE-BACK
  // Slots retire in issue order. A slot to be written asks for its address and
  // reads its words ahead into the prefetch queue at once, and leaves when both
  // are done.
  assign head_ready = slot_ready[retire_slot];
  assign head_write = slot_write[retire_slot];
  assign retire = head_ready && (!head_write || (aw_done && read_all)) && !ctrl_all_abort;

  assign scrub_aw_valid = head_ready && head_write && !aw_done && !ctrl_all_abort &&
                          (writes_out != scrub_count_t'(SCRUB_WRITES_MAX));
  assign scrub_aw.addr = slot_addr[retire_slot];
  assign scrub_aw.len = slot_len[retire_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_slot <= '0;
      aw_done     <= 1'b0;
      read_all    <= 1'b0;
      read_pair   <= '0;
    end else if (ctrl_all_abort || retire) begin
      retire_slot <= ctrl_all_abort ? '0 : retire_slot + 1'b1;
      aw_done     <= 1'b0;
      read_all    <= 1'b0;
      read_pair   <= '0;
    end else begin
      if (scrub_aw_grant) aw_done <= 1'b1;
      if (ram_read_next) begin
        read_pair <= read_pair + 1'b1;
        if (read_pair == pair_t'(slot_len[retire_slot] >> 1)) read_all <= 1'b1;
      end
    end
  end

  // PREFETCH QUEUE
  // Room is kept for the words already read out of the RAM.
  assign prefetch_room = (32'(prefetch_count) + 32'(ram_en && !ram_we) + 32'(rdata_valid))
                         < PREFETCH_DEPTH;

  da_fifo #(
      .WIDTH(PAIR_W),
      .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctrl_all_abort),
      .in_valid (rdata_valid && !ctrl_all_abort),
      .in_ready (prefetch_in_ready),
      .in_data  (ram_rdata),
      .out_valid(prefetch_valid),
      .out_ready(scrub_w_take && w_high),
      .out_data (prefetch_word),
      .count    (prefetch_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_high <= 1'b0;
    end else if (ctrl_all_abort) begin
      w_high <= 1'b0;
    end else if (scrub_w_take) begin
      w_high <= !w_high;
    end
  end

  assign scrub_w_valid = prefetch_valid && !ctrl_all_abort;
  assign scrub_w_beat  = w_high ? prefetch_word.high : prefetch_word.low;

  // WRITE RESPONSES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_write_error <= 1'b0;
    end else begin
      scrub_write_error <= scrub_response && m_ref_bresp[1];
    end
  end

  assign scrub_idle = !active && !pending_valid && !scrub_arvalid && (reads_out == '0) &&
                      (writes_out == '0) && !beat_valid && !decoded_valid && !ram_en &&
                      !rdata_valid && !prefetch_valid;

endmodule
