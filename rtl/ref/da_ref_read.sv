// Read engine: tile bursts into the cache, beat checks and fallback flags.
module da_ref_read
  import da_pkg::*;
  import da_ref_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_abort,

    // FRAME
    input  logic        frame_start,
    input  read_frame_t frame,
    input  row_t        col_row,        // output row being read out of the cache
    output row_t        rows_complete,  // rows of the frame whole in the cache
    output tile_flags_t fallback,

    // CACHE FILL
    output logic        cache_write,
    output slot_t       cache_slot,
    output slot_addr_t  cache_addr,
    output cache_word_t cache_data,

    // READ ADDRESS
    output addr_t       m_ref_araddr,
    output logic  [7:0] m_ref_arlen,
    output logic        m_ref_arvalid,
    input  logic        m_ref_arready,
    input  logic        scrub_arvalid,  // a scrub address holds the channel
    output logic        read_issue,

    // READ DATA
    input  data_t       m_ref_rdata,
    input  logic  [1:0] m_ref_rresp,
    input  logic        m_ref_rlast,
    input  logic        m_ref_rvalid,
    output logic        m_ref_rready,

    // EVENTS
    output logic read_fallback,
    output logic read_error,
    output logic read_idle
);

  // FETCH POSITION
  logic                             fetch_active;
  row_t                             fetch_row;
  tile_t                            fetch_tile;
  row_t                             row_last;
  tile_t                            tile_last;
  addr_t                            fetch_addr;
  addr_t                            next_row_addr;
  logic        [              15:0] stride;
  logic                             row_free;
  logic                             issue;
  read_count_t                      outstanding;

  // RECEIVE POSITION
  logic                             take;
  logic                             burst_end;
  row_t                             receive_row;
  tile_t                            receive_tile;
  tile_beat_t                       receive_beat;
  logic                             burst_error;

  // CHECKED BEAT
  logic                             beat_valid;
  data_t                            beat_data;
  cache_word_t                      beat_code;
  cache_word_t                      rdata_code;
  logic                             beat_error;
  logic                             beat_last;
  logic                             beat_row_last;
  slot_t                            beat_slot;
  tile_t                            beat_tile;
  tile_beat_t                       beat_index;
  logic        [WORDS_PER_BEAT-1:0] word_broken;
  logic                             tile_bad;
  logic                             tile_bad_next;

  /* verilator lint_off UNUSEDSIGNAL */
  logic                             okay_bit_unused;  // SLVERR and DECERR both have bit 1 set
  /* verilator lint_on UNUSEDSIGNAL */

  assign okay_bit_unused = m_ref_rresp[0];

  // ROW SLOT REUSE
  // Row r goes to slot r mod 4, whose previous row r - 4 is read last by
  // output row r - 3, so the fetch of row r waits until that row is read out.
  assign row_free = (fetch_row < row_t'(SLOTS)) ||
                    ({1'b0, fetch_row} <= {1'b0, col_row} + (ROW_W + 1)'(2));

  assign issue = fetch_active && row_free && !ctrl_all_abort &&
                 (!(m_ref_arvalid || scrub_arvalid) || m_ref_arready) &&
                 (outstanding != read_count_t'(REF_READS_MAX));

  assign read_issue = issue;

  // ADDRESS ISSUE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_active  <= 1'b0;
      fetch_row     <= '0;
      fetch_tile    <= '0;
      m_ref_arvalid <= 1'b0;
    end else begin
      if (ctrl_all_abort) begin
        fetch_active <= 1'b0;
      end else if (frame_start) begin
        fetch_active <= frame.use_reference;
        fetch_row    <= '0;
        fetch_tile   <= '0;
      end else if (issue) begin
        if (fetch_tile == tile_last) begin
          fetch_tile <= '0;
          fetch_row  <= fetch_row + 1'b1;
          if (fetch_row == row_last) fetch_active <= 1'b0;
        end else begin
          fetch_tile <= fetch_tile + 1'b1;
        end
      end

      if (issue) begin
        m_ref_arvalid <= 1'b1;
      end else if (m_ref_arready) begin
        m_ref_arvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (frame_start) begin
      fetch_addr    <= frame.base;
      next_row_addr <= frame.base + addr_t'(frame.stride);
      stride        <= frame.stride;
      row_last      <= frame.height - 1'b1;
      tile_last     <= tile_t'((frame.width >> $clog2(REF_TILE_PX)) - 1'b1);
    end else if (issue) begin
      if (fetch_tile == tile_last) begin
        fetch_addr    <= next_row_addr;
        next_row_addr <= next_row_addr + addr_t'(stride);
      end else begin
        fetch_addr <= fetch_addr + addr_t'(TILE_BYTES);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) m_ref_araddr <= fetch_addr;
  end

  assign m_ref_arlen = 8'(TILE_BEATS - 1);

  // OUTSTANDING BURSTS
  assign take        = m_ref_rvalid && m_ref_rready;
  assign burst_end   = take && m_ref_rlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding  <= '0;
      m_ref_rready <= 1'b0;
    end else begin
      m_ref_rready <= 1'b1;
      if (issue && !burst_end) begin
        outstanding <= outstanding + 1'b1;
      end else if (burst_end && !issue) begin
        outstanding <= outstanding - 1'b1;
      end
    end
  end

  // RECEIVE POSITION
  // Responses of the one ID come back in issue order, so the position of
  // every beat follows from the count of beats taken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      receive_row  <= '0;
      receive_tile <= '0;
      receive_beat <= '0;
    end else if (ctrl_all_abort || frame_start) begin
      receive_row  <= '0;
      receive_tile <= '0;
      receive_beat <= '0;
    end else if (take) begin
      if (m_ref_rlast) begin
        receive_beat <= '0;
        if (receive_tile == tile_last) begin
          receive_tile <= '0;
          receive_row  <= receive_row + 1'b1;
        end else begin
          receive_tile <= receive_tile + 1'b1;
        end
      end else begin
        receive_beat <= receive_beat + 1'b1;
      end
    end
  end

  // READ ERRORS
  // A burst with an error beat counts during an abort too.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_error <= 1'b0;
      read_error  <= 1'b0;
    end else begin
      read_error <= burst_end && (burst_error || m_ref_rresp[1]);
      if (burst_end) begin
        burst_error <= 1'b0;
      end else if (take && m_ref_rresp[1]) begin
        burst_error <= 1'b1;
      end
    end
  end

  // BEAT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= take && !ctrl_all_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      beat_data     <= m_ref_rdata;
      beat_code     <= rdata_code;
      beat_error    <= m_ref_rresp[1];
      beat_last     <= m_ref_rlast;
      beat_row_last <= (receive_tile == tile_last);
      beat_slot     <= slot_t'(receive_row);
      beat_tile     <= receive_tile;
      beat_index    <= receive_beat;
    end
  end

  // CACHE FILL
  // The cache code is computed ahead of the beat register, so the macro
  // data pins see a flop.
  for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : gen_encode
    da_secded_enc #(
        .DATA_W(REF_W)
    ) u_encode (
        .data(m_ref_rdata[word*REF_W+:REF_W]),
        .code(rdata_code[word*CACHE_CODE_W+:CACHE_CODE_W])
    );
  end

  assign cache_write = beat_valid && !ctrl_all_abort;
  assign cache_slot  = beat_slot;
  assign cache_addr  = slot_addr_t'({beat_tile, beat_index});
  assign cache_data  = beat_code;

  // WORD CHECKS
  // Only a broken head drops the tile, so synthesis keeps the head decode
  // alone and the mantissa-and-history correction never reaches this stage.
  for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : gen_word
    /* verilator lint_off UNUSEDSIGNAL */
    hdr_t                     sample;
    logic        [HIST_W-1:0] history;
    ref_status_t              status;
    /* verilator lint_on UNUSEDSIGNAL */

    da_ref_dec u_decode (
        .word   (beat_data[word*REF_W+:REF_W]),
        .sample (sample),
        .history(history),
        .status (status)
    );

    assign word_broken[word] = status.broken;
  end

  // TILE FLAGS AND COMPLETE ROWS
  assign tile_bad_next = tile_bad || beat_error || (|word_broken);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_bad      <= 1'b0;
      rows_complete <= '0;
      read_fallback <= 1'b0;
    end else if (ctrl_all_abort || frame_start) begin
      tile_bad      <= 1'b0;
      rows_complete <= '0;
      read_fallback <= 1'b0;
    end else begin
      read_fallback <= beat_valid && beat_last && tile_bad_next;
      if (beat_valid) begin
        tile_bad <= beat_last ? 1'b0 : tile_bad_next;
        if (beat_last && beat_row_last) rows_complete <= rows_complete + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid && beat_last) fallback[beat_slot][beat_tile] <= tile_bad_next;
  end

  assign read_idle = (outstanding == '0) && !m_ref_arvalid && !beat_valid;

endmodule
