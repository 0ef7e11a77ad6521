// Event counters with a write-one clear.
module da_regs_counters
  import da_regs_pkg::*;
#(
    parameter int unsigned COUNT = 4
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  counter_t [COUNT-1:0] increment,
    input  logic     [COUNT-1:0] clear,
    output counter_t [COUNT-1:0] count
);

  // A clear in the cycle of an increment keeps the increment. The clear comes
  // late from the APB write, so it selects after the adder.
  for (genvar index = 0; index < COUNT; index++) begin : g_counter
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count[index] <= '0;
      end else if (clear[index] || increment[index] != '0) begin
        count[index] <= clear[index] ? increment[index] : count[index] + increment[index];
      end
    end
  end

endmodule
