// Random traffic through da_skid and da_fifo against a queue model.
module tb_flow;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned WIDTH = 16;
  localparam int unsigned CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;

  always #1 clk = ~clk;

  int unsigned errors = 0;

  // DEVICES UNDER TEST
  // Index 0 is the skid buffer, 1 to 3 are FIFOs of depth 5, 4 and 1.
  localparam int unsigned DUTS = 4;

  logic [DUTS-1:0]            in_valid;
  logic [DUTS-1:0]            in_ready;
  logic [DUTS-1:0][WIDTH-1:0] in_data;
  logic [DUTS-1:0]            out_valid;
  logic [DUTS-1:0]            out_ready;
  logic [DUTS-1:0][WIDTH-1:0] out_data;
  logic [     2:0]            count_5;
  logic [     2:0]            count_4;
  logic [     0:0]            count_1;

  da_skid #(
    .WIDTH(WIDTH)
  ) u_skid (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .in_valid (in_valid[0]),
    .in_ready (in_ready[0]),
    .in_data  (in_data[0]),
    .out_valid(out_valid[0]),
    .out_ready(out_ready[0]),
    .out_data (out_data[0])
  );

  da_fifo #(
    .WIDTH(WIDTH),
    .DEPTH(5)
  ) u_fifo_5 (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .in_valid (in_valid[1]),
    .in_ready (in_ready[1]),
    .in_data  (in_data[1]),
    .out_valid(out_valid[1]),
    .out_ready(out_ready[1]),
    .out_data (out_data[1]),
    .count    (count_5)
  );

  da_fifo #(
    .WIDTH(WIDTH),
    .DEPTH(4)
  ) u_fifo_4 (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .in_valid (in_valid[2]),
    .in_ready (in_ready[2]),
    .in_data  (in_data[2]),
    .out_valid(out_valid[2]),
    .out_ready(out_ready[2]),
    .out_data (out_data[2]),
    .count    (count_4)
  );

  da_fifo #(
    .WIDTH(WIDTH),
    .DEPTH(1)
  ) u_fifo_1 (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .in_valid (in_valid[3]),
    .in_ready (in_ready[3]),
    .in_data  (in_data[3]),
    .out_valid(out_valid[3]),
    .out_ready(out_ready[3]),
    .out_data (out_data[3]),
    .count    (count_1)
  );

  // SOURCES, SINKS AND SCOREBOARDS
  logic        [WIDTH-1:0] expected   [DUTS] [$];
  int unsigned             transfers  [DUTS];
  int unsigned             streak     [DUTS];
  int unsigned             best_streak[DUTS];
  int unsigned             phase;
  logic        [ DUTS-1:0] sent;

  function automatic int unsigned percent_valid(int unsigned dut);
    case (phase % 4)
      0: return 100;
      1: return 50;
      2: return 90;
      default: return 20 + 10 * dut;
    endcase
  endfunction

  function automatic int unsigned percent_ready(int unsigned dut);
    case (phase % 4)
      0: return 100;
      1: return 90;
      2: return 30;
      default: return 60 - 10 * dut;
    endcase
  endfunction

  initial begin
    in_valid = '0;
    in_data = '0;
    out_ready = '0;
    sent = '0;
    repeat (3) @(posedge clk);
    #0.5;
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      phase = cycle / 5000;

      // Drive just after the rising edge, score at the falling edge what the next rising edge takes.
      @(posedge clk);
      #0.5;
      clear = ($urandom_range(0, 3999) == 0);
      for (int unsigned dut = 0; dut < DUTS; dut++) begin
        if (!in_valid[dut] || sent[dut]) begin
          in_valid[dut] = ($urandom_range(1, 100) <= percent_valid(dut));
          in_data[dut]  = WIDTH'($urandom);
        end
        out_ready[dut] = ($urandom_range(1, 100) <= percent_ready(dut));
      end

      @(negedge clk);
      for (int unsigned dut = 0; dut < DUTS; dut++) begin
        sent[dut] = in_valid[dut] && in_ready[dut];
        if (clear) begin
          expected[dut].delete();
          streak[dut] = 0;
          sent[dut]   = 1'b1;
          continue;
        end
        if (out_valid[dut] && out_ready[dut]) begin
          if (expected[dut].size() == 0) begin
            $error("dut %0d: output %h with nothing sent", dut, out_data[dut]);
            errors++;
          end else begin
            logic [WIDTH-1:0] head;
            head = expected[dut].pop_front();
            if (head !== out_data[dut]) begin
              $error("dut %0d: got %h, expected %h", dut, out_data[dut], head);
              errors++;
            end
          end
          transfers[dut]++;
          streak[dut]++;
          if (streak[dut] > best_streak[dut]) best_streak[dut] = streak[dut];
        end else begin
          streak[dut] = 0;
        end
        if (sent[dut]) expected[dut].push_back(in_data[dut]);
      end
    end

    // THROUGHPUT
    // With valid and ready held high the skid buffer and the deeper FIFOs move a beat every cycle.
    for (int unsigned dut = 0; dut < 3; dut++) begin
      if (best_streak[dut] < 1000) begin
        $error("dut %0d: longest run of back-to-back transfers only %0d", dut, best_streak[dut]);
        errors++;
      end
    end

    for (int unsigned dut = 0; dut < DUTS; dut++) begin
      $display("dut %0d: %0d transfers, longest run %0d", dut, transfers[dut], best_streak[dut]);
    end
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
