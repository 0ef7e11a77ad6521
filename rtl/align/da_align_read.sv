// Merged line readout: sequencing, decode, marks, events and the output buffer.
module da_align_read
  import da_pkg::*;
  import da_align_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             ctrl_all_abort,
    input frame_cfg_t [1:0] regs_all_frame,

    // ACCEPTED FRAMES
    input  logic   check_read_accept,
    input  stamp_t ctrl_align_stamp,
    output logic   read_check_room,

    // POOL
    input  logic                       pool_read_ready,
    output logic                       read_pool_four,
    output logic                       read_pool_start,
    output logic                       read_pool_issue,
    output beat_idx_t                  read_pool_addr,
    output logic                       read_pool_release,
    input  pool_word_t [EXPOSURES-1:0] pool_read_word,

    // MERGED BEATS AND EVENTS
    output logic         align_fe_valid,
    output raw_beat_t    align_fe_beat,
    input  logic         fe_align_ready,
    output event_count_t align_regs_corrected,
    output event_count_t align_regs_uncorrectable,
    output logic         read_idle
);

  localparam int unsigned PIXELS = EXPOSURES * LANES;
  localparam int unsigned BEAT_BITS = $bits(raw_beat_t);
  localparam int unsigned FRAME_COUNT_W = $clog2(3);

  typedef logic [CREDIT_W-1:0] credit_t;

  // FRAME RECORDS
  logic                       frame_valid;
  logic                       frame_room;
  stamp_t                     frame_stamp;
  logic   [FRAME_COUNT_W-1:0] frame_count;
  logic                       frame_pop;

  // Two frames at most are in flight, so a third record is never pushed.
  da_fifo #(
      .WIDTH($bits(stamp_t)),
      .DEPTH(2)
  ) u_frames (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctrl_all_abort),
      .in_valid (check_read_accept && !ctrl_all_abort),
      .in_ready (frame_room),
      .in_data  (ctrl_align_stamp),
      .out_valid(frame_valid),
      .out_ready(frame_pop),
      .out_data (frame_stamp),
      .count    (frame_count)
  );

  assign read_check_room = frame_room;

  // The exposures of a merged line follow the frame that it belongs to, so a
  // frame of either mode can follow one of the other with lines still held.
  assign read_pool_four  = frame_valid && regs_all_frame[frame_stamp.ctx].four_exposures;

  // LINE SEQUENCER
  logic      active_q;
  beat_idx_t addr_q;
  beat_idx_t last_beat_q;
  row_t      line_q;
  row_t      last_line_q;
  stamp_t    stamp_q;
  credit_t   credit_q;
  logic      issue;
  logic      line_end;
  logic      frame_end;
  logic      out_pop;
  read_tag_t tag_s0;

  assign read_pool_start   = !active_q && pool_read_ready && frame_valid && !ctrl_all_abort;
  assign issue             = active_q && (credit_q != '0);
  assign line_end          = issue && (addr_q == last_beat_q);
  assign frame_end         = line_end && (line_q == last_line_q);
  assign frame_pop         = frame_end;
  assign read_pool_issue   = issue;
  assign read_pool_addr    = addr_q;
  assign read_pool_release = line_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q    <= 1'b0;
      addr_q      <= '0;
      last_beat_q <= '0;
      line_q      <= '0;
      last_line_q <= '0;
      stamp_q     <= '0;
    end else if (ctrl_all_abort) begin
      active_q <= 1'b0;
      addr_q   <= '0;
      line_q   <= '0;
    end else if (read_pool_start) begin
      active_q    <= 1'b1;
      addr_q      <= '0;
      last_beat_q <= beat_idx_t'(regs_all_frame[frame_stamp.ctx].width >> 1) - 1'b1;
      last_line_q <= regs_all_frame[frame_stamp.ctx].height - 1'b1;
      stamp_q     <= frame_stamp;
    end else if (issue) begin
      addr_q <= addr_q + 1'b1;
      if (line_end) begin
        active_q <= 1'b0;
        line_q   <= frame_end ? '0 : line_q + 1'b1;
      end
    end
  end

  // OUTPUT CREDITS
  // A read is issued only while the output FIFO has room for it and for
  // every read still in the pipeline, so the pipeline never stalls.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= credit_t'(OUT_DEPTH);
    end else if (ctrl_all_abort) begin
      credit_q <= credit_t'(OUT_DEPTH);
    end else begin
      credit_q <= credit_q - credit_t'(issue) + credit_t'(out_pop);
    end
  end

  // READ PIPELINE
  read_tag_t tag_s1;
  read_tag_t tag_s2;

  always_comb begin
    tag_s0          = '0;
    tag_s0.valid    = issue;
    tag_s0.mark.sof = (line_q == '0) && (addr_q == '0);
    tag_s0.mark.eol = line_end;
    tag_s0.mark.eof = frame_end;
    tag_s0.stamp    = stamp_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_s1 <= '0;
      tag_s2 <= '0;
    end else if (ctrl_all_abort) begin
      tag_s1 <= '0;
      tag_s2 <= '0;
    end else begin
      tag_s1 <= tag_s0;
      tag_s2 <= tag_s1;
    end
  end

  // DECODE
  raw_t        [EXPOSURES-1:0][LANES-1:0] data_s2;
  ecc_status_t [EXPOSURES-1:0][LANES-1:0] status_s2;

  for (genvar e = 0; e < EXPOSURES; e++) begin : g_decode
    da_ecc_pair_dec #(
        .DATA_W(RAW_W)
    ) u_dec (
        .word    (pool_read_word[e]),
        .data_a  (data_s2[e][0]),
        .data_b  (data_s2[e][1]),
        .status_a(status_s2[e][0]),
        .status_b(status_s2[e][1])
    );
  end

  logic                   valid_s3;
  raw_beat_t              beat_s3;
  logic      [PIXELS-1:0] corrected_s3;
  logic      [PIXELS-1:0] lost_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3     <= 1'b0;
      corrected_s3 <= '0;
      lost_s3      <= '0;
    end else if (ctrl_all_abort) begin
      valid_s3     <= 1'b0;
      corrected_s3 <= '0;
      lost_s3      <= '0;
    end else begin
      valid_s3 <= tag_s2.valid;
      for (int unsigned e = 0; e < EXPOSURES; e++) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          corrected_s3[e*LANES+lane] <= tag_s2.valid && status_s2[e][lane].corrected;
          lost_s3[e*LANES+lane]      <= tag_s2.valid && status_s2[e][lane].uncorrectable;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tag_s2.valid) begin
      beat_s3.mark  <= tag_s2.mark;
      beat_s3.stamp <= tag_s2.stamp;
      for (int unsigned e = 0; e < EXPOSURES; e++) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          beat_s3.px[e][lane].flag  <= status_s2[e][lane].uncorrectable;
          beat_s3.px[e][lane].value <= data_s2[e][lane];
        end
      end
    end
  end

  // EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_regs_corrected     <= '0;
      align_regs_uncorrectable <= '0;
    end else begin
      align_regs_corrected     <= event_count_t'($countones(corrected_s3));
      align_regs_uncorrectable <= event_count_t'($countones(lost_s3));
    end
  end

  // OUTPUT BUFFER
  logic                 out_valid;
  logic                 out_ready;
  logic [BEAT_BITS-1:0] out_data;
  logic [ CREDIT_W-1:0] out_count;
  /* verilator lint_off UNUSEDSIGNAL */  // the credits keep room for every beat in the pipeline
  logic                 out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  da_fifo #(
      .WIDTH(BEAT_BITS),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctrl_all_abort),
      .in_valid (valid_s3),
      .in_ready (out_in_ready),
      .in_data  (beat_s3),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (out_count)
  );

  assign out_pop = out_valid && out_ready;

  da_skid #(
      .WIDTH(BEAT_BITS)
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctrl_all_abort),
      .in_valid (out_valid),
      .in_ready (out_ready),
      .in_data  (out_data),
      .out_valid(align_fe_valid),
      .out_ready(fe_align_ready),
      .out_data (align_fe_beat)
  );

  assign read_idle = !active_q && !tag_s1.valid && !tag_s2.valid && !valid_s3 && (out_count == '0)
                     && !align_fe_valid && (frame_count == '0);

endmodule
