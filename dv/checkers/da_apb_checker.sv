// APB4 protocol checks on the register port and its statistics window requests.
module da_apb_checker
  import da_pkg::*;
#(
    parameter int unsigned ADDR_W = 17
) (
    input logic              clk,
    input logic              rst_n,
    input logic [ADDR_W-1:0] apb_paddr,
    input logic              apb_psel,
    input logic              apb_penable,
    input logic              apb_pwrite,
    input logic [      31:0] apb_pwdata,
    input logic [      31:0] apb_prdata,
    input logic              apb_pready,
    input logic              apb_pslverr,
    input table_req_t        regs_stats_req,
    input result_rsp_t       stats_regs_rsp
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // REQUESTER
  a_enable_needs_select :
  assert property (apb_penable |-> apb_psel)
  else $error("PENABLE without PSEL");

  a_access_follows_setup :
  assert property (apb_psel && !apb_penable |=> apb_psel && apb_penable)
  else $error("setup phase not followed by an access phase");

  a_setup_stable :
  assert property (apb_psel && !apb_penable |=> $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && (!apb_pwrite || $stable(
      apb_pwdata
  )))
  else $error("address or control changed from setup to access");

  a_wait_stable :
  assert property (apb_psel && apb_penable && !apb_pready |=> apb_psel && apb_penable && $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && (!apb_pwrite || $stable(
      apb_pwdata
  )))
  else $error("access changed during a wait state");

  a_enable_drops :
  assert property (apb_psel && apb_penable && apb_pready |=> !apb_penable)
  else $error("PENABLE held after the transfer completed");

  // COMPLETER
  a_ready_in_access :
  assert property (apb_pready |-> apb_psel && apb_penable)
  else $error("PREADY outside an access phase");

  a_error_with_ready :
  assert property (apb_pslverr |-> apb_pready)
  else $error("PSLVERR without PREADY");

  a_response_known :
  assert property (!$isunknown({apb_pready, apb_pslverr}))
  else $error("PREADY or PSLVERR unknown");

  a_read_data_known :
  assert property (apb_pready && !apb_pwrite |-> !$isunknown(apb_prdata))
  else $error("read data unknown");

  // STATISTICS WINDOW REQUESTS
  a_stats_request_held :
  assert property (regs_stats_req.valid && !stats_regs_rsp.ready |=> regs_stats_req.valid &&
                   $stable(regs_stats_req.index) && $stable(regs_stats_req.bank) &&
                   $stable(regs_stats_req.camera))
  else $error("statistics request changed before its response");

  a_stats_request_read :
  assert property (regs_stats_req.valid |-> !regs_stats_req.write)
  else $error("write request to the statistics windows");

  a_stats_response_requested :
  assert property (stats_regs_rsp.ready |-> regs_stats_req.valid)
  else $error("statistics response without a request");

  a_stats_request_ends :
  assert property (regs_stats_req.valid && stats_regs_rsp.ready |=> !regs_stats_req.valid)
  else $error("statistics request held after its response");

endmodule

bind da_regs da_apb_checker #(
    .ADDR_W(da_regs_pkg::APB_ADDR_W)
) u_apb_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .apb_paddr     (apb_paddr),
    .apb_psel      (apb_psel),
    .apb_penable   (apb_penable),
    .apb_pwrite    (apb_pwrite),
    .apb_pwdata    (apb_pwdata),
    .apb_prdata    (apb_prdata),
    .apb_pready    (apb_pready),
    .apb_pslverr   (apb_pslverr),
    .regs_stats_req(regs_stats_req),
    .stats_regs_rsp(stats_regs_rsp)
);
