// Reference DMA invariants: read limit, cache port, frame order per camera, buffers and abort.
module da_ref_checker
  import da_pkg::*;
  import da_ref_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_abort,
    input logic ref_ctrl_idle,
    input logic ctrl_ref_valid,
    input stamp_t ctrl_ref_stamp,
    input frame_cfg_t [1:0] regs_all_frame,
    input tnr_cfg_t [1:0] regs_tnr_cfg,
    input logic queue_in_ready,
    input logic write_frame_done,
    input logic frame_done,
    input logic [1:0] writes_pending,
    input logic frame_start,
    input logic start_use,
    input logic reading,
    input logic col_done,
    input logic fill_valid,
    input slot_t fill_slot,
    input logic cache_read,
    input slot_t [REF_ROWS-1:0] cache_slot,
    input addr_t m_ref_araddr,
    input logic m_ref_arvalid,
    input logic m_ref_arready,
    input logic m_ref_rvalid,
    input logic m_ref_rready,
    input logic m_ref_rlast,
    input addr_t m_ref_awaddr,
    input logic m_ref_awvalid,
    input logic m_ref_awready,
    input logic m_ref_wvalid,
    input logic [1:0] m_ref_bresp,
    input logic m_ref_bvalid,
    input logic m_ref_bready,
    input logic column_offer,
    input logic column_room,
    input mark_t column_mark,
    input logic column_use,
    input logic [REF_ROWS-1:0] column_fallback,
    input logic [REF_ROWS-1:0][LANES-1:0] column_fail,
    input logic [REF_ROWS-1:0][LANES-1:0] column_usable,
    input row_t row_last,
    input event_count_t cache_flagged,
    input logic ref_tnr_valid,
    input logic tnr_ref_valid,
    input mark_t tnr_ref_mark,
    input logic ref_tnr_ready,
    input logic scrub_write_error,
    input logic scrub_camera
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // OUTSTANDING READS, COUNTED FROM THE RISE OF ARVALID
  logic ar_waiting;
  int unsigned reads_issued;
  int unsigned reads_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_waiting   <= 1'b0;
      reads_issued <= 0;
      reads_done   <= 0;
    end else begin
      ar_waiting <= m_ref_arvalid && !m_ref_arready;
      if (m_ref_arvalid && !ar_waiting) reads_issued <= reads_issued + 1;
      if (m_ref_rvalid && m_ref_rready && m_ref_rlast) reads_done <= reads_done + 1;
    end
  end

  a_read_limit :
  assert property (reads_issued - reads_done <= REF_READS_MAX)
  else $error("%0d read bursts outstanding", reads_issued - reads_done);

  // CACHE
  a_cache_single_port :
  assert property (fill_valid && cache_read |->
                   fill_slot != cache_slot[0] && fill_slot != cache_slot[1] &&
                   fill_slot != cache_slot[2])
  else $error("slot %0d read and written in one cycle", fill_slot);

  // The column pipeline cannot hold a column back, so the credit check must
  // leave room for every column in the RAM and check stages.
  a_column_room :
  assert property (column_offer |-> column_room)
  else $error("column leaves the check stage with the column FIFO full");

  // CACHE FAILURES
  // Output row of the column in the check stage, from its marks.
  localparam int unsigned ROW_ABOVE = 0;
  localparam int unsigned ROW_CENTRE = 1;

  int unsigned offer_row;
  int unsigned column_row;
  int unsigned last_read_fails;
  int unsigned count_expected[2];

  assign column_row = column_mark.sof ? 0 : offer_row;

  // Row y - 1 is read for the last time as the top row of output row y, and
  // row H - 1 as the centre of the last output row.
  always_comb begin
    last_read_fails = 0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (column_row != 0 && column_use && !column_fallback[ROW_ABOVE]) begin
        last_read_fails += 32'(column_fail[ROW_ABOVE][lane]);
      end
      if (column_row == 32'(row_last) && column_use && !column_fallback[ROW_CENTRE]) begin
        last_read_fails += 32'(column_fail[ROW_CENTRE][lane]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_row      <= 0;
      count_expected <= '{0, 0};
    end else begin
      if (column_offer) offer_row <= column_mark.eol ? column_row + 1 : column_row;
      count_expected[0] <= column_offer ? last_read_fails : 0;
      count_expected[1] <= count_expected[0];
    end
  end

  a_cache_fail_not_usable :
  assert property (column_offer |-> (column_fail & column_usable) == '0)
  else $error("word that the cache code could not correct leaves usable");

  a_cache_flagged_last_read :
  assert property (32'(cache_flagged) == count_expected[1])
  else $error("%0d cache failures counted, %0d failed words at their last read",
              cache_flagged, count_expected[1]);

  // FRAMES
  a_queue_room :
  assert property (ctrl_ref_valid |-> queue_in_ready)
  else $error("frame start with the frame queue full");

  a_done_after_start :
  assert property (write_frame_done |-> writes_pending != '0 || frame_start)
  else $error("reference writes of a frame done before its read side started");

  // FRAMES OF BOTH CAMERAS
  // Every frame accepted since reset or the last abort, in order. Write bursts
  // and B responses go to the frames in order. A frame's burst count follows
  // from its size at its sof beat, because bases and strides are multiples of
  // 256 bytes, so a row takes one burst per 64 pixels or part of them.
  typedef struct {
    logic camera;
    logic ctx;
    logic ref_read;
    logic ref_write;
    logic no_history;
    int previous;  // the previous frame of the same camera, -1 for none
    bit sof_taken;
    bit eof_taken;
    int unsigned bursts;
    int unsigned issued;
    int unsigned answered;
    bit error;
    bit scrub_denied;  // a scrub write of its camera failed after its previous frame
  } frame_model_t;

  frame_model_t frames[$];
  int           last_of_camera[CAMERAS];
  bit           scrub_error_since[CAMERAS];
  int unsigned  settled;  // leading frames with their writes done
  int unsigned  beat_frame;  // frame whose beats arrive
  int unsigned  started;  // frames whose reads have started
  logic         ar_first;
  int           aw_frame;
  int           b_frame;
  int           reading_frame;
  int           reading_previous;
  int           head_previous;
  logic         reading_uses;
  logic         head_uses;
  logic         reading_after_all;
  logic         reading_after_camera;
  logic         head_after_all;
  logic         head_after_camera;
  logic         read_in_buffer;
  logic         write_in_buffer;

  function automatic bit writes_done(input int k);
    return frames[k].sof_taken && frames[k].eof_taken && frames[k].answered == frames[k].bursts;
  endfunction

  function automatic bit earlier_done(input int k);
    return int'(settled) >= k;
  endfunction

  function automatic bit uses_reference(input int k, input int previous);
    return regs_tnr_cfg[frames[k].ctx].enable && !frames[k].no_history &&
        !(previous >= 0 && frames[previous].error) && !frames[k].scrub_denied;
  endfunction

  function automatic bit in_buffer(input int k, input logic buffer, input addr_t addr);
    addr_t base;
    addr_t size;
    base = regs_tnr_cfg[frames[k].ctx].ref_base[buffer];
    size = addr_t'(regs_all_frame[frames[k].ctx].height) *
        addr_t'(regs_tnr_cfg[frames[k].ctx].ref_stride);
    return addr >= base && addr - base < size;
  endfunction

  // The first frame that still takes bursts or responses.
  function automatic int open_frame(input bit responses);
    for (int k = int'(settled); k < frames.size(); k++) begin
      if (!frames[k].sof_taken) return -1;
      if ((responses ? frames[k].answered : frames[k].issued) != frames[k].bursts) return k;
    end
    return -1;
  endfunction

  assign ar_first = m_ref_arvalid && !ar_waiting && !ctrl_all_abort;

  always_comb begin
    reading_frame        = int'(started) - 1;
    reading_previous     = -1;
    head_previous        = -1;
    reading_uses         = 1'b0;
    head_uses            = 1'b0;
    reading_after_all    = 1'b0;
    reading_after_camera = 1'b0;
    head_after_all       = 1'b0;
    head_after_camera    = 1'b0;
    read_in_buffer       = 1'b0;
    write_in_buffer      = 1'b0;
    aw_frame             = open_frame(0);
    b_frame              = open_frame(1);
    if (reading_frame >= 0 && reading_frame < frames.size()) begin
      reading_previous     = frames[reading_frame].previous;
      reading_uses         = uses_reference(reading_frame, reading_previous);
      reading_after_all    = earlier_done(reading_frame);
      reading_after_camera = reading_previous < 0 || writes_done(reading_previous);
      read_in_buffer = in_buffer(reading_frame, frames[reading_frame].ref_read, m_ref_araddr);
    end
    if (started < frames.size()) begin
      head_previous     = frames[started].previous;
      head_uses         = uses_reference(int'(started), head_previous);
      head_after_all    = earlier_done(int'(started));
      head_after_camera = head_previous < 0 || writes_done(head_previous);
    end
    if (aw_frame >= 0) write_in_buffer = in_buffer(aw_frame, frames[aw_frame].ref_write, m_ref_awaddr);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || ctrl_all_abort) begin
      frames.delete();
      last_of_camera = '{default: -1};
      scrub_error_since = '{default: 0};
      settled = 0;
      beat_frame <= 0;
      started    <= 0;
    end else begin
      if (frame_start) started <= started + 1;
      if (tnr_ref_valid && ref_tnr_ready && beat_frame < frames.size()) begin
        if (tnr_ref_mark.sof) begin
          frames[beat_frame].sof_taken = 1'b1;
          frames[beat_frame].bursts = regs_tnr_cfg[frames[beat_frame].ctx].enable ?
              32'(regs_all_frame[frames[beat_frame].ctx].height) *
              ((32'(regs_all_frame[frames[beat_frame].ctx].width) + 63) / 64) : 0;
        end
        if (tnr_ref_mark.eof && frames[beat_frame].sof_taken) begin
          frames[beat_frame].eof_taken = 1'b1;
          beat_frame <= beat_frame + 1;
        end
      end
      if (m_ref_awvalid && m_ref_awready && aw_frame >= 0) frames[aw_frame].issued++;
      if (m_ref_bvalid && m_ref_bready && b_frame >= 0) begin
        frames[b_frame].answered++;
        if (m_ref_bresp[1]) frames[b_frame].error = 1'b1;
      end
      while (settled < frames.size() && writes_done(int'(settled))) begin
        scrub_error_since[frames[settled].camera] = 0;
        settled++;
      end
      if (scrub_write_error) begin
        scrub_error_since[scrub_camera] = 1;
        for (int k = int'(started); k < frames.size(); k++) begin
          if (frames[k].camera == scrub_camera &&
              (frames[k].previous < 0 || writes_done(frames[k].previous))) begin
            frames[k].scrub_denied = 1'b1;
          end
        end
      end
      if (ctrl_ref_valid) begin
        frames.push_back('{
            camera: ctrl_ref_stamp.camera,
            ctx: ctrl_ref_stamp.ctx,
            ref_read: ctrl_ref_stamp.ref_read,
            ref_write: ctrl_ref_stamp.ref_write,
            no_history: ctrl_ref_stamp.no_history,
            previous: last_of_camera[ctrl_ref_stamp.camera],
            sof_taken: 1'b0,
            eof_taken: 1'b0,
            bursts: 0,
            issued: 0,
            answered: 0,
            error: 1'b0,
            scrub_denied: scrub_error_since[ctrl_ref_stamp.camera] &&
                (last_of_camera[ctrl_ref_stamp.camera] < 0 ||
                 writes_done(last_of_camera[ctrl_ref_stamp.camera]))
        });
        last_of_camera[ctrl_ref_stamp.camera] = frames.size() - 1;
      end
    end
  end

  // The reads of a frame start only once its camera's previous frame, and
  // every other earlier frame, has the last response of its writes.
  a_read_after_camera_writes :
  assert property (ar_first |-> reading_frame >= 0 && reading_after_camera)
  else $error("read of frame %0d before the writes of frame %0d, its camera's previous, are done",
              reading_frame, reading_previous);

  a_read_after_all_writes :
  assert property (ar_first |-> reading_after_all)
  else $error("read of frame %0d before the writes of an earlier frame are done", reading_frame);

  a_start_after_camera_writes :
  assert property (frame_start |-> head_after_camera)
  else $error("frame %0d started before the writes of frame %0d, its camera's previous, are done",
              started, head_previous);

  a_start_after_all_writes :
  assert property (frame_start |-> head_after_all)
  else $error("frame %0d started before the writes of an earlier frame are done", started);

  a_start_use :
  assert property (frame_start |-> start_use == head_uses)
  else $error("frame %0d of camera %0d uses the reference %0d, expected %0d", started,
              frames[started].camera, start_use, head_uses);

  a_read_needs_use :
  assert property (ar_first |-> reading_uses)
  else $error("read of frame %0d, which does not use the reference", reading_frame);

  a_read_in_buffer :
  assert property (ar_first |-> read_in_buffer)
  else $error("read of 0x%0h outside the read buffer of frame %0d", m_ref_araddr, reading_frame);

  a_write_has_frame :
  assert property (m_ref_awvalid && m_ref_awready && !ctrl_all_abort |-> aw_frame >= 0)
  else $error("write burst beyond the bursts of the frames whose beats arrived");

  a_write_in_buffer :
  assert property (m_ref_awvalid && m_ref_awready && !ctrl_all_abort && aw_frame >= 0 |->
                   write_in_buffer)
  else $error("write of 0x%0h outside the write buffer of frame %0d", m_ref_awaddr, aw_frame);

  a_response_has_frame :
  assert property (m_ref_bvalid && m_ref_bready && !ctrl_all_abort |-> b_frame >= 0)
  else $error("write response beyond the bursts of the frames whose beats arrived");

  // ABORT
  a_no_read_in_abort :
  assert property (ctrl_all_abort && !m_ref_arvalid |=> !m_ref_arvalid)
  else $error("read address issued during an abort");

  a_no_write_in_abort :
  assert property (ctrl_all_abort && !m_ref_awvalid |=> !m_ref_awvalid)
  else $error("write address issued during an abort");

  a_idle_quiet :
  assert property (ref_ctrl_idle |-> !m_ref_arvalid && !m_ref_awvalid && !m_ref_wvalid && !ref_tnr_valid)
  else $error("idle with a transfer presented");

  // FRAMES OPEN AT THE UNIT
  // A frame is open from its announcement to its frame-done pulse. The unit is
  // never idle while one is open, also between its read start and its first
  // reference beat, when neither the queue nor the write side holds it.
  int unsigned frames_open;
  int unsigned frames_open_after;

  assign frames_open_after = frames_open - 32'(frame_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_open <= 0;
    end else if (ctrl_all_abort) begin
      frames_open <= 0;
    end else begin
      frames_open <= frames_open_after + 32'(ctrl_ref_valid);
    end
  end

  a_busy_with_open_frame :
  assert property (!ctrl_all_abort && frames_open_after != 0 |-> !ref_ctrl_idle)
  else $error("idle with %0d frames open", frames_open_after);

  // READ FLAG
  // The idle output takes "being read" from this flag alone, so it must span a
  // frame from its start to its last column, whatever else keeps the unit busy.
  a_reading_from_start :
  assert property (frame_start && !ctrl_all_abort |=> reading || ctrl_all_abort)
  else $error("read flag low after a frame start");

  a_reading_to_last_column :
  assert property (reading && !col_done && !ctrl_all_abort |=> reading || ctrl_all_abort)
  else $error("read flag dropped before the last column of the frame");

  a_reading_ends :
  assert property (col_done && !ctrl_all_abort |=> !reading)
  else $error("read flag held after the last column of the frame");

  a_abort_takes_beats :
  assert property (ctrl_all_abort |-> ref_tnr_ready)
  else $error("beat refused during an abort");

  wire unused_beat = tnr_ref_valid;

endmodule

bind da_ref_dma da_ref_checker u_ref_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .ctrl_all_abort  (ctrl_all_abort),
    .ref_ctrl_idle   (ref_ctrl_idle),
    .ctrl_ref_valid  (ctrl_ref_valid),
    .ctrl_ref_stamp  (ctrl_ref_stamp),
    .regs_all_frame  (regs_all_frame),
    .regs_tnr_cfg    (regs_tnr_cfg),
    .queue_in_ready  (queue_in_ready),
    .write_frame_done(write_frame_done),
    .frame_done      (ref_ctrl_frame_done),
    .writes_pending  (writes_pending),
    .frame_start     (frame_start),
    .start_use       (frame_next.use_reference),
    .reading         (reading),
    .col_done        (col_done),
    .fill_valid      (fill_valid),
    .fill_slot       (fill_slot),
    .cache_read      (cache_read),
    .cache_slot      (cache_slot),
    .m_ref_araddr    (read_araddr),
    .m_ref_arvalid   (read_arvalid),
    .m_ref_arready   (m_ref_arready),
    .m_ref_rvalid    (read_rvalid),
    .m_ref_rready    (m_ref_rready),
    .m_ref_rlast     (m_ref_rlast),
    .m_ref_awaddr    (m_ref_awaddr),
    .m_ref_awvalid   (m_ref_awvalid && (u_warb.aw_owner == OWNER_FRAME)),
    .m_ref_awready   (m_ref_awready),
    .m_ref_wvalid    (m_ref_wvalid),
    .m_ref_bresp     (m_ref_bresp),
    .m_ref_bvalid    (write_response),
    .m_ref_bready    (1'b1),
    .column_offer    (u_col.check_valid && !ctrl_all_abort),
    .column_room     (u_col.column_in_ready),
    .column_mark     (u_col.column.mark),
    .column_use      (u_col.check_use),
    .column_fallback (u_col.check_fallback),
    .column_fail     (u_col.column_fail),
    .column_usable   (u_col.column.usable),
    .row_last        (u_col.row_last),
    .cache_flagged   (ref_regs_events.cache_flagged),
    .ref_tnr_valid   (ref_tnr_valid),
    .tnr_ref_valid   (tnr_ref_valid),
    .tnr_ref_mark    (tnr_ref_beat.mark),
    .ref_tnr_ready   (ref_tnr_ready),
    .scrub_write_error(scrub_write_error),
    .scrub_camera     (ref_regs_events.scrub.camera)
);

// Reference read engine: beats into the slot and words of their burst, and no row overwritten early.
module da_ref_read_checker
  import da_pkg::*;
  import da_ref_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        ctrl_all_abort,
    input logic        frame_start,
    input read_frame_t frame,
    input row_t        col_row,
    input logic        cache_write,
    input slot_t       cache_slot,
    input slot_addr_t  cache_addr,
    input addr_t       m_ref_araddr,
    input logic        m_ref_arvalid,
    input logic        m_ref_arready,
    input logic        m_ref_rvalid,
    input logic        m_ref_rready,
    input logic        m_ref_rlast
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // BURSTS IN ISSUE ORDER
  // The row and tile of every burst follow from its address and the frame's
  // base and stride. Its beats come back in issue order, and each one must
  // reach the cache in the next cycle at slot row mod 4, word tile * 4 + beat.
  typedef struct {
    int unsigned row;
    int unsigned tile;
  } tile_pos_t;

  tile_pos_t   bursts[$];
  tile_pos_t   issued;
  addr_t       base;
  int unsigned stride;
  logic        ar_waiting;
  logic        ar_new;
  logic        take;
  int unsigned beat;
  logic        expect_write;
  int unsigned expect_row;
  int unsigned expect_slot;
  int unsigned expect_addr;

  assign ar_new = m_ref_arvalid && !ar_waiting;
  assign take   = m_ref_rvalid && m_ref_rready;

  always_comb begin
    issued.row  = 32'((m_ref_araddr - base) / addr_t'(stride));
    issued.tile = 32'(((m_ref_araddr - base) % addr_t'(stride)) / TILE_BYTES);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts.delete();
      ar_waiting   <= 1'b0;
      beat         <= 0;
      expect_write <= 1'b0;
      base         <= '0;
      stride       <= 1;
    end else begin
      ar_waiting   <= m_ref_arvalid && !m_ref_arready;
      expect_write <= 1'b0;
      if (frame_start) begin
        base   <= frame.base;
        stride <= (frame.stride == '0) ? 1 : 32'(frame.stride);
      end
      if (take && bursts.size() != 0) begin
        expect_write <= !ctrl_all_abort;
        expect_row   <= bursts[0].row;
        expect_slot  <= bursts[0].row % SLOTS;
        expect_addr  <= bursts[0].tile * TILE_BEATS + beat;
        beat         <= m_ref_rlast ? 0 : beat + 1;
        if (m_ref_rlast) void'(bursts.pop_front());
      end
      if (ar_new) bursts.push_back(issued);
    end
  end

  a_beat_expected :
  assert property (take |-> bursts.size() != 0)
  else $error("reference read beat with no burst issued");

  a_beat_to_its_tile :
  assert property (expect_write && !ctrl_all_abort |->
                   cache_write && 32'(cache_slot) == expect_slot && 32'(cache_addr) == expect_addr)
  else $error("reference beat of row %0d went to slot %0d word %0d, expected slot %0d word %0d",
              expect_row, cache_slot, cache_addr, expect_slot, expect_addr);

  a_write_needs_beat :
  assert property (cache_write |-> expect_write)
  else $error("reference cache written with no beat");

  // Slot r mod 4 held row r - 4, which output row r - 3 reads last, so row r
  // is fetched only once that output row is done, and written no earlier.
  a_row_fetched_after_read :
  assert property (ar_new && issued.row >= SLOTS |-> 32'(col_row) + 2 >= issued.row)
  else $error("row %0d fetched while output row %0d still reads row %0d",
              issued.row, col_row, issued.row - SLOTS);

  a_row_read_before_overwrite :
  assert property (expect_write && !ctrl_all_abort && expect_row >= SLOTS |->
                   32'(col_row) + 2 >= expect_row)
  else $error("row %0d written over row %0d while output row %0d reads it",
              expect_row, expect_row - SLOTS, col_row);

endmodule

bind da_ref_read da_ref_read_checker u_ref_read_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctrl_all_abort(ctrl_all_abort),
    .frame_start   (frame_start),
    .frame         (frame),
    .col_row       (col_row),
    .cache_write   (cache_write),
    .cache_slot    (cache_slot),
    .cache_addr    (cache_addr),
    .m_ref_araddr  (m_ref_araddr),
    .m_ref_arvalid (m_ref_arvalid),
    .m_ref_arready (m_ref_arready),
    .m_ref_rvalid  (m_ref_rvalid),
    .m_ref_rready  (m_ref_rready),
    .m_ref_rlast   (m_ref_rlast)
);

// Tile cache: the row-select register follows the read one cycle later, from the first cycle after reset.
module da_ref_cache_checker (
    input logic clk,
    input logic rst_n,
    input logic read_valid,
    input logic ram_valid
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  assert property (ram_valid == $past(read_valid))
  else $error("da_ref_cache %m: row select out of step with the read");

endmodule

bind da_ref_cache da_ref_cache_checker u_ref_cache_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .read_valid(read_valid),
    .ram_valid (ram_valid)
);

// Rest scrub on the shared channels: AR and AW arbitration, owner queues, W order, scrub writes.
module da_ref_scrub_checker
  import da_pkg::*;
  import da_ref_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             ctrl_all_abort,
    input logic                             ref_ctrl_idle,
    input logic                             ctrl_ref_valid,
    input logic                             ctrl_ref_camera,
    input logic                             ctrl_ref_scrub_buffer,
    input frame_cfg_t [        CAMERAS-1:0] regs_ref_active_frame,
    input tnr_cfg_t   [        CAMERAS-1:0] regs_ref_active_tnr,
    input logic                             sweep_request,
    input logic                             sweep_end,
    input logic                             sweep_pending,
    input logic                             sweep_start,
    input logic                             read_arvalid,
    input logic                             scrub_arvalid,
    input logic                             frame_start,
    input logic                             frame_camera,
    input logic                             owner_valid,
    input logic                             owner,
    input logic                             owner_in_ready,
    input addr_t                            m_ref_araddr,
    input logic       [                7:0] m_ref_arlen,
    input logic                             m_ref_arvalid,
    input logic                             m_ref_arready,
    input logic                             m_ref_rvalid,
    input logic                             m_ref_rready,
    input logic                             m_ref_rlast,
    input addr_t                            m_ref_awaddr,
    input logic       [                7:0] m_ref_awlen,
    input logic                             m_ref_awvalid,
    input logic                             m_ref_awready,
    input logic                             aw_owner,
    input logic                             scrub_aw_grant,
    input logic                             jobs_in_ready,
    input logic                             order_in_ready,
    input data_t                            m_ref_wdata,
    input logic       [         STRB_W-1:0] m_ref_wstrb,
    input logic                             m_ref_wlast,
    input logic                             m_ref_wvalid,
    input logic                             m_ref_wready,
    input logic                             w_owner,
    input logic                             m_ref_bvalid,
    input logic                             m_ref_bready
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int unsigned WORD_BYTES = REF_W / 8;

  // SWEPT BUFFERS
  // The buffer of every accepted sweep, from the camera's active set at its
  // frame start. Sweeps run in order, so the head one is the running sweep.
  typedef struct {
    logic camera;
    addr_t base;
    int unsigned stride;
    int unsigned row_bytes;
    int unsigned height;
  } swept_t;

  typedef struct {
    logic owner;
    int unsigned len;
  } burst_owner_t;

  swept_t       swept[$];
  logic         ar_waiting;
  logic         aw_waiting;
  logic         ar_owners[$];
  logic         b_owners[$];
  burst_owner_t w_order[$];
  int unsigned  w_beat;
  int unsigned  scrub_reads;
  int unsigned  scrub_writes;
  int unsigned  frame_writes;
  logic         scrub_write_inside;
  logic         scrub_camera_busy;

  always_comb begin
    scrub_write_inside = 1'b0;
    scrub_camera_busy  = 1'b0;
    if (swept.size() != 0) begin
      scrub_write_inside = m_ref_awaddr >= swept[0].base &&
          32'(m_ref_awaddr - swept[0].base) / swept[0].stride < swept[0].height &&
          32'(m_ref_awaddr - swept[0].base) % swept[0].stride + 16 * (32'(m_ref_awlen) + 1) <=
          swept[0].row_bytes;
      scrub_camera_busy = swept[0].camera == frame_camera && (scrub_reads + scrub_writes != 0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swept.delete();
      ar_owners.delete();
      b_owners.delete();
      w_order.delete();
      ar_waiting   <= 1'b0;
      aw_waiting   <= 1'b0;
      w_beat       <= 0;
      scrub_reads  <= 0;
      scrub_writes <= 0;
      frame_writes <= 0;
    end else begin
      ar_waiting <= m_ref_arvalid && !m_ref_arready;
      aw_waiting <= m_ref_awvalid && !m_ref_awready;
      if (ctrl_all_abort) swept.delete();
      if (sweep_end && swept.size() != 0) void'(swept.pop_front());
      if (sweep_request) begin
        swept.push_back('{
            camera: !ctrl_ref_camera,
            base: regs_ref_active_tnr[!ctrl_ref_camera].ref_base[ctrl_ref_scrub_buffer],
            stride: 32'(regs_ref_active_tnr[!ctrl_ref_camera].ref_stride),
            row_bytes: 4 * 32'(regs_ref_active_frame[!ctrl_ref_camera].width),
            height: 32'(regs_ref_active_frame[!ctrl_ref_camera].height)
        });
      end

      scrub_reads <= scrub_reads + 32'(m_ref_arvalid && !ar_waiting && scrub_arvalid) -
          32'(m_ref_rvalid && m_ref_rready && m_ref_rlast && ar_owners.size() != 0 && ar_owners[0]);
      if (m_ref_rvalid && m_ref_rready && m_ref_rlast && ar_owners.size() != 0) begin
        void'(ar_owners.pop_front());
      end
      if (m_ref_arvalid && m_ref_arready) ar_owners.push_back(scrub_arvalid);

      if (m_ref_awvalid && !aw_waiting) begin
        w_order.push_back('{owner: aw_owner, len: 32'(m_ref_awlen)});
        b_owners.push_back(aw_owner);
      end
      if (m_ref_wvalid && m_ref_wready) begin
        w_beat <= m_ref_wlast ? 0 : w_beat + 1;
        if (m_ref_wlast && w_order.size() != 0) void'(w_order.pop_front());
      end
      scrub_writes <= scrub_writes + 32'(m_ref_awvalid && !aw_waiting && aw_owner) -
          32'(m_ref_bvalid && m_ref_bready && b_owners.size() != 0 && b_owners[0]);
      frame_writes <= frame_writes + 32'(m_ref_awvalid && !aw_waiting && !aw_owner) -
          32'(m_ref_bvalid && m_ref_bready && b_owners.size() != 0 && !b_owners[0]);
      if (m_ref_bvalid && m_ref_bready && b_owners.size() != 0) void'(b_owners.pop_front());
    end
  end

  // READ CHANNEL
  a_scrub_ar_yields :
  assert property (scrub_arvalid |-> !read_arvalid)
  else $error("scrub and frame read addresses presented together");

  a_ar_stable :
  assert property (m_ref_arvalid && !m_ref_arready |=>
                   m_ref_arvalid && $stable(m_ref_araddr) && $stable(m_ref_arlen))
  else $error("read address changed while it waits for arready");

  a_owner_no_overflow :
  assert property (m_ref_arvalid && m_ref_arready |-> owner_in_ready)
  else $error("read owner queue full at an address handshake");

  a_owner_no_underflow :
  assert property (m_ref_rvalid |-> owner_valid)
  else $error("R beat with the read owner queue empty");

  a_owner_in_order :
  assert property (m_ref_rvalid && ar_owners.size() != 0 |-> owner == ar_owners[0])
  else $error("R beat steered to the wrong owner");

  a_scrub_read_limit :
  assert property (scrub_reads <= SCRUB_READS_MAX)
  else $error("%0d scrub read bursts outstanding", scrub_reads);

  // WRITE CHANNELS
  a_aw_stable :
  assert property (m_ref_awvalid && !m_ref_awready |=>
                   m_ref_awvalid && $stable(m_ref_awaddr) && $stable(m_ref_awlen))
  else $error("write address changed while it waits for awready");

  a_w_stable :
  assert property (m_ref_wvalid && !m_ref_wready |=> m_ref_wvalid && $stable(m_ref_wdata) &&
                   $stable(m_ref_wstrb) && $stable(m_ref_wlast))
  else $error("W beat changed while it waits for wready");

  // The queues take the burst in its grant cycle, the cycle before awvalid
  a_write_queues_room :
  assert property (m_ref_awvalid && !aw_waiting |-> $past(jobs_in_ready && order_in_ready))
  else $error("W or B order queue full at a write address");

  a_w_after_aw :
  assert property (m_ref_wvalid |-> w_order.size() != 0)
  else $error("W beat of a burst whose address was never presented");

  a_w_in_aw_order :
  assert property (m_ref_wvalid && w_order.size() != 0 |->
                   w_owner == w_order[0].owner && m_ref_wlast == (w_beat == w_order[0].len))
  else $error("W beat out of address order");

  a_write_limits :
  assert property (scrub_writes <= SCRUB_WRITES_MAX && frame_writes <= WRITES_MAX)
  else $error("%0d scrub and %0d frame write bursts outstanding", scrub_writes, frame_writes);

  a_scrub_write_in_buffer :
  assert property (m_ref_awvalid && !aw_waiting && aw_owner && !ctrl_all_abort |->
                   scrub_write_inside)
  else $error("scrub write of 0x%0h outside the swept buffer", m_ref_awaddr);

  a_frame_strobes :
  assert property (m_ref_wvalid && !w_owner |-> m_ref_wstrb == '1 || m_ref_wstrb == '0)
  else $error("frame beat with strobes 0x%0h", m_ref_wstrb);

  // Strobes cover whole reference words. Whether a strobed word decodes clean
  // is left to the testbenches, because flips injected into the buffer RAM
  // legally reach DRAM.
  for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : gen_word
    logic [WORD_BYTES-1:0] strobes;

    assign strobes = m_ref_wstrb[word*WORD_BYTES+:WORD_BYTES];

    a_scrub_word_strobes :
    assert property (m_ref_wvalid && w_owner |-> strobes == '0 || strobes == '1)
    else $error("scrub beat with strobes 0x%0h", m_ref_wstrb);
  end

  // SWEEPS AND FRAMES
  a_one_queued_sweep :
  assert property (sweep_request |-> !sweep_pending || sweep_start)
  else $error("sweep request with one already queued");

  a_frame_read_after_scrub :
  assert property (frame_start |=> !scrub_camera_busy)
  else $error("frame of camera %0d starts with a scrub transaction of its camera outstanding",
              frame_camera);

  a_frame_reads_without_scrub :
  assert property (read_arvalid && !$past(read_arvalid) |-> !scrub_camera_busy)
  else $error("frame read of camera %0d with a scrub transaction of its camera outstanding",
              frame_camera);

  a_no_scrub_read_in_abort :
  assert property (ctrl_all_abort && !scrub_arvalid |=> !scrub_arvalid)
  else $error("scrub read address issued during an abort");

  a_no_scrub_write_in_abort :
  assert property (ctrl_all_abort |-> !scrub_aw_grant)
  else $error("scrub write address issued during an abort");

  a_idle_without_scrub :
  assert property (ref_ctrl_idle |-> scrub_reads == 0 && scrub_writes == 0 && !scrub_arvalid)
  else $error("idle with scrub transactions outstanding");

endmodule

bind da_ref_dma da_ref_scrub_checker u_ref_scrub_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ctrl_all_abort       (ctrl_all_abort),
    .ref_ctrl_idle        (ref_ctrl_idle),
    .ctrl_ref_valid       (ctrl_ref_valid),
    .ctrl_ref_camera      (ctrl_ref_stamp.camera),
    .ctrl_ref_scrub_buffer(ctrl_ref_scrub_buffer),
    .regs_ref_active_frame(regs_ref_active_frame),
    .regs_ref_active_tnr  (regs_ref_active_tnr),
    .sweep_request        (sweep_request),
    .sweep_end            (sweep_end),
    .sweep_pending        (u_scrub.pending_valid),
    .sweep_start          (u_scrub.start),
    .read_arvalid         (read_arvalid),
    .scrub_arvalid        (scrub_arvalid),
    .frame_start          (frame_start),
    .frame_camera         (u_frames.writing_camera),
    .owner_valid          (owner_valid),
    .owner                (owner),
    .owner_in_ready       (owner_in_ready),
    .m_ref_araddr         (m_ref_araddr),
    .m_ref_arlen          (m_ref_arlen),
    .m_ref_arvalid        (m_ref_arvalid),
    .m_ref_arready        (m_ref_arready),
    .m_ref_rvalid         (m_ref_rvalid),
    .m_ref_rready         (m_ref_rready),
    .m_ref_rlast          (m_ref_rlast),
    .m_ref_awaddr         (m_ref_awaddr),
    .m_ref_awlen          (m_ref_awlen),
    .m_ref_awvalid        (m_ref_awvalid),
    .m_ref_awready        (m_ref_awready),
    .aw_owner             (u_warb.aw_owner),
    .scrub_aw_grant       (scrub_aw_grant),
    .jobs_in_ready        (u_warb.job_in_ready),
    .order_in_ready       (u_warb.order_in_ready),
    .m_ref_wdata          (m_ref_wdata),
    .m_ref_wstrb          (m_ref_wstrb),
    .m_ref_wlast          (m_ref_wlast),
    .m_ref_wvalid         (m_ref_wvalid),
    .m_ref_wready         (m_ref_wready),
    .w_owner              (u_warb.w_owner),
    .m_ref_bvalid         (m_ref_bvalid),
    .m_ref_bready         (m_ref_bready)
);
