// da_ram_sp at the sizes in use, with flips injected into the macro models.
module tb_ram;

  timeunit 1ns; timeprecision 1ps;

  import dv_ram_pkg::*;

  logic clk = 1'b0;

  always #1 clk = ~clk;

  // SIZES IN USE
  localparam int unsigned SIZES = 6;

  logic        [SIZES-1:0] done;
  int unsigned             errors[SIZES];

  ram_exerciser #(
    .WIDTH(36),
    .DEPTH(1920)
  ) u_pool (
    .clk(clk),
    .done(done[0]),
    .errors(errors[0])
  );
  ram_exerciser #(
    .WIDTH(72),
    .DEPTH(960)
  ) u_window (
    .clk(clk),
    .done(done[1]),
    .errors(errors[1])
  );
  ram_exerciser #(
    .WIDTH(96),
    .DEPTH(960)
  ) u_store (
    .clk(clk),
    .done(done[2]),
    .errors(errors[2])
  );
  ram_exerciser #(
    .WIDTH(60),
    .DEPTH(960)
  ) u_chroma (
    .clk(clk),
    .done(done[3]),
    .errors(errors[3])
  );
  ram_exerciser #(
    .WIDTH(36),
    .DEPTH(600)
  ) u_table (
    .clk(clk),
    .done(done[4]),
    .errors(errors[4])
  );
  ram_exerciser #(
    .WIDTH(16),
    .DEPTH(64)
  ) u_small (
    .clk(clk),
    .done(done[5]),
    .errors(errors[5])
  );

  // INJECTION THROUGH A MACRO MODEL
  localparam int unsigned PROBE_WORDS = 256;

  logic        probe_en = 1'b0;
  logic        probe_we = 1'b0;
  logic [ 7:0] probe_addr = '0;
  logic [31:0] probe_wdata = '0;
  logic [31:0] probe_rdata;

  fakeram7_256x32 u_probe (
    .rd_out (probe_rdata),
    .addr_in(probe_addr),
    .we_in  (probe_we),
    .wd_in  (probe_wdata),
    .clk    (clk),
    .ce_in  (probe_en)
  );

  int unsigned probe_errors = 0;

  task automatic probe_write(input int unsigned addr, input logic [31:0] data);
    #0.5;
    probe_en = 1'b1;
    probe_we = 1'b1;
    probe_addr = 8'(addr);
    probe_wdata = data;
    @(posedge clk);
    #0.5;
    probe_en = 1'b0;
  endtask

  task automatic probe_read(input int unsigned addr, output logic [31:0] data);
    #0.5;
    probe_en   = 1'b1;
    probe_we   = 1'b0;
    probe_addr = 8'(addr);
    @(posedge clk);
    #0.5;
    probe_en = 1'b0;
    data = probe_rdata;
  endtask

  task automatic expect_word(input int unsigned addr, input logic [31:0] expected,
                             input string what);
    logic [31:0] data;
    probe_read(addr, data);
    if (data !== expected) begin
      $error("probe %s: word %0d read %h, expected %h", what, addr, data, expected);
      probe_errors++;
    end
  endtask

  initial begin
    logic [31:0] data;
    int          armed;
    int          flipped_words;

    @(posedge clk);
    for (int unsigned addr = 0; addr < PROBE_WORDS; addr++) probe_write(addr, 32'h0);

    // ONE-SHOT FLIPS
    armed = dv_ram_inject("u_probe", 17, 5);
    if (armed != 1) begin
      $error("inject armed %0d macros, expected 1", armed);
      probe_errors++;
    end
    expect_word(16, 32'h0, "neighbour");
    expect_word(17, 32'h20, "single flip");
    expect_word(17, 32'h20, "flip persists");
    probe_write(17, 32'h0);
    expect_word(17, 32'h0, "rewrite clears");

    void'(dv_ram_inject("u_probe", 200, 30));
    void'(dv_ram_inject("u_probe", 200, 31));
    expect_word(200, 32'hc000_0000, "adjacent double");
    if (dv_ram_flipped_bits() != 3) begin
      $error("flipped bits %0d, expected 3", dv_ram_flipped_bits());
      probe_errors++;
    end
    if (dv_ram_active() != 0) begin
      $error("injector still active after one-shot flips");
      probe_errors++;
    end

    // RANDOM FLIPS, ONE DRAW PER WORD AND FRAME
    dv_ram_clear();
    for (int unsigned addr = 0; addr < PROBE_WORDS; addr++) probe_write(addr, 32'h0);
    dv_ram_select("u_probe");
    dv_ram_inject_random(64'd12345, 0.25, 0.25);
    flipped_words = 0;
    for (int unsigned addr = 0; addr < PROBE_WORDS; addr++) begin
      probe_read(addr, data);
      if (data != 0) flipped_words++;
      if ($countones(data) > 2 || ($countones(data) == 2 && (data & (data >> 1)) == 0)) begin
        $error("random flip in word %0d is not single or adjacent: %h", addr, data);
        probe_errors++;
      end
    end
    for (int unsigned addr = 0; addr < PROBE_WORDS; addr++) begin
      logic [31:0] again;
      probe_read(addr, again);
      if ($countones(again) > 2) begin
        $error("word %0d drawn twice in one frame: %h", addr, again);
        probe_errors++;
      end
    end
    if (flipped_words < 96 || flipped_words > 160) begin
      $error("%0d of %0d words flipped at a combined rate of 0.5", flipped_words, PROBE_WORDS);
      probe_errors++;
    end
    if (dv_ram_single_flips() + dv_ram_double_flips() != longint'(flipped_words)) begin
      $error("counters %0d + %0d disagree with %0d flipped words", dv_ram_single_flips(),
             dv_ram_double_flips(), flipped_words);
      probe_errors++;
    end
    dv_ram_next_frame();
    probe_read(0, data);
    dv_ram_inject_random(64'd0, 0.0, 0.0);
    dv_ram_select("");
    $display("random: %0d of %0d words flipped, %0d single, %0d double", flipped_words,
             PROBE_WORDS, dv_ram_single_flips(), dv_ram_double_flips());
    if (dv_ram_count() < 20) begin
      $error("only %0d macros registered", dv_ram_count());
      probe_errors++;
    end

    wait (&done);
    dv_ram_print();
    begin
      int unsigned total;
      total = probe_errors;
      for (int unsigned size = 0; size < SIZES; size++) total += errors[size];
      if (total != 0) begin
        $display("FAIL: %0d errors", total);
        $fatal(1);
      end
    end
    $display("PASS");
    $finish;
  end

endmodule
