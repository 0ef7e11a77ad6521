// Assertions bound into the RAW front end.
module da_fe_checker
  import da_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       ctrl_all_abort,
    input logic       fe_ctrl_idle,
    input logic       lsc_regs_init_done,
    input table_req_t regs_lsc_req,
    input table_rsp_t lsc_regs_rsp,
    input logic       align_fe_valid,
    input logic       fe_align_ready,
    input logic       fe_merge_valid,
    input logic       merge_fe_ready
);

  // NOTHING TAKEN BEFORE INIT OR DURING ABORT
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_align_ready |-> lsc_regs_init_done && !ctrl_all_abort)
  else $error("da_fe: input ready before init or during abort");

  // IDLE AFTER ABORT
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_all_abort |=> fe_ctrl_idle)
  else $error("da_fe: not idle in the cycle after an abort");

  // TABLE ANSWERS ONLY A HELD REQUEST, FOR ONE CYCLE
  assert property (@(posedge clk) disable iff (!rst_n) lsc_regs_rsp.ready |-> regs_lsc_req.valid)
  else $error("da_fe: table answer without a request");

  assert property (@(posedge clk) disable iff (!rst_n) lsc_regs_rsp.ready |=> !lsc_regs_rsp.ready)
  else $error("da_fe: table answer held for two cycles");

  // INPUT HANDSHAKE AS SEEN FROM THE UNIT
  assert property (@(posedge clk) disable iff (!rst_n || ctrl_all_abort)
    fe_merge_valid && !merge_fe_ready |=> fe_merge_valid)
  else $error("da_fe: output beat withdrawn");

  wire unused_inputs = ^{align_fe_valid};

endmodule

bind da_fe da_fe_checker u_fe_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctrl_all_abort    (ctrl_all_abort),
    .fe_ctrl_idle      (fe_ctrl_idle),
    .lsc_regs_init_done(lsc_regs_init_done),
    .regs_lsc_req      (regs_lsc_req),
    .lsc_regs_rsp      (lsc_regs_rsp),
    .align_fe_valid    (align_fe_valid),
    .fe_align_ready    (fe_align_ready),
    .fe_merge_valid    (fe_merge_valid),
    .merge_fe_ready    (merge_fe_ready)
);
