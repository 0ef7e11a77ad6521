// The reference read engine on a small frame, with a legal slave and one tracked tile.
module ref_read_proof
  import da_pkg::*;
  import da_ref_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        ctrl_all_abort,
    input logic        frame_start,
    input read_frame_t frame,
    input row_t        col_row,
    input logic        m_ref_arready,
    input logic [1:0]  m_ref_rresp,
    input logic        m_ref_rvalid,
    input row_t        track_row,      // tile whose burst is tracked
    input tile_t       track_tile
);

  localparam int unsigned BEATS_W = 8;
  localparam int unsigned BURSTS_W = 6;
  localparam int unsigned WIDTH_MAX = 64;
  localparam int unsigned HEIGHT_MAX = 8;

  typedef logic [BEATS_W-1:0] beats_t;
  typedef logic [BURSTS_W-1:0] bursts_t;

  row_t        rows_complete;
  tile_flags_t fallback;
  logic        cache_write;
  slot_t       cache_slot;
  slot_addr_t  cache_addr;
  data_t       cache_data;
  addr_t       m_ref_araddr;
  logic [7:0]  m_ref_arlen;
  logic        m_ref_arvalid;
  logic        read_issue;
  logic        m_ref_rlast;
  logic        m_ref_rready;
  logic        read_fallback;
  logic        read_error;
  logic        read_idle;

  da_ref_read u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctrl_all_abort(ctrl_all_abort),
      .frame_start   (frame_start),
      .frame         (frame),
      .col_row       (col_row),
      .rows_complete (rows_complete),
      .fallback      (fallback),
      .cache_write   (cache_write),
      .cache_slot    (cache_slot),
      .cache_addr    (cache_addr),
      .cache_data    (cache_data),
      .m_ref_araddr  (m_ref_araddr),
      .m_ref_arlen   (m_ref_arlen),
      .m_ref_arvalid (m_ref_arvalid),
      .m_ref_arready (m_ref_arready),
      .scrub_arvalid (1'b0),
      .read_issue    (read_issue),
      .m_ref_rdata   ('0),
      .m_ref_rresp   (m_ref_rresp),
      .m_ref_rlast   (m_ref_rlast),
      .m_ref_rvalid  (m_ref_rvalid),
      .m_ref_rready  (m_ref_rready),
      .read_fallback (read_fallback),
      .read_error    (read_error),
      .read_idle     (read_idle)
  );

`ifdef FORMAL
  // RESET AT THE START
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // SLAVE
  // Bursts come back in order, four beats each, with RLAST on the fourth.
  logic    ar_waiting;
  logic    ar_new;
  logic    take;
  bursts_t accepted;  // addresses taken by the slave and not yet answered in full
  beats_t  beats_owed;  // beats owed to presented addresses
  logic [1:0] beat_of_burst;

  assign ar_new = m_ref_arvalid && !ar_waiting;
  assign take   = m_ref_rvalid && m_ref_rready;
  assign m_ref_rlast = beat_of_burst == 2'd3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_waiting    <= 1'b0;
      accepted      <= '0;
      beats_owed    <= '0;
      beat_of_burst <= '0;
    end else begin
      ar_waiting    <= m_ref_arvalid && !m_ref_arready;
      accepted      <= accepted + bursts_t'(m_ref_arvalid && m_ref_arready)
          - bursts_t'(take && m_ref_rlast);
      beats_owed    <= beats_owed + (ar_new ? beats_t'(m_ref_arlen) + 1'b1 : '0) - beats_t'(take);
      if (take) beat_of_burst <= beat_of_burst + 1'b1;
    end
  end

  always_comb begin
    if (m_ref_rvalid) assume (accepted != '0);
  end

  // FRAME SOURCE
  // Small frames with a stride of 256 or 512 bytes, which keeps the tile
  // address a shift, a start only once the frame before is whole in the cache
  // or aborted and the engine is idle, and an abort that ends only once the
  // engine is idle, as the DMA and the sequencer do.
  logic abort_before;
  read_frame_t frame_q;
  logic        framed;
  logic        frame_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_before <= 1'b0;
      framed       <= 1'b0;
      frame_open   <= 1'b0;
    end else begin
      abort_before <= ctrl_all_abort;
      if (frame_start) framed <= 1'b1;
      if (ctrl_all_abort) frame_open <= 1'b0;
      else if (frame_start) frame_open <= frame.use_reference;
      else if (rows_complete == frame_q.height) frame_open <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_start) frame_q <= frame;
  end

  always_comb begin
    if (abort_before && !ctrl_all_abort) assume (read_idle);
    if (frame_start) begin
      assume (read_idle && !frame_open && !ctrl_all_abort);
      assume (frame.width[3:0] == '0 && frame.width != '0 && 32'(frame.width) <= WIDTH_MAX);
      assume (frame.height != '0 && 32'(frame.height) <= HEIGHT_MAX);
      assume (frame.base[7:0] == '0 && frame.stride[7:0] == '0);
      assume (frame.stride == 16'd256 || frame.stride == 16'd512);
      assume (frame.base[ADDR_W-1:16] == '0);
    end
  end

  // Output rows are read in order from the start of the frame.
  row_t col_row_before;

  always_ff @(posedge clk) col_row_before <= col_row;

  always_comb begin
    if (frame_start) assume (col_row == '0);
    else if (started && rst_n) assume (col_row == col_row_before || col_row == col_row_before + 1'b1);
  end

  // TRACKED TILE
  // The burst whose address is that of the tracked tile is issued only once
  // the output row that read its slot last is done, and it delivers its
  // four beats, after those owed to earlier bursts, to the tile's own slot
  // and words.
  addr_t tracked_addr;
  logic  tracking;
  beats_t ahead;
  logic [1:0] tracked_beat;
  logic  check_valid;
  row_t  tracked_row;
  tile_t tracked_tile;
  slot_t check_slot;
  slot_addr_t check_addr;

  assign tracked_addr = frame_q.base + addr_t'(track_row) * addr_t'(frame_q.stride)
      + addr_t'(track_tile) * addr_t'(TILE_BYTES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking     <= 1'b0;
      ahead        <= '0;
      tracked_beat <= '0;
      check_valid  <= 1'b0;
    end else begin
      check_valid <= 1'b0;
      if (ctrl_all_abort || frame_start) begin
        tracking <= 1'b0;
      end else if (!tracking) begin
        if (ar_new && framed && m_ref_araddr == tracked_addr) begin
          tracking     <= 1'b1;
          ahead        <= beats_owed - beats_t'(take);
          tracked_beat <= '0;
          tracked_row  <= track_row;
          tracked_tile <= track_tile;
        end
      end else if (take) begin
        if (ahead != '0) begin
          ahead <= ahead - 1'b1;
        end else begin
          tracked_beat <= tracked_beat + 1'b1;
          check_valid  <= 1'b1;
          check_slot   <= slot_t'(tracked_row);
          check_addr   <= slot_addr_t'({tracked_tile, tracked_beat});
          if (tracked_beat == 2'd3) tracking <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    assume (32'(track_tile) < WIDTH_MAX / REF_TILE_PX);
    assume (32'(track_row) < HEIGHT_MAX);
  end

  // PROPERTIES
  bursts_t outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + bursts_t'(ar_new) - bursts_t'(take && m_ref_rlast);
    end
  end

  always_comb begin
    if (started && rst_n) begin
      assert (32'(outstanding) <= REF_READS_MAX);
`ifndef LIMITS
      if (check_valid && !ctrl_all_abort) begin
        assert (cache_write);
        assert (cache_slot == check_slot);
        assert (cache_addr == check_addr);
        if (tracked_row >= row_t'(SLOTS)) assert ({1'b0, col_row} + 2 >= {1'b0, tracked_row});
      end
      if (ar_new) assert (m_ref_arlen == 8'd3 && m_ref_araddr[5:0] == '0);
      if (ar_new && framed && m_ref_araddr == tracked_addr && track_row >= row_t'(SLOTS)) begin
        assert ({1'b0, col_row} + 2 >= {1'b0, track_row});
      end
`endif
    end
  end
`endif

endmodule
