// Square window of decoded taps over a frame, mirrored at all four edges.
module da_window
  import da_pkg::*;
  import da_window_pkg::*;
#(
    parameter int unsigned ROWS = 5,  // 3 or 5
    parameter bit COLUMN = 1'b0,  // a column goes in with each beat that completes one
    parameter int unsigned COLUMN_W = 1,
    parameter int unsigned COLUMN_LEAD = 1,  // cycles the unit takes to decode a column
    parameter int unsigned PAYLOAD_W = 1  // decoded column, per row and lane
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input frame_cfg_t [1:0] frame_cfg,

    // BEATS AND COLUMNS IN
    input  logic                     in_valid,
    output logic                     in_ready,
    input  hdr_beat_t                in_beat,
    input  logic                     col_valid,
    output logic                     col_ready,
    input  logic      [COLUMN_W-1:0] col_in,

    // COLUMN DECODE IN THE UNIT
    output logic                                          col_early_valid,
    output logic [COLUMN_W-1:0]                           col_early,
    input  logic [    ROWS-1:0][LANES-1:0][PAYLOAD_W-1:0] col_decoded,

    // WINDOWS OUT
    // A credit of the unit's output buffers is reserved for every beat issued that completes an
    // output beat. Lane l of out_tap is centred on column ROWS / 2 + l.
    input  logic                                            out_room,
    output logic                                            out_reserve,
    output logic                                            out_valid,
    output win_info_t                                       out_info,
    output store_events_t                                   out_events,
    output logic                                            idle,
    output tap_t          [ROWS-1:0][ROWS:0]                out_tap,
    output logic          [ROWS-1:0][ROWS:0][PAYLOAD_W-1:0] out_payload
);

  localparam int unsigned REACH = (ROWS - 1) / 2;
  localparam int unsigned STORE_ROWS = ROWS - 1;
  localparam int unsigned COLS = ROWS + 1;
  localparam int unsigned ROW_COUNT_W = $clog2(REACH + 2);
  localparam int unsigned COLUMN_DELAY = LINE_STORE_LAT + 1 - COLUMN_LEAD;

  typedef logic [ROW_COUNT_W-1:0] row_count_t;
  typedef logic [1:0] phase_t;  // row or column mod 4
  typedef tap_t [STORE_ROWS:0][LANES-1:0] store_column_t;
  typedef tap_t [ROWS-1:0][LANES-1:0] tap_column_t;
  typedef logic [ROWS-1:0][LANES-1:0][PAYLOAD_W-1:0] payload_column_t;

  if (ROWS % 2 != 1 || REACH < 1 || REACH > 2) begin : gen_bad_rows
    $error("da_window: %0d rows, only 3 and 5 are supported", ROWS);
  end

  if (COLUMN && COLUMN_LEAD > LINE_STORE_LAT + 1) begin : gen_late_column
    $error("da_window: column decode of %0d cycles is longer than the line store", COLUMN_LEAD);
  end

  // INPUT SKIDS
  logic                     skid_valid;
  logic                     skid_ready;
  hdr_beat_t                skid_beat;
  logic                     col_skid_valid;
  logic                     col_skid_ready;
  logic      [COLUMN_W-1:0] col_skid;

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

  if (COLUMN) begin : gen_col_skid
    da_skid #(
        .WIDTH(COLUMN_W)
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
  end else begin : gen_no_col_skid
    /* verilator lint_off UNUSEDSIGNAL */
    logic                unused_valid;
    logic [COLUMN_W-1:0] unused_col;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_valid   = col_valid;
    assign unused_col     = col_in;
    assign col_ready      = 1'b0;
    assign col_skid_valid = 1'b0;
    assign col_skid       = '0;
  end

  // ISSUE CONTROL
  logic       frame_open;
  logic       flushing;
  logic       gap;
  beat_idx_t  beat_count;
  beat_idx_t  flush_count;
  flush_t     flush_row;
  beat_idx_t  row_last;
  row_count_t row_count;
  phase_t     row_phase;  // input row mod 4
  stamp_t     frame_stamp;

  logic       can_issue;
  logic       in_frame;
  logic       need_col;
  logic       take;
  logic       take_sof;
  logic       issue_input;
  logic       issue_flush;
  logic       issue;
  beat_idx_t  input_beat;
  row_count_t input_row;
  phase_t     input_phase;
  win_side_t  issue_side;
  /* verilator lint_off UNUSEDSIGNAL */
  mark_t      issue_mark;  // for the bound checkers
  /* verilator lint_on UNUSEDSIGNAL */

  assign can_issue = !clear && !gap && out_room;
  assign in_frame = frame_open || skid_beat.mark.sof;
  assign input_row = skid_beat.mark.sof ? '0 : row_count;

  // A beat that completes an output beat goes in only together with that beat's column.
  assign need_col = COLUMN && in_frame && (input_row >= row_count_t'(REACH));
  assign skid_ready = can_issue && !flushing && (!need_col || col_skid_valid);
  assign take = skid_valid && skid_ready;
  assign take_sof = take && skid_beat.mark.sof;

  // Beats outside a frame are dropped.
  assign issue_input = take && in_frame;
  assign issue_flush = can_issue && flushing && (!COLUMN || col_skid_valid);
  assign issue = issue_input || issue_flush;
  assign col_skid_ready = COLUMN && ((issue_input && need_col) || issue_flush);

  assign input_beat = take_sof ? '0 : beat_count;
  assign input_phase = take_sof ? '0 : row_phase;
  assign row_last = beat_idx_t'(frame_cfg[frame_stamp.ctx].width >> 1) - 1'b1;

  always_comb begin
    issue_side.stamp     = take_sof ? skid_beat.stamp : frame_stamp;
    issue_side.row_phase = input_phase - phase_t'(REACH);
    if (flushing) begin
      issue_side.emits    = 1'b1;
      issue_side.top      = 1'b0;
      issue_side.last     = flush_row == flush_t'(REACH);
      issue_side.flush    = flush_row;
      issue_side.odd_beat = flush_count[0];
      issue_side.first    = flush_count == '0;
      issue_side.eol      = flush_count == row_last;
    end else begin
      issue_side.emits    = input_row >= row_count_t'(REACH);
      issue_side.top      = input_row == row_count_t'(REACH);
      issue_side.last     = 1'b0;
      issue_side.flush    = '0;
      issue_side.odd_beat = input_beat[0];
      issue_side.first    = input_beat == '0;
      issue_side.eol      = skid_beat.mark.eol;
    end
  end

  assign issue_mark.sof = issue_side.first && issue_side.top;
  assign issue_mark.eol = issue_side.eol;
  assign issue_mark.eof = issue_side.eol && issue_side.last;

  // ROW AND FLUSH STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open  <= 1'b0;
      flushing    <= 1'b0;
      gap         <= 1'b0;
      beat_count  <= '0;
      flush_count <= '0;
      flush_row   <= '0;
      row_count   <= '0;
      row_phase   <= '0;
      frame_stamp <= '0;
    end else if (clear) begin
      frame_open  <= 1'b0;
      flushing    <= 1'b0;
      gap         <= 1'b0;
      beat_count  <= '0;
      flush_count <= '0;
      flush_row   <= '0;
      row_count   <= '0;
      row_phase   <= '0;
    end else begin
      gap <= issue && issue_side.eol;

      if (take_sof) begin
        frame_open  <= 1'b1;
        frame_stamp <= skid_beat.stamp;
      end

      if (issue_input) begin
        if (skid_beat.mark.eol) begin
          beat_count <= '0;
          row_count  <= (input_row == row_count_t'(REACH + 1)) ? input_row : input_row + 1'b1;
          row_phase  <= input_phase + 1'b1;
        end else begin
          beat_count <= input_beat + 1'b1;
          row_count  <= input_row;
          row_phase  <= input_phase;
        end
        if (skid_beat.mark.eof) begin
          flushing    <= 1'b1;
          flush_count <= '0;
          flush_row   <= flush_t'(1);
        end
      end

      if (issue_flush) begin
        if (issue_side.eol) begin
          flush_count <= '0;
          row_phase   <= row_phase + 1'b1;
          flush_row   <= flush_row + 1'b1;
          if (issue_side.last) begin
            flushing   <= 1'b0;
            frame_open <= 1'b0;
          end
        end else begin
          flush_count <= flush_count + 1'b1;
        end
      end
    end
  end

  // OUTPUT CREDITS
  assign out_reserve = issue && issue_side.emits;

  // LINE STORE
  logic                         store_in_valid;
  hdr_t          [   LANES-1:0] store_in_px;
  win_side_t                    store_in_side;
  logic                         store_in_sof;
  logic                         store_in_eol;
  logic                         store_in_store;
  frame_cfg_t                   store_in_frame;
  logic          [COLUMN_W-1:0] store_in_col;
  logic                         store_out_valid;
  store_column_t                store_out_tap;
  logic          [STORE_ROWS:0] store_out_row_valid;
  win_side_t                    store_out_side;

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
      store_in_eol   <= issue_side.eol;
      store_in_store <= issue_input;
      store_in_col   <= col_skid_ready ? col_skid : '0;
    end
  end

  assign store_in_frame = frame_cfg[store_in_side.stamp.ctx];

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
      .in_frame     (store_in_frame),
      .out_valid    (store_out_valid),
      .out_tap      (store_out_tap),
      .out_row_valid(store_out_row_valid),
      .out_side     (store_out_side),
      .out_events   (out_events)
  );

  // COLUMN DELAY
  // The raw column leaves for the unit's decoders early enough that its decoded form comes back
  // in the cycle in which the taps of the same beat leave the vertical mirror.
  if (COLUMN) begin : gen_col_delay
    logic [COLUMN_DELAY:0]               delay_valid;
    logic [COLUMN_DELAY:0][COLUMN_W-1:0] delay_col;

    assign delay_valid[0] = store_in_valid;
    assign delay_col[0]   = store_in_col;

    for (genvar stage = 1; stage <= COLUMN_DELAY; stage++) begin : g_stage
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          delay_valid[stage] <= 1'b0;
        end else begin
          delay_valid[stage] <= delay_valid[stage-1] && !clear;
        end
      end

      always_ff @(posedge clk) begin
        if (delay_valid[stage-1]) delay_col[stage] <= delay_col[stage-1];
      end
    end

    assign col_early_valid = delay_valid[COLUMN_DELAY];
    assign col_early       = delay_col[COLUMN_DELAY];
  end else begin : gen_no_col_delay
    /* verilator lint_off UNUSEDSIGNAL */
    logic [COLUMN_W-1:0] unused_col;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_col      = store_in_col;
    assign col_early_valid = 1'b0;
    assign col_early       = '0;
  end

  // VERTICAL MIRROR
  // Rows above the frame are known from out_row_valid, rows below it from the count of generated
  // rows, which the line store does not store. Window row k reads store row ROWS - 1 - k.
  function automatic tap_column_t mirror_rows(
      input store_column_t rows, input logic [STORE_ROWS:0] row_valid, input flush_t flush);
    tap_column_t column;
    for (int row = 0; row < ROWS; row++) begin
      column[row] = rows[STORE_ROWS-row];
    end
    for (int top = STORE_ROWS - 1; top >= REACH; top--) begin
      if (!row_valid[top+1]) begin
        for (int above = top + 1; above <= STORE_ROWS; above++) begin
          column[STORE_ROWS-above] = rows[2*top-above];
        end
      end
    end
    for (int generated = 1; generated <= REACH; generated++) begin
      if (flush == flush_t'(generated)) begin
        for (int below = 0; below < generated; below++) begin
          column[STORE_ROWS-below] = rows[2*generated-below];
        end
      end
    end
    return column;
  endfunction

  // A row above the frame is one that the line store does not hold, and a row below it is one of
  // the generated rows.
  function automatic edge_taps_t rows_outside(input logic [STORE_ROWS:0] row_valid,
                                              input flush_t flush);
    edge_taps_t outside;
    outside = '0;
    for (int dy = 1; dy <= REACH; dy++) begin
      outside[2-dy] = !row_valid[REACH+dy];
      outside[2+dy] = int'(flush) > REACH - dy;
    end
    return outside;
  endfunction

  logic        vert_valid;
  tap_column_t vert_column;
  win_side_t   vert_side;
  edge_taps_t  vert_row_outside;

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
      vert_column      <= mirror_rows(store_out_tap, store_out_row_valid, store_out_side.flush);
      vert_side        <= store_out_side;
      vert_row_outside <= rows_outside(store_out_row_valid, store_out_side.flush);
    end
  end

  // HORIZONTAL WINDOW
  // The current beat leaves when the next beat of its row arrives. The last beat of a row leaves
  // alone in the idle cycle that follows it.
  tap_column_t     prev_column;
  tap_column_t     cur_column;
  payload_column_t prev_payload;
  payload_column_t cur_payload;
  /* verilator lint_off UNUSEDSIGNAL */  // the generated-row count matters at the mirror only
  win_side_t       cur_side;
  /* verilator lint_on UNUSEDSIGNAL */
  edge_taps_t      cur_row_outside;
  logic            cur_pending;
  logic            tail_pending;
  logic            emit;

  assign tail_pending = cur_pending && cur_side.eol;
  assign emit = (vert_valid && cur_pending) || tail_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_pending <= 1'b0;
    end else if (clear) begin
      cur_pending <= 1'b0;
    end else if (vert_valid) begin
      cur_pending <= 1'b1;
    end else if (tail_pending) begin
      cur_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (vert_valid) begin
      prev_column     <= cur_column;
      cur_column      <= vert_column;
      prev_payload    <= cur_payload;
      cur_payload     <= col_decoded;
      cur_side        <= vert_side;
      cur_row_outside <= vert_row_outside;
    end
  end

  // Beats around the current one, [0] the previous, [1] the current and [2] the next.
  tap_column_t     [2:0] beat_tap;
  payload_column_t [2:0] beat_payload;

  assign beat_tap     = {vert_column, cur_column, prev_column};
  assign beat_payload = {col_decoded, cur_payload, prev_payload};

  // Column j holds pixel x - REACH + j for x the pixel of lane 0. At the first beat of a row,
  // pixel -d reads pixel d, and at the last, pixel W - 1 + d reads pixel W - 1 - d.
  tap_t      [ROWS-1:0][COLS-1:0]                emit_tap;
  logic      [ROWS-1:0][COLS-1:0][PAYLOAD_W-1:0] emit_payload;
  win_info_t                                     emit_info;

  for (genvar column = 0; column < COLS; column++) begin : g_column
    localparam int OFFSET = column - REACH;
    localparam int MIRRORED = (OFFSET < 0) ? -OFFSET : 2 - OFFSET;
    localparam int PLAIN_BEAT = (OFFSET + 2) / 2;
    localparam int PLAIN_LANE = (OFFSET + 2) % 2;
    localparam int MIRROR_BEAT = (MIRRORED + 2) / 2;
    localparam int MIRROR_LANE = (MIRRORED + 2) % 2;

    logic mirror;

    if (OFFSET < 0) begin : gen_left
      assign mirror = cur_side.first;
    end else if (OFFSET >= 2) begin : gen_right
      assign mirror = tail_pending;
    end else begin : gen_inside
      assign mirror = 1'b0;
    end

    always_comb begin
      for (int row = 0; row < ROWS; row++) begin
        if (mirror) begin
          emit_tap[row][column]     = beat_tap[MIRROR_BEAT][row][MIRROR_LANE];
          emit_payload[row][column] = beat_payload[MIRROR_BEAT][row][MIRROR_LANE];
        end else begin
          emit_tap[row][column]     = beat_tap[PLAIN_BEAT][row][PLAIN_LANE];
          emit_payload[row][column] = beat_payload[PLAIN_BEAT][row][PLAIN_LANE];
        end
      end
    end
  end

  // FRAME POSITION
  // Lane l of the last beat sits at column W - 2 + l.
  always_comb begin
    emit_info.mark.sof    = cur_side.first && cur_side.top;
    emit_info.mark.eol    = tail_pending;
    emit_info.mark.eof    = tail_pending && cur_side.last;
    emit_info.stamp       = cur_side.stamp;
    emit_info.odd_row     = cur_side.row_phase[0];
    emit_info.row_phase   = cur_side.row_phase;
    emit_info.col_phase   = {cur_side.odd_beat, 1'b0};
    emit_info.row_outside = cur_row_outside;
    emit_info.col_outside = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int dx = -int'(REACH); dx <= int'(REACH); dx++) begin
        emit_info.col_outside[lane][2+dx] = (cur_side.first && lane + dx < 0)
            || (cur_side.eol && lane + dx >= int'(LANES));
      end
    end
  end

  // WINDOW REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (clear) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= emit && cur_side.emits;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      out_tap     <= emit_tap;
      out_payload <= emit_payload;
      out_info    <= emit_info;
    end
  end

  assign idle = !frame_open && !skid_valid && !col_skid_valid;

endmodule
