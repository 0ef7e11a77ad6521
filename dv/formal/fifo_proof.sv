// One da_fifo against a count model and one tracked word of free data.
module fifo_proof #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             track       // the word pushed in this cycle is the tracked one
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef logic [COUNT_W-1:0] count_t;

  logic             in_ready;
  logic             out_valid;
  logic [WIDTH-1:0] out_data;
  count_t           count;

  da_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

`ifdef FORMAL
  // RESET AT THE START
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // COUNT MODEL
  logic   push;
  logic   pop;
  count_t model_count;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count <= '0;
    end else if (clear) begin
      model_count <= '0;
    end else begin
      model_count <= model_count + count_t'(push) - count_t'(pop);
    end
  end

  // TRACKED WORD
  tracked_word #(
      .WIDTH  (WIDTH),
      .COUNT_W(COUNT_W)
  ) u_tracked (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .check    (started && rst_n),
      .track    (track),
      .push     (push),
      .push_data(in_data),
      .pop      (pop),
      .pop_data (out_data),
      .held     (model_count)
  );

  // PROPERTIES
  always_comb begin
    if (started && rst_n) begin
      assert (32'(model_count) <= DEPTH);
      assert (count == model_count);
      assert (out_valid == (model_count != '0));
      assert (in_ready == (32'(model_count) < DEPTH));
    end
  end
`endif

endmodule
