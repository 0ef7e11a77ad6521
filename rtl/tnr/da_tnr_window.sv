// Current and reference 3 x 3 windows of the temporal denoiser, mirrored at the frame edges.
module da_tnr_window
  import da_pkg::*;
  import da_tnr_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    /* verilator lint_off UNUSEDSIGNAL */  // only the width, which sets the length of the flushed row
    input frame_cfg_t [1:0] frame_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // BEATS IN
    input  logic      in_valid,
    output logic      in_ready,
    input  hdr_beat_t in_beat,
    input  logic      col_valid,
    output logic      col_ready,
    input  ref_col_t  col_in,

    // WINDOWS OUT
    input  logic          out_room,          // both output buffers have a free credit
    output logic          out_reserve,       // a beat that leaves the unit was issued
    output logic          out_valid,
    output window_t       out_window,
    output beat_info_t    out_info,
    output store_events_t out_store_events,
    output ref_events_t   out_ref_events,
    output logic          idle
);

  localparam int unsigned ROW_COUNT_W = 2;
  localparam int unsigned DECODE_STAGES = SAMPLE_DEC_LAT;

  typedef logic [ROW_COUNT_W-1:0] row_count_t;
  typedef hdr_t [STORE_ROWS:0][LANES-1:0] store_column_t;

  // INPUT SKIDS
  logic      skid_valid;
  logic      skid_ready;
  hdr_beat_t skid_beat;
  logic      col_skid_valid;
  logic      col_skid_ready;
  /* verilator lint_off UNUSEDSIGNAL */  // the bound checker compares the column mark
  ref_col_t  col_skid;
  /* verilator lint_on UNUSEDSIGNAL */

  da_skid #(
      .WIDTH($bits(hdr_beat_t))
  ) u_in_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_beat),
      .out_valid(skid_valid),
      .out_ready(skid_ready),
      .out_data (skid_beat)
  );

  da_skid #(
      .WIDTH($bits(ref_col_t))
  ) u_col_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (col_valid),
      .in_ready (col_ready),
      .in_data  (col_in),
      .out_valid(col_skid_valid),
      .out_ready(col_skid_ready),
      .out_data (col_skid)
  );

  // ISSUE CONTROL
  logic        frame_open;
  logic        flushing;
  logic        gap;
  beat_idx_t   beat_count;
  beat_idx_t   flush_count;
  beat_idx_t   row_last;
  row_count_t  row_count;
  stamp_t      frame_stamp;

  logic        can_issue;
  logic        in_frame;
  logic        need_col;
  logic        take;
  logic        take_sof;
  logic        issue_input;
  logic        issue_flush;
  logic        issue;
  logic        issue_first;
  logic        issue_eol;
  beat_idx_t   input_beat;
  row_count_t  input_row;
  row_kind_e   issue_kind;
  /* verilator lint_off UNUSEDSIGNAL */
  mark_t       issue_mark;  // for the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  store_side_t issue_side;

  assign can_issue = !clear && !gap && out_room;
  assign in_frame = frame_open || skid_beat.mark.sof;
  assign input_row = skid_beat.mark.sof ? '0 : row_count;

  // From input row 1 on, a beat goes in only together with the column of the output beat it
  // completes.
  assign need_col = in_frame && input_row != '0;
  assign skid_ready = can_issue && !flushing && (!need_col || col_skid_valid);
  assign take = skid_valid && skid_ready;
  assign take_sof = take && skid_beat.mark.sof;

  // Beats outside a frame are dropped.
  assign issue_input = take && in_frame;
  assign issue_flush = can_issue && flushing && col_skid_valid;
  assign issue = issue_input || issue_flush;
  assign col_skid_ready = (issue_input && need_col) || issue_flush;

  assign input_beat = take_sof ? '0 : beat_count;
  assign row_last = beat_idx_t'(frame_cfg[frame_stamp.ctx].width >> 1) - 1'b1;

  always_comb begin
    if (flushing) begin
      issue_kind  = ROW_BOT;
      issue_first = flush_count == '0;
      issue_eol   = flush_count == row_last;
    end else begin
      case (input_row)
        2'd0:    issue_kind = ROW_NONE;
        2'd1:    issue_kind = ROW_TOP;
        default: issue_kind = ROW_MID;
      endcase
      issue_first = input_beat == '0;
      issue_eol   = skid_beat.mark.eol;
    end
  end

  assign issue_mark.sof = issue_first && issue_kind == ROW_TOP;
  assign issue_mark.eol = issue_eol;
  assign issue_mark.eof = issue_eol && issue_kind == ROW_BOT;

  always_comb begin
    issue_side.stamp  = take_sof ? skid_beat.stamp : frame_stamp;
    issue_side.kind   = issue_kind;
    issue_side.first  = issue_first;
    issue_side.eol    = issue_eol;
    issue_side.usable = col_skid_ready ? col_skid.usable : '0;
    issue_side.word   = col_skid_ready ? col_skid.word : '0;
  end

  // ROW AND FLUSH STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open  <= 1'b0;
      flushing    <= 1'b0;
      gap         <= 1'b0;
      beat_count  <= '0;
      flush_count <= '0;
      row_count   <= '0;
      frame_stamp <= '0;
    end else if (clear) begin
      frame_open  <= 1'b0;
      flushing    <= 1'b0;
      gap         <= 1'b0;
      beat_count  <= '0;
      flush_count <= '0;
      row_count   <= '0;
    end else begin
      gap <= issue && issue_eol;

      if (take_sof) begin
        frame_open  <= 1'b1;
        frame_stamp <= skid_beat.stamp;
      end

      if (issue_input) begin
        if (skid_beat.mark.eol) begin
          beat_count <= '0;
          row_count  <= (input_row == 2'd2) ? input_row : input_row + 1'b1;
        end else begin
          beat_count <= input_beat + 1'b1;
          row_count  <= input_row;
        end
        if (skid_beat.mark.eof) begin
          flushing    <= 1'b1;
          flush_count <= '0;
        end
      end

      if (issue_flush) begin
        if (issue_eol) begin
          flush_count <= '0;
          flushing    <= 1'b0;
          frame_open  <= 1'b0;
        end else begin
          flush_count <= flush_count + 1'b1;
        end
      end
    end
  end

  // OUTPUT CREDITS
  assign out_reserve = issue && issue_kind != ROW_NONE;

  // LINE STORE
  logic                         store_in_valid;
  hdr_t          [   LANES-1:0] store_in_px;
  store_side_t                  store_in_side;
  logic                         store_in_sof;
  logic                         store_in_eol;
  logic                         store_in_store;
  logic                         store_out_valid;
  store_column_t                store_out_px;
  /* verilator lint_off UNUSEDSIGNAL */  // the row kind already says which rows exist
  logic          [STORE_ROWS:0] store_out_row_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  store_side_t                  store_out_side;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_in_valid <= 1'b0;
    end else begin
      store_in_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      store_in_px    <= issue_input ? skid_beat.px : '0;
      store_in_side  <= issue_side;
      store_in_sof   <= take_sof;
      store_in_eol   <= issue_eol;
      store_in_store <= issue_input;
    end
  end

  da_line_store #(
      .ROWS  (STORE_ROWS),
      .SIDE_W(SIDE_W)
  ) u_line_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .in_valid     (store_in_valid),
      .in_px        (store_in_px),
      .in_side      (store_in_side),
      .in_sof       (store_in_sof),
      .in_eol       (store_in_eol),
      .in_store     (store_in_store),
      .out_valid    (store_out_valid),
      .out_px       (store_out_px),
      .out_row_valid(store_out_row_valid),
      .out_side     (store_out_side),
      .out_events   (out_store_events)
  );

  // VERTICAL MIRROR
  // Store row 0 is the input row (y + 1), row 1 the output row and row 2 the row above it.
  function automatic hdr_t [TAP_ROWS-1:0][LANES-1:0] mirror_rows(input store_column_t rows,
                                                                 input row_kind_e kind);
    hdr_t [TAP_ROWS-1:0][LANES-1:0] column;
    column[0] = (kind == ROW_TOP) ? rows[0] : rows[2];
    column[1] = rows[1];
    column[2] = (kind == ROW_BOT) ? rows[2] : rows[0];
    return column;
  endfunction

  logic                                  vert_valid;
  hdr_t        [TAP_ROWS-1:0][LANES-1:0] vert_cur;
  store_side_t                           vert_side;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vert_valid <= 1'b0;
    end else if (clear) begin
      vert_valid <= 1'b0;
    end else begin
      vert_valid <= store_out_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (store_out_valid) begin
      vert_cur  <= mirror_rows(store_out_px, store_out_side.kind);
      vert_side <= store_out_side;
    end
  end

  // REFERENCE WORDS
  hdr_t [TAP_ROWS-1:0][LANES-1:0]             ref_sample;
  logic [TAP_ROWS-1:0][LANES-1:0]             ref_good;
  logic [TAP_ROWS-1:0][LANES-1:0]             ref_trusted;
  /* verilator lint_off UNUSEDSIGNAL */  // history and repairs matter for the centre row only
  logic [TAP_ROWS-1:0][LANES-1:0]             ref_corrected;
  logic [TAP_ROWS-1:0][LANES-1:0][HIST_W-1:0] ref_history;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar row = 0; row < TAP_ROWS; row++) begin : g_ref_row
    for (genvar lane = 0; lane < LANES; lane++) begin : g_ref_lane
      prot_status_t status;
      ecc_status_t  history_status;

      da_ref_dec u_ref_dec (
          .word          (vert_side.word[row][lane]),
          .sample        (ref_sample[row][lane]),
          .history       (ref_history[row][lane]),
          .status        (status),
          .history_status(history_status)
      );

      assign ref_trusted[row][lane] = vert_side.usable[row][lane] && !status.head_fail
                                      && !status.mantissa_fail
                                      && !history_status.uncorrectable;
      assign ref_good[row][lane] = ref_trusted[row][lane]
                                   && ref_sample[row][lane].cls != CLS_INVALID;
      assign ref_corrected[row][lane] = status.corrected || history_status.corrected;
    end
  end

  // DECODED WORDS REGISTERED
  // The word decode and the sample decoder's table lookup would not fit one cycle together.
  logic                                    check_valid;
  position_t                               check_position;
  hdr_t         [TAP_ROWS-1:0][ LANES-1:0] check_cur;
  hdr_t         [TAP_ROWS-1:0][ LANES-1:0] check_ref_sample;
  logic         [TAP_ROWS-1:0][ LANES-1:0] check_ref_good;
  logic         [   LANES-1:0]             check_ref_trusted;
  logic         [   LANES-1:0][HIST_W-1:0] check_ref_history;
  event_count_t                            check_corrected;
  event_count_t                            check_flagged;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
    end else if (clear) begin
      check_valid <= 1'b0;
    end else begin
      check_valid <= vert_valid;
    end
  end

  // Each reference word is counted once, as the centre tap of its own pixel.
  always_ff @(posedge clk) begin
    if (vert_valid) begin
      event_count_t corrected;
      event_count_t flagged;
      corrected = '0;
      flagged   = '0;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (vert_side.usable[1][lane] && vert_side.kind != ROW_NONE) begin
          if (!ref_trusted[1][lane]) begin
            flagged += 1'b1;
          end else if (ref_corrected[1][lane]) begin
            corrected += 1'b1;
          end
        end
      end
      check_position    <= '{vert_side.stamp, vert_side.kind, vert_side.first, vert_side.eol};
      check_cur         <= vert_cur;
      check_ref_sample  <= ref_sample;
      check_ref_good    <= ref_good;
      check_ref_trusted <= ref_trusted[1];
      check_ref_history <= ref_history[1];
      check_corrected   <= corrected;
      check_flagged     <= flagged;
    end
  end

  // REFERENCE EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_ref_events <= '0;
    end else if (clear || !check_valid) begin
      out_ref_events <= '0;
    end else begin
      out_ref_events.corrected <= check_corrected;
      out_ref_events.flagged   <= check_flagged;
    end
  end

  // SAMPLE DECODE
  // Every stage holding a beat moves, so a beat leaves the decoders after a fixed number of
  // cycles whatever the gaps.
  typedef struct packed {
    position_t position;
    logic [TAP_ROWS-1:0][LANES-1:0] cur_invalid;
    logic [TAP_ROWS-1:0][LANES-1:0] ref_good;
    hdr_t [LANES-1:0] cur_centre;
    logic [LANES-1:0] ref_saturated;
    logic [LANES-1:0] ref_trusted;
    logic [LANES-1:0][HIST_W-1:0] ref_history;
  } decode_side_t;

  logic         [DECODE_STAGES:0] decode_valid;
  decode_side_t                   decode_side    [DECODE_STAGES+1];
  logic                           decode_advance;

  assign decode_valid[0] = check_valid;
  assign decode_advance  = |decode_valid[DECODE_STAGES-1:0];

  always_comb begin
    decode_side[0].position = check_position;
    for (int unsigned row = 0; row < TAP_ROWS; row++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        decode_side[0].cur_invalid[row][lane] = check_cur[row][lane].cls == CLS_INVALID;
      end
    end
    decode_side[0].ref_good = check_ref_good;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      decode_side[0].cur_centre[lane]    = check_cur[1][lane];
      decode_side[0].ref_saturated[lane] = check_ref_sample[1][lane].cls == CLS_SATURATED;
      decode_side[0].ref_trusted[lane]   = check_ref_trusted[lane];
      decode_side[0].ref_history[lane]   = check_ref_history[lane];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_valid[DECODE_STAGES:1] <= '0;
    end else if (clear) begin
      decode_valid[DECODE_STAGES:1] <= '0;
    end else begin
      decode_valid[DECODE_STAGES:1] <= decode_valid[DECODE_STAGES-1:0];
    end
  end

  for (genvar stage = 1; stage <= DECODE_STAGES; stage++) begin : g_decode_side
    always_ff @(posedge clk) begin
      if (decode_valid[stage-1]) decode_side[stage] <= decode_side[stage-1];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */  // the wide value serves the centre row only
  wide_t [TAP_ROWS-1:0][LANES-1:0] cur_wide;
  wide_t [TAP_ROWS-1:0][LANES-1:0] ref_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  lin_t  [TAP_ROWS-1:0][LANES-1:0] cur_lin;
  lin_t  [TAP_ROWS-1:0][LANES-1:0] ref_lin;

  for (genvar row = 0; row < TAP_ROWS; row++) begin : g_dec_row
    for (genvar lane = 0; lane < LANES; lane++) begin : g_dec_lane
      da_sample_dec u_cur_dec (
          .clk      (clk),
          .advance  (decode_advance),
          .in_sample(check_cur[row][lane]),
          .out_wide (cur_wide[row][lane]),
          .out_lin  (cur_lin[row][lane])
      );

      da_sample_dec u_ref_dec (
          .clk      (clk),
          .advance  (decode_advance),
          .in_sample(check_ref_sample[row][lane]),
          .out_wide (ref_wide[row][lane]),
          .out_lin  (ref_lin[row][lane])
      );
    end
  end

  // DECODED COLUMN
  logic         column_valid;
  column_t      column;
  position_t    column_side;
  decode_side_t column_extra;

  assign column_valid = decode_valid[DECODE_STAGES];
  assign column_extra = decode_side[DECODE_STAGES];
  assign column_side  = column_extra.position;

  always_comb begin
    for (int unsigned row = 0; row < TAP_ROWS; row++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        column.cur[row][lane].lin      = cur_lin[row][lane];
        column.cur[row][lane].invalid  = column_extra.cur_invalid[row][lane];
        column.ref_tap[row][lane].lin  = ref_lin[row][lane];
        column.ref_tap[row][lane].good = column_extra.ref_good[row][lane];
      end
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      column.cur_centre[lane].sample    = column_extra.cur_centre[lane];
      column.cur_centre[lane].wide      = cur_wide[1][lane];
      column.ref_centre[lane].wide      = ref_wide[1][lane];
      column.ref_centre[lane].saturated = column_extra.ref_saturated[lane];
      column.ref_centre[lane].trusted   = column_extra.ref_trusted[lane];
      column.ref_centre[lane].history   = column_extra.ref_history[lane];
    end
  end

  // HORIZONTAL WINDOW
  // The current beat leaves when the next beat of its row arrives. The last beat of a row leaves
  // alone in the idle cycle that follows it.
  /* verilator lint_off UNUSEDSIGNAL */  // only lane 1 of the previous column is a tap
  column_t    prev_column;
  /* verilator lint_on UNUSEDSIGNAL */
  column_t    cur_column;
  position_t  cur_side;
  logic       cur_pending;
  logic       tail_pending;
  logic       emit;
  window_t    emit_window;
  beat_info_t emit_info;

  assign tail_pending = cur_pending && cur_side.eol;
  assign emit = (column_valid && cur_pending) || tail_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_pending <= 1'b0;
    end else if (clear) begin
      cur_pending <= 1'b0;
    end else if (column_valid) begin
      cur_pending <= 1'b1;
    end else if (tail_pending) begin
      cur_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (column_valid) begin
      prev_column <= cur_column;
      cur_column  <= column;
      cur_side    <= column_side;
    end
  end

  // Lane 0 is pixel 2b and lane 1 pixel 2b + 1. Column -1 reads column 1 and column W reads
  // column W - 2.
  always_comb begin
    for (int unsigned row = 0; row < TAP_ROWS; row++) begin
      emit_window[0].cur[row][0] = cur_side.first ? cur_column.cur[row][1] : prev_column.cur[row][1];
      emit_window[0].cur[row][1] = cur_column.cur[row][0];
      emit_window[0].cur[row][2] = cur_column.cur[row][1];
      emit_window[1].cur[row][0] = cur_column.cur[row][0];
      emit_window[1].cur[row][1] = cur_column.cur[row][1];
      emit_window[1].cur[row][2] = tail_pending ? cur_column.cur[row][0] : column.cur[row][0];

      emit_window[0].ref_tap[row][0] = cur_side.first ? cur_column.ref_tap[row][1]
                                                      : prev_column.ref_tap[row][1];
      emit_window[0].ref_tap[row][1] = cur_column.ref_tap[row][0];
      emit_window[0].ref_tap[row][2] = cur_column.ref_tap[row][1];
      emit_window[1].ref_tap[row][0] = cur_column.ref_tap[row][0];
      emit_window[1].ref_tap[row][1] = cur_column.ref_tap[row][1];
      emit_window[1].ref_tap[row][2] = tail_pending ? cur_column.ref_tap[row][0]
                                                    : column.ref_tap[row][0];
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      emit_window[lane].cur_centre = cur_column.cur_centre[lane];
      emit_window[lane].ref_centre = cur_column.ref_centre[lane];
    end
    emit_info.mark.sof = cur_side.first && cur_side.kind == ROW_TOP;
    emit_info.mark.eol = tail_pending;
    emit_info.mark.eof = tail_pending && cur_side.kind == ROW_BOT;
    emit_info.stamp    = cur_side.stamp;
  end

  // WINDOW REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (clear) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= emit && cur_side.kind != ROW_NONE;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      out_window <= emit_window;
      out_info   <= emit_info;
    end
  end

  assign idle = !frame_open && !skid_valid && !col_skid_valid;

endmodule
