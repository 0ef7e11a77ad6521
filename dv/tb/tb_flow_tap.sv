// Counts rows and frame marks at every unit boundary, for timeout reports.
module tb_flow_tap
  import da_pkg::*;
#(
    parameter int STAGE = 0
) (
    input logic  clk,
    input logic  rst_n,
    input logic  valid,
    input logic  ready,
    input mark_t mark
);

  import "DPI-C" function void tb_flow_mark(
    input int stage,
    input int flags
  );

  always_ff @(posedge clk) begin
    if (rst_n && valid && ready && (mark.sof || mark.eol || mark.eof)) begin
      tb_flow_mark(STAGE, int'({mark.sof, mark.eol, mark.eof}));
    end
  end

endmodule

bind da_top tb_flow_tap #(
    .STAGE(0)
) u_flow_align (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(align_fe_valid),
    .ready(fe_align_ready),
    .mark (align_fe_beat.mark)
);

bind da_top tb_flow_tap #(
    .STAGE(1)
) u_flow_fe (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(fe_merge_valid),
    .ready(merge_fe_ready),
    .mark (fe_merge_beat.mark)
);

bind da_top tb_flow_tap #(
    .STAGE(2)
) u_flow_merge (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(merge_tnr_valid),
    .ready(tnr_merge_ready),
    .mark (merge_tnr_beat.mark)
);

bind da_top tb_flow_tap #(
    .STAGE(7)
) u_flow_tnr (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(tnr_sdn_valid),
    .ready(sdn_tnr_ready),
    .mark (tnr_sdn_beat.mark)
);

bind da_top tb_flow_tap #(
    .STAGE(3)
) u_flow_sdn (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(sdn_dms_valid),
    .ready(dms_sdn_ready),
    .mark (sdn_dms_beat.mark)
);

bind da_top tb_flow_tap #(
    .STAGE(4)
) u_flow_dms (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(dms_ccm_valid),
    .ready(ccm_dms_ready),
    .mark (dms_ccm_beat.mark)
);

bind da_top tb_flow_tap #(
    .STAGE(5)
) u_flow_ccm (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(ccm_tone_valid),
    .ready(tone_ccm_ready),
    .mark (ccm_tone_beat.mark)
);

bind da_top tb_flow_tap #(
    .STAGE(6)
) u_flow_tone (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(tone_out_valid),
    .ready(out_tone_ready),
    .mark (tone_out_beat.mark)
);
