// Assertions bound into every da_tnr.
module da_tnr_checker
  import da_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              ctrl_all_abort,
    input logic                              tnr_ctrl_idle,
    input logic                              merge_tnr_valid,
    input hdr_beat_t                         merge_tnr_beat,
    input logic                              tnr_merge_ready,
    input logic                              tnr_sdn_valid,
    input hdr_beat_t                         tnr_sdn_beat,
    input logic                              sdn_tnr_ready,
    input logic                              ref_tnr_valid,
    input ref_col_t                          ref_tnr_col,
    input logic                              tnr_ref_col_ready,
    input logic                              tnr_ref_valid,
    input ref_beat_t                         tnr_ref_beat,
    input logic                              ref_tnr_ready,
    input logic                              reserve,
    input logic                              room,
    input logic                              issue,
    input logic                              gap,
    input logic                              column_valid,
    input logic                              tail_pending,
    input logic                              col_take,
    input ref_col_t                          col_taken,
    input mark_t                             issue_mark,
    input tnr_cfg_t  [      1:0]             regs_tnr_cfg,
    input logic                              weight_valid,
    input logic                              weight_ctx,
    input logic      [LANES-1:0][       8:0] weight,
    input logic      [LANES-1:0]             weight_trusted,
    input logic      [LANES-1:0]             weight_still,
    input logic      [LANES-1:0][HIST_W-1:0] weight_history
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || ctrl_all_abort);

  // HANDSHAKES HOLD UNTIL TAKEN
  assert property (merge_tnr_valid && !tnr_merge_ready |=> merge_tnr_valid && $stable(
      merge_tnr_beat
  ))
  else $error("da_tnr %m: input beat changed or withdrawn while waiting");

  assert property (ref_tnr_valid && !tnr_ref_col_ready |=> ref_tnr_valid && $stable(ref_tnr_col))
  else $error("da_tnr %m: reference column changed or withdrawn while waiting");

  assert property (tnr_sdn_valid && !sdn_tnr_ready |=> tnr_sdn_valid && $stable(tnr_sdn_beat))
  else $error("da_tnr %m: output beat changed or withdrawn while waiting");

  assert property (tnr_ref_valid && !ref_tnr_ready |=> tnr_ref_valid && $stable(tnr_ref_beat))
  else $error("da_tnr %m: reference beat changed or withdrawn while waiting");

  // NO BLEND WITH AN UNTRUSTED CENTRE WORD
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assert property (weight_valid && !weight_trusted[lane] |-> weight[lane] == '0)
    else
      $error("da_tnr %m: lane %0d weight %0d with an untrusted reference word", lane, weight[lane]);
  end

  // HISTORY RESTART AND CAP
  logic [HIST_W-1:0] hist_max;
  logic [HIST_W-1:0] hist_restart;

  assign hist_max     = regs_tnr_cfg[weight_ctx].hist_max;
  assign hist_restart = (hist_max == '0) ? '0 : HIST_W'(1);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_history
    assert property (weight_valid && !weight_still[lane] |-> weight_history[lane] == hist_restart)
    else
      $error(
          "da_tnr %m: lane %0d history %0d of a pixel not blended as still, HMAX %0d",
          lane,
          weight_history[lane],
          hist_max
      );

    assert property (weight_valid |-> weight_history[lane] <= hist_max)
    else
      $error(
          "da_tnr %m: lane %0d history %0d above HMAX %0d", lane, weight_history[lane], hist_max
      );
  end

  // ROW TAIL
  // The last beat of a row leaves the window in the idle cycle after it, which only works if no
  // column arrives in that cycle.
  assert property (!(column_valid && tail_pending))
  else $error("da_tnr %m: column arrived while a row tail was pending");

  assert property (gap |-> !issue)
  else $error("da_tnr %m: beat issued in the idle cycle after a row end");

  // CREDITS
  assert property (reserve |-> room)
  else $error("da_tnr %m: beat issued without a free credit in every output buffer");

  // ONE COLUMN AND ONE REFERENCE BEAT PER OUTPUT BEAT
  assert property (col_take == reserve)
  else $error("da_tnr %m: output beat issued without its own reference column");

  assert property (col_take |-> col_taken.mark == issue_mark)
  else $error("da_tnr %m: column mark %b at an output beat marked %b", col_taken.mark, issue_mark);

  int unsigned cols_taken;
  int unsigned px_sent;
  int unsigned refs_sent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cols_taken <= 0;
      px_sent    <= 0;
      refs_sent  <= 0;
    end else if (ctrl_all_abort) begin
      cols_taken <= 0;
      px_sent    <= 0;
      refs_sent  <= 0;
    end else begin
      cols_taken <= cols_taken + 32'(col_take);
      px_sent    <= px_sent + 32'(tnr_sdn_valid && sdn_tnr_ready);
      refs_sent  <= refs_sent + 32'(tnr_ref_valid && ref_tnr_ready);
    end
  end

  assert property (px_sent <= cols_taken && refs_sent <= cols_taken)
  else
    $error(
        "da_tnr %m: %0d pixel and %0d reference beats for %0d columns",
        px_sent,
        refs_sent,
        cols_taken
    );

  assert property (tnr_ctrl_idle |-> px_sent == cols_taken && refs_sent == cols_taken)
  else
    $error(
        "da_tnr %m: idle after %0d pixel and %0d reference beats for %0d columns",
        px_sent,
        refs_sent,
        cols_taken
    );

  // IDLE
  assert property (tnr_ctrl_idle |-> !tnr_sdn_valid && !tnr_ref_valid)
  else $error("da_tnr %m: idle with a beat waiting at an output");

endmodule

bind da_tnr da_tnr_checker u_tnr_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctrl_all_abort   (ctrl_all_abort),
    .tnr_ctrl_idle    (tnr_ctrl_idle),
    .merge_tnr_valid  (merge_tnr_valid),
    .merge_tnr_beat   (merge_tnr_beat),
    .tnr_merge_ready  (tnr_merge_ready),
    .tnr_sdn_valid    (tnr_sdn_valid),
    .tnr_sdn_beat     (tnr_sdn_beat),
    .sdn_tnr_ready    (sdn_tnr_ready),
    .ref_tnr_valid    (ref_tnr_valid),
    .ref_tnr_col      (ref_tnr_col),
    .tnr_ref_col_ready(tnr_ref_col_ready),
    .tnr_ref_valid    (tnr_ref_valid),
    .tnr_ref_beat     (tnr_ref_beat),
    .ref_tnr_ready    (ref_tnr_ready),
    .reserve          (reserve),
    .room             (u_window.out_room),
    .issue            (u_window.issue),
    .gap              (u_window.gap),
    .column_valid     (u_window.vert_valid),
    .tail_pending     (u_window.tail_pending),
    .col_take         (u_window.col_skid_ready),
    .col_taken        (u_window.col_skid),
    .issue_mark       (u_window.issue_mark),
    .regs_tnr_cfg     (regs_tnr_cfg),
    .weight_valid     (u_blend.weight_valid),
    .weight_ctx       (u_blend.weight_ctx),
    .weight           (u_blend.weight),
    .weight_trusted   (u_blend.weight_trusted),
    .weight_still     (u_blend.weight_still),
    .weight_history   (u_blend.weight_history)
);
