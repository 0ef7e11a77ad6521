// Hands every beat into the spatial denoiser and the demosaic to the testbench.
module tb_stage_tap
  import da_pkg::*;
#(
    parameter int STAGE = 0
) (
    input logic      clk,
    input logic      rst_n,
    input logic      valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the stamp is not needed here
    input hdr_beat_t beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      ready
);

  import "DPI-C" function void tb_stage_beat(
    input int stage,
    input int flags,
    input int pixel0,
    input int pixel1
  );

  always_ff @(posedge clk) begin
    if (rst_n && valid && ready) begin
      tb_stage_beat(STAGE, int'({beat.mark.sof, beat.mark.eol, beat.mark.eof}), int'(beat.px[0]),
                    int'(beat.px[1]));
    end
  end

endmodule

bind da_top tb_stage_tap #(
    .STAGE(0)
) u_tnr_out_tap (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(tnr_sdn_valid),
    .beat (tnr_sdn_beat),
    .ready(sdn_tnr_ready)
);

bind da_top tb_stage_tap #(
    .STAGE(1)
) u_sdn_out_tap (
    .clk  (clk),
    .rst_n(rst_sync_n),
    .valid(sdn_dms_valid),
    .beat (sdn_dms_beat),
    .ready(dms_sdn_ready)
);
