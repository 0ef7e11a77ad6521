// Assertions bound into every da_window.
module da_window_checker
  import da_pkg::*;
  import da_window_pkg::*;
#(
    parameter int unsigned ROWS = 5,
    parameter int unsigned COLUMN_LEAD = 1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input frame_cfg_t [1:0] frame_cfg,
    input logic out_valid,
    input win_info_t out_info,
    input logic vert_valid,
    input logic tail_pending,
    input logic issue,
    input logic gap,
    input logic out_room,
    input logic out_reserve,
    input logic col_early_valid,
    input logic flushing,
    input logic flush_count_zero,
    input logic issue_flush_zero
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || clear);

  // ROW TAIL
  // The last beat of a row leaves in the idle cycle after it, which only
  // works if no beat comes out of the line store in that cycle.
  assert property (!(vert_valid && tail_pending))
  else $error("da_window %m: beat arrived while a row tail was pending");

  assert property (gap |-> !issue)
  else $error("da_window %m: beat issued in the idle cycle after a row end");

  // FLUSH STATE
  // Rows of the frame carry flush number 0, and the beat count of the
  // generated rows rests at 0 outside them.
  assert property (issue && !flushing |-> issue_flush_zero)
  else $error("da_window %m: row of the frame issued with a flush number");

  assert property (!flushing |-> flush_count_zero)
  else $error("da_window %m: flush beat count away from 0 outside the generated rows");

  // CREDITS
  assert property (out_reserve |-> out_room)
  else $error("da_window %m: window issued without a free credit");

  // COLUMN DECODE
  // A column handed to the unit's decoders comes back with the taps of its own beat.
  assert property (col_early_valid |-> ##(COLUMN_LEAD) vert_valid)
  else $error("da_window %m: decoded column out of step with the line store");

  // FRAME POSITION
  // The centre of every window is counted from the marks of the windows that left before it.
  localparam int REACH = (ROWS - 1) / 2;

  logic             tracking;
  row_t             next_row;
  beat_idx_t        next_beat;
  row_t             centre_row;
  beat_idx_t        centre_beat;
  frame_cfg_t       frame;
  logic       [1:0] expect_col_phase;
  edge_taps_t       expect_rows;
  edge_taps_t [LANES-1:0] expect_cols;

  assign centre_row = out_info.mark.sof ? '0 : next_row;
  assign centre_beat = out_info.mark.sof ? '0 : next_beat;
  assign frame = frame_cfg[out_info.stamp.ctx];
  assign expect_col_phase = {centre_beat[0], 1'b0};

  always_comb begin
    expect_rows = '0;
    expect_cols = '0;
    for (int d = -REACH; d <= REACH; d++) begin
      int row;
      row = int'(centre_row) + d;
      expect_rows[2+d] = row < 0 || row >= int'(frame.height);
      for (int lane = 0; lane < LANES; lane++) begin
        int col;
        col = LANES * int'(centre_beat) + lane + d;
        expect_cols[lane][2+d] = col < 0 || col >= int'(frame.width);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking  <= 1'b0;
      next_row  <= '0;
      next_beat <= '0;
    end else if (clear) begin
      tracking <= 1'b0;
    end else if (out_valid && (tracking || out_info.mark.sof)) begin
      tracking  <= !out_info.mark.eof;
      next_row  <= out_info.mark.eol ? centre_row + 1'b1 : centre_row;
      next_beat <= out_info.mark.eol ? '0 : centre_beat + 1'b1;
    end
  end

  assert property (out_valid && (tracking || out_info.mark.sof)
                   |-> out_info.row_phase == centre_row[1:0]
                       && out_info.odd_row == centre_row[0])
  else $error("da_window %m: row phase %0d at centre row %0d", out_info.row_phase, centre_row);

  assert property (out_valid && (tracking || out_info.mark.sof)
                   |-> out_info.col_phase == expect_col_phase)
  else $error("da_window %m: column phase %0d at beat %0d", out_info.col_phase, centre_beat);

  assert property (out_valid && (tracking || out_info.mark.sof)
                   |-> out_info.row_outside == expect_rows)
  else
    $error(
        "da_window %m: rows outside %b, expected %b at row %0d",
        out_info.row_outside,
        expect_rows,
        centre_row
    );

  assert property (out_valid && (tracking || out_info.mark.sof)
                   |-> out_info.col_outside == expect_cols)
  else
    $error(
        "da_window %m: columns outside %b, expected %b at beat %0d",
        out_info.col_outside,
        expect_cols,
        centre_beat
    );

endmodule

bind da_window da_window_checker #(
    .ROWS       (ROWS),
    .COLUMN_LEAD(COLUMN_LEAD)
) u_window_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .clear           (clear),
    .frame_cfg       (frame_cfg),
    .out_valid       (out_valid),
    .out_info        (out_info),
    .vert_valid      (vert_valid),
    .tail_pending    (tail_pending),
    .issue           (issue),
    .gap             (gap),
    .out_room        (out_room),
    .out_reserve     (out_reserve),
    .col_early_valid (col_early_valid),
    .flushing        (flushing),
    .flush_count_zero(flush_count == '0),
    .issue_flush_zero(issue_side.flush == '0)
);
