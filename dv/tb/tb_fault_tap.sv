// Reports the cycle of every aligner fault pulse to the testbench.
module tb_fault_tap
  import da_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // cause and position come from the error log
    input fault_t align_ctrl_fault
    /* verilator lint_on UNUSEDSIGNAL */
);

  import "DPI-C" function void tb_align_fault();

  always_ff @(posedge clk) begin
    if (rst_n && align_ctrl_fault.valid) begin
      tb_align_fault();
    end
  end

endmodule

bind da_align tb_fault_tap u_fault_tap (
    .clk             (clk),
    .rst_n           (rst_n),
    .align_ctrl_fault(align_ctrl_fault)
);
