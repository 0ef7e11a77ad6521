// Hands every merged beat to the testbench for the accuracy measurement.
module tb_merge_tap
  import da_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      merge_sdn_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the stamp is not needed here
    input hdr_beat_t merge_sdn_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      sdn_merge_ready
);

  import "DPI-C" function void tb_merge_beat(
    input int flags,
    input int pixel0,
    input int pixel1
  );

  always_ff @(posedge clk) begin
    if (rst_n && merge_sdn_valid && sdn_merge_ready) begin
      tb_merge_beat(int'({merge_sdn_beat.mark.sof, merge_sdn_beat.mark.eol, merge_sdn_beat.mark.eof
                    }), int'(merge_sdn_beat.px[0]), int'(merge_sdn_beat.px[1]));
    end
  end

endmodule

bind da_top tb_merge_tap u_merge_tap (
    .clk            (clk),
    .rst_n          (rst_sync_n),
    .merge_sdn_valid(merge_tnr_valid),
    .merge_sdn_beat (merge_tnr_beat),
    .sdn_merge_ready(tnr_merge_ready)
);
