// Five-by-five pixel window over a frame, mirrored at all four edges.
module da_window5
  import da_pkg::*;
  import da_window_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    /* verilator lint_off UNUSEDSIGNAL */  // only the width, which sets the length of the generated rows
    input frame_cfg_t [1:0] frame_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // BEATS IN
    input  logic      in_valid,
    output logic      in_ready,
    input  hdr_beat_t in_beat,

    // WINDOWS OUT
    input  logic          out_room,     // the unit's output buffer has a free credit
    output logic          out_reserve,  // a window that leaves the unit was issued
    output logic          out_valid,
    output window_t       out_window,
    output win_info_t     out_info,
    output store_events_t out_events,
    output logic          idle
);

  localparam int unsigned ROW_COUNT_W = 3;

  typedef logic [ROW_COUNT_W-1:0] row_count_t;
  typedef hdr_t [STORE_ROWS:0][LANES-1:0] store_column_t;

  // INPUT SKID
  logic      skid_valid;
  logic      skid_ready;
  hdr_beat_t skid_beat;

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

  // ISSUE CONTROL
  logic       frame_open;
  logic       flushing;
  logic       flush_second;
  logic       gap;
  beat_idx_t  beat_count;
  beat_idx_t  flush_count;
  beat_idx_t  row_last;
  row_count_t row_count;
  logic       odd_row;
  stamp_t     frame_stamp;

  logic       can_issue;
  logic       take;
  logic       take_sof;
  logic       issue_input;
  logic       issue_flush;
  logic       issue;
  logic       issue_first;
  logic       issue_eol;
  logic       issue_reserve;
  beat_idx_t  input_beat;
  row_count_t input_row;
  logic       input_odd;
  row_kind_e  issue_kind;
  win_side_t  issue_side;

  assign can_issue = !clear && !gap && out_room;
  assign skid_ready = can_issue && !flushing;
  assign take = skid_valid && skid_ready;
  assign take_sof = take && skid_beat.mark.sof;

  // Beats outside a frame are dropped.
  assign issue_input = take && (frame_open || skid_beat.mark.sof);
  assign issue_flush = can_issue && flushing;
  assign issue = issue_input || issue_flush;

  assign input_beat = take_sof ? '0 : beat_count;
  assign row_last = beat_idx_t'(frame_cfg[frame_stamp.ctx].width >> 1) - 1'b1;
  assign input_row = take_sof ? '0 : row_count;
  assign input_odd = take_sof ? 1'b0 : odd_row;

  always_comb begin
    if (issue_flush) begin
      issue_kind  = flush_second ? ROW_BOT1 : ROW_BOT0;
      issue_first = flush_count == '0;
      issue_eol   = flush_count == row_last;
    end else begin
      case (input_row)
        3'd0, 3'd1: issue_kind = ROW_NONE;
        3'd2: issue_kind = ROW_TOP0;
        3'd3: issue_kind = ROW_TOP1;
        default: issue_kind = ROW_MID;
      endcase
      issue_first = input_beat == '0;
      issue_eol   = skid_beat.mark.eol;
    end
  end

  assign issue_reserve = issue && (issue_kind != ROW_NONE);

  always_comb begin
    issue_side.stamp   = take_sof ? skid_beat.stamp : frame_stamp;
    issue_side.kind    = issue_kind;
    issue_side.odd_row = issue_flush ? odd_row : input_odd;
    issue_side.first   = issue_first;
    issue_side.eol     = issue_eol;
  end

  // ROW AND FLUSH STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open   <= 1'b0;
      flushing     <= 1'b0;
      flush_second <= 1'b0;
      gap          <= 1'b0;
      beat_count   <= '0;
      flush_count  <= '0;
      row_count    <= '0;
      odd_row      <= 1'b0;
      frame_stamp  <= '0;
    end else if (clear) begin
      frame_open   <= 1'b0;
      flushing     <= 1'b0;
      flush_second <= 1'b0;
      gap          <= 1'b0;
      beat_count   <= '0;
      row_count    <= '0;
      odd_row      <= 1'b0;
      flush_count  <= '0;
    end else begin
      gap <= issue && issue_eol;

      if (take_sof) begin
        frame_open  <= 1'b1;
        frame_stamp <= skid_beat.stamp;
      end

      if (issue_input) begin
        if (skid_beat.mark.eol) begin
          beat_count <= '0;
          row_count  <= (input_row == 3'd4) ? input_row : input_row + 1'b1;
          odd_row    <= !input_odd;
        end else begin
          beat_count <= input_beat + 1'b1;
          row_count  <= input_row;
          odd_row    <= input_odd;
        end
        if (skid_beat.mark.eof) begin
          flushing     <= 1'b1;
          flush_second <= 1'b0;
          flush_count  <= '0;
        end
      end

      if (issue_flush) begin
        if (issue_eol) begin
          flush_count  <= '0;
          odd_row      <= !odd_row;
          flush_second <= 1'b1;
          if (flush_second) begin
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
  assign out_reserve = issue_reserve;

  // LINE STORE
  logic                         store_in_valid;
  hdr_t          [   LANES-1:0] store_in_px;
  win_side_t                    store_in_side;
  logic                         store_in_sof;
  logic                         store_in_eol;
  logic                         store_in_store;
  logic                         store_out_valid;
  store_column_t                store_out_px;
  /* verilator lint_off UNUSEDSIGNAL */  // rows at and below the centre are known from the row kind
  logic          [STORE_ROWS:0] store_out_row_valid;
  /* verilator lint_on UNUSEDSIGNAL */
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
      store_in_px    <= skid_beat.px;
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
      .out_events   (out_events)
  );

  // VERTICAL MIRROR
  // Rows above the frame come from out_row_valid, rows below it from the
  // generated rows, which the line store does not know about.
  function automatic column_t mirror_rows(input store_column_t rows, input logic [1:0] above_valid,
                                          input row_kind_e kind);
    column_t column;
    column[0] = rows[4];
    column[1] = rows[3];
    column[2] = rows[2];
    column[3] = rows[1];
    column[4] = rows[0];
    if (!above_valid[0]) begin
      column[0] = rows[0];
      column[1] = rows[1];
    end else if (!above_valid[1]) begin
      column[0] = rows[2];
    end
    if (kind == ROW_BOT0) begin
      column[4] = rows[2];
    end else if (kind == ROW_BOT1) begin
      column[3] = rows[3];
      column[4] = rows[4];
    end
    return column;
  endfunction

  logic      vert_valid;
  column_t   vert_column;
  win_side_t vert_side;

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
      vert_column <= mirror_rows(store_out_px, store_out_row_valid[4:3], store_out_side.kind);
      vert_side   <= store_out_side;
    end
  end

  // HORIZONTAL WINDOW
  // The current beat leaves when the next beat of its row arrives. The last
  // beat of a row leaves alone in the idle cycle that follows it.
  column_t   prev_column;
  column_t   cur_column;
  win_side_t cur_side;
  logic      cur_pending;
  logic      tail_pending;
  logic      emit;
  window_t   emit_window;
  win_info_t emit_info;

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
      prev_column <= cur_column;
      cur_column  <= vert_column;
      cur_side    <= vert_side;
    end
  end

  always_comb begin
    for (int unsigned row = 0; row < WIN_ROWS; row++) begin
      emit_window[row][0] = cur_side.first ? vert_column[row][0] : prev_column[row][0];
      emit_window[row][1] = cur_side.first ? cur_column[row][1] : prev_column[row][1];
      emit_window[row][2] = cur_column[row][0];
      emit_window[row][3] = cur_column[row][1];
      emit_window[row][4] = tail_pending ? cur_column[row][0] : vert_column[row][0];
      emit_window[row][5] = tail_pending ? prev_column[row][1] : vert_column[row][1];
    end
    emit_info.mark.sof = cur_side.first && (cur_side.kind == ROW_TOP0);
    emit_info.mark.eol = tail_pending;
    emit_info.mark.eof = tail_pending && (cur_side.kind == ROW_BOT1);
    emit_info.stamp    = cur_side.stamp;
    emit_info.odd_row  = cur_side.odd_row;
  end

  // WINDOW REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (clear) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= emit && (cur_side.kind != ROW_NONE);
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      out_window <= emit_window;
      out_info   <= emit_info;
    end
  end

  assign idle = !frame_open && !skid_valid;

endmodule
