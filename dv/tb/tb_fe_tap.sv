// Hands every front-end beat to the testbench, to tell a front-end
// difference from a merge difference.
module tb_fe_tap (
    input logic                clk,
    input logic                rst_n,
    input logic                fe_merge_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the stamp is not needed here
    input da_fe_pkg::fe_beat_t fe_merge_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                merge_fe_ready
);

  import "DPI-C" function void tb_fe_beat(
    input int flags,
    input int exposure,
    input int sat0,
    input int level0,
    input int gained0,
    input int sat1,
    input int level1,
    input int gained1
  );

  always_ff @(posedge clk) begin
    if (rst_n && fe_merge_valid && merge_fe_ready) begin
      for (int exposure = 0; exposure < da_pkg::EXPOSURES; exposure++) begin
        tb_fe_beat(
            int'({fe_merge_beat.mark.sof, fe_merge_beat.mark.eol, fe_merge_beat.mark.eof}),
            exposure, int'(fe_merge_beat.px[exposure][0].sat),
            int'(fe_merge_beat.px[exposure][0].level), int'(fe_merge_beat.px[exposure][0].gained),
            int'(fe_merge_beat.px[exposure][1].sat), int'(fe_merge_beat.px[exposure][1].level),
            int'(fe_merge_beat.px[exposure][1].gained));
      end
    end
  end

endmodule

bind da_top tb_fe_tap u_fe_tap (
    .clk           (clk),
    .rst_n         (rst_sync_n),
    .fe_merge_valid(fe_merge_valid),
    .fe_merge_beat (fe_merge_beat),
    .merge_fe_ready(merge_fe_ready)
);
