// Random reads and writes on one da_ram_sp against an array in the testbench.
module ram_exerciser #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 1024,
  parameter int unsigned OPERATIONS = 20000
) (
  input logic clk,
  output logic done,
  output int unsigned errors
);

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic              en = 1'b0;
  logic              we = 1'b0;
  logic [ADDR_W-1:0] addr = '0;
  logic [ WIDTH-1:0] wdata = '0;
  logic [ WIDTH-1:0] rdata;

  da_ram_sp #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_ram (
    .clk  (clk),
    .en   (en),
    .we   (we),
    .addr (addr),
    .wdata(wdata),
    .rdata(rdata)
  );

  logic [WIDTH-1:0] model  [DEPTH];
  logic             written[DEPTH];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int unsigned i = 0; i < WIDTH; i++) word[i] = 1'($urandom);
    return word;
  endfunction

  initial begin
    done   = 1'b0;
    errors = 0;
    for (int unsigned i = 0; i < DEPTH; i++) written[i] = 1'b0;
    @(posedge clk);

    for (int unsigned operation = 0; operation < OPERATIONS; operation++) begin
      int unsigned             target;
      logic                    read_check;
      logic        [WIDTH-1:0] expected;

      #0.5;
      target = $urandom_range(0, DEPTH - 1);
      en = ($urandom_range(0, 9) != 0);
      we = ($urandom_range(0, 2) == 0);
      addr = ADDR_W'(target);
      wdata = random_word();
      read_check = en && !we && written[target];
      expected = model[target];
      if (en && we) begin
        model[target]   = wdata;
        written[target] = 1'b1;
      end

      // Read data is valid in the cycle after the read only.
      @(posedge clk);
      #0.5;
      en = 1'b0;
      if (read_check && rdata !== expected) begin
        $error("%m: word %0d read %h, expected %h", target, rdata, expected);
        errors++;
      end
    end
    done = 1'b1;
  end

endmodule
