// Reference DMA invariants: read limit, cache port, frame bookkeeping and abort.
module da_ref_checker
  import da_pkg::*;
  import da_ref_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_abort,
    input logic ref_ctrl_idle,
    input logic ctrl_ref_valid,
    input logic queue_in_ready,
    input logic write_frame_done,
    input logic [1:0] writes_pending,
    input logic frame_start,
    input logic fill_valid,
    input slot_t fill_slot,
    input logic cache_read,
    input slot_t [REF_ROWS-1:0] cache_slot,
    input logic m_ref_arvalid,
    input logic m_ref_arready,
    input logic m_ref_rvalid,
    input logic m_ref_rready,
    input logic m_ref_rlast,
    input logic m_ref_awvalid,
    input logic m_ref_wvalid,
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
    input logic ref_tnr_ready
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
    .queue_in_ready  (queue_in_ready),
    .write_frame_done(write_frame_done),
    .writes_pending  (writes_pending),
    .frame_start     (frame_start),
    .fill_valid      (fill_valid),
    .fill_slot       (fill_slot),
    .cache_read      (cache_read),
    .cache_slot      (cache_slot),
    .m_ref_arvalid   (m_ref_arvalid),
    .m_ref_arready   (m_ref_arready),
    .m_ref_rvalid    (m_ref_rvalid),
    .m_ref_rready    (m_ref_rready),
    .m_ref_rlast     (m_ref_rlast),
    .m_ref_awvalid   (m_ref_awvalid),
    .m_ref_wvalid    (m_ref_wvalid),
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
    .ref_tnr_ready   (ref_tnr_ready)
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
