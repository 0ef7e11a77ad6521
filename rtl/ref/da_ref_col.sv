// Column generator: three mirrored reference rows per output beat, in raster order.
module da_ref_col
  import da_pkg::*;
  import da_ref_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_abort,

    // FRAME
    input  logic        frame_start,
    /* verilator lint_off UNUSEDSIGNAL */
    input  read_frame_t frame,          // the base and stride belong to the read engine
    /* verilator lint_on UNUSEDSIGNAL */
    input  row_t        rows_complete,
    input  tile_flags_t fallback,
    output row_t        col_row,
    output logic        col_done,       // last column of the frame entered the pipeline
    output logic        col_empty,

    // CACHE READS
    output logic                       cache_read,
    output slot_t       [REF_ROWS-1:0] cache_slot,
    output slot_addr_t                 cache_addr,
    input  data_t       [REF_ROWS-1:0] cache_data,
    input  cache_fail_t                cache_fail,

    // COLUMNS
    output logic     ref_tnr_valid,
    output ref_col_t ref_tnr_col,
    input  logic     tnr_ref_col_ready,

    // EVENTS
    output event_count_t col_cache_flagged  // failed words at their last read
);

  localparam int unsigned COLUMN_DEPTH = 5;  // four columns of slack past the two RAM stages
  localparam int unsigned ROW_ABOVE = 0;
  localparam int unsigned ROW_CENTRE = 1;
  localparam int unsigned ROW_BELOW = 2;
  localparam int unsigned LANE_SHIFT = $clog2(REF_TILE_PX / LANES);

  typedef logic [$clog2(COLUMN_DEPTH+1)-1:0] column_count_t;
  typedef logic [REF_ROWS-1:0][LANES-1:0] lane_flags_t;
  typedef logic [(1 << $bits(tile_t))-1:0] tile_row_flags_t;

  // POSITION
  logic                           active;
  logic                           use_reference;
  row_t                           row_last;
  beat_idx_t                      beat_last;
  beat_idx_t                      beat;
  row_t                           need_row;
  row_t                           next_row;
  logic                           last_row;
  logic                           rows_ready;
  logic                           issue;
  logic                           issue_row_end;
  tile_t                          tile;
  slot_t           [REF_ROWS-1:0] row_slot;

  // PIPELINE
  logic                           stage_valid;
  logic                           stage_high;
  logic                           stage_use;
  mark_t                          stage_mark;
  tile_row_flags_t [REF_ROWS-1:0] row_fallback;
  logic            [REF_ROWS-1:0] stage_fallback;
  logic            [REF_ROWS-1:0] stage_last_read;
  logic                           check_valid;
  logic                           check_high;
  logic                           check_use;
  mark_t                          check_mark;
  logic            [REF_ROWS-1:0] check_fallback;
  logic            [REF_ROWS-1:0] check_last_read;
  data_t           [REF_ROWS-1:0] pair;
  data_t           [REF_ROWS-1:0] stage_data;
  ref_col_t                       column;
  column_count_t                  column_count;

  // CACHE FAILURES
  cache_fail_t                    pair_fail;
  cache_fail_t                    stage_fail;
  lane_flags_t                    column_fail;
  lane_flags_t                    count_taps;

  /* verilator lint_off UNUSEDSIGNAL */
  logic                           column_in_ready;  // the credit check keeps the FIFO from filling
  /* verilator lint_on UNUSEDSIGNAL */

  // ISSUE
  // A column enters only when the FIFO has room for it and for those in the
  // RAM and check stages, so the pipeline never stalls.
  assign rows_ready = !use_reference || (rows_complete > need_row);
  assign issue = active && rows_ready && !ctrl_all_abort &&
                 (32'(column_count) + 32'(stage_valid) + 32'(check_valid) < COLUMN_DEPTH);
  assign issue_row_end = issue && (beat == beat_last);
  assign next_row = col_row + 1'b1;
  assign tile = tile_t'(beat >> LANE_SHIFT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active  <= 1'b0;
      col_row <= '0;
      beat    <= '0;
    end else if (ctrl_all_abort) begin
      active  <= 1'b0;
      col_row <= '0;
      beat    <= '0;
    end else if (frame_start) begin
      active  <= 1'b1;
      col_row <= '0;
      beat    <= '0;
    end else if (issue) begin
      if (issue_row_end) begin
        beat    <= '0;
        col_row <= next_row;
        if (last_row) active <= 1'b0;
      end else begin
        beat <= beat + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_done <= 1'b0;
    end else begin
      col_done <= issue_row_end && last_row;
    end
  end

  // MIRRORED ROWS
  // Row -1 reads row 1 and row H reads row H - 2, so the first and last
  // output rows name one slot twice.
  always_ff @(posedge clk) begin
    if (frame_start) begin
      use_reference        <= frame.use_reference;
      row_last             <= frame.height - 1'b1;
      beat_last            <= beat_idx_t'((frame.width >> 1) - 1'b1);
      last_row             <= 1'b0;
      need_row             <= row_t'(1);
      row_slot[ROW_ABOVE]  <= slot_t'(1);
      row_slot[ROW_CENTRE] <= slot_t'(0);
      row_slot[ROW_BELOW]  <= slot_t'(1);
    end else if (issue_row_end) begin
      last_row <= (next_row == row_last);
      need_row <= (next_row == row_last) ? next_row : next_row + 1'b1;
      row_slot[ROW_ABOVE] <= slot_t'(col_row);
      row_slot[ROW_CENTRE] <= slot_t'(next_row);
      row_slot[ROW_BELOW] <= (next_row == row_last) ? slot_t'(col_row) : slot_t'(next_row + 1'b1);
    end
  end

  // CACHE READ
  // One RAM word holds the four words of two output beats, so it is read on
  // the even beat and kept for the odd one.
  assign cache_read = issue && use_reference && !beat[0];
  assign cache_slot = row_slot;
  assign cache_addr = slot_addr_t'(beat >> 1);

  // Tiles past the widest row are never read. The flags are padded to the
  // range of the tile index, so such a read is defined and reads clear.
  always_comb begin
    for (int unsigned row = 0; row < REF_ROWS; row++) begin
      row_fallback[row] = tile_row_flags_t'(fallback[row_slot[row]]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      check_valid <= 1'b0;
    end else begin
      stage_valid <= issue;
      check_valid <= stage_valid && !ctrl_all_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      stage_high                  <= beat[0];
      stage_use                   <= use_reference;
      stage_mark.sof              <= (col_row == '0) && (beat == '0);
      stage_mark.eol              <= issue_row_end;
      stage_mark.eof              <= issue_row_end && last_row;
      // A row is read for the last time as the top row of the next output
      // row, and the last row as the centre of its own.
      stage_last_read[ROW_ABOVE]  <= col_row != '0;
      stage_last_read[ROW_CENTRE] <= last_row;
      stage_last_read[ROW_BELOW]  <= 1'b0;
      for (int unsigned row = 0; row < REF_ROWS; row++) begin
        stage_fallback[row] <= row_fallback[row][tile];
      end
    end
  end

  // CHECK STAGE
  always_ff @(posedge clk) begin
    if (stage_valid) begin
      check_high      <= stage_high;
      check_use       <= stage_use;
      check_mark      <= stage_mark;
      check_fallback  <= stage_fallback;
      check_last_read <= stage_last_read;
    end
  end

  always_ff @(posedge clk) begin
    if (check_valid && !check_high && check_use) begin
      pair      <= cache_data;
      pair_fail <= cache_fail;
    end
  end

  // COLUMN
  assign stage_data = check_high ? pair : cache_data;
  assign stage_fail = check_high ? pair_fail : cache_fail;

  always_comb begin
    column.mark = check_mark;
    for (int unsigned row = 0; row < REF_ROWS; row++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        column_fail[row][lane] = check_use && stage_fail[row][LANES*32'(check_high)+lane];
        column.usable[row][lane] = check_use && !check_fallback[row] && !column_fail[row][lane];
        column.word[row][lane] = check_use ?
            stage_data[row][(LANES*32'(check_high)+lane)*REF_W+:REF_W] : '0;
      end
    end
  end

  // CACHE FAILURE COUNT
  // The taps are registered ahead of the sum to keep the adder off the
  // decoder path. No frame's done waits for the count.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_taps        <= '0;
      col_cache_flagged <= '0;
    end else begin
      for (int unsigned row = 0; row < REF_ROWS; row++) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          count_taps[row][lane] <= check_valid && !ctrl_all_abort && check_last_read[row]
                                   && !check_fallback[row] && column_fail[row][lane];
        end
      end
      col_cache_flagged <= event_count_t'($countones(count_taps));
    end
  end

  da_fifo #(
      .WIDTH($bits(ref_col_t)),
      .DEPTH(COLUMN_DEPTH)
  ) u_columns (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctrl_all_abort),
      .in_valid (check_valid && !ctrl_all_abort),
      .in_ready (column_in_ready),
      .in_data  (column),
      .out_valid(ref_tnr_valid),
      .out_ready(tnr_ref_col_ready),
      .out_data (ref_tnr_col),
      .count    (column_count)
  );

  assign col_empty = !stage_valid && !check_valid && (column_count == '0);

endmodule
