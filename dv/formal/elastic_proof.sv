// One da_elastic behind a pipeline that keeps the credit rule, with one tracked beat.
module elastic_proof #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             reserve,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             track       // the beat written in this cycle is the tracked one
);

  localparam int unsigned HELD_W = $clog2(2 * DEPTH + 4);

  typedef logic [HELD_W-1:0] held_t;

  logic             room;
  logic             idle;
  logic             out_valid;
  logic [WIDTH-1:0] out_data;
  logic             corrected;
  logic             uncorrectable;

  da_elastic #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .reserve      (reserve),
      .room         (room),
      .idle         (idle),
      .in_valid     (in_valid),
      .in_data      (in_data),
      .out_valid    (out_valid),
      .out_ready    (out_ready),
      .out_data     (out_data),
      .corrected    (corrected),
      .uncorrectable(uncorrectable)
  );

`ifdef FORMAL
  // RESET AT THE START
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // PIPELINE AHEAD OF THE BUFFER
  // A beat is admitted only on a free credit and reaches the buffer at least
  // one cycle later. A clear empties the pipeline too.
  logic  take;
  held_t pipeline;
  held_t stored;  // written and not yet taken from the output
  held_t credits;

  assign take = out_valid && out_ready;

  always_comb begin
    if (reserve) assume (room);
    if (in_valid) assume (pipeline != '0);
    if (clear) assume (!reserve && !in_valid);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipeline <= '0;
      stored   <= '0;
      credits  <= '0;
    end else if (clear) begin
      pipeline <= '0;
      stored   <= '0;
      credits  <= '0;
    end else begin
      pipeline <= pipeline + held_t'(reserve) - held_t'(in_valid);
      stored   <= stored + held_t'(in_valid) - held_t'(take);
      credits  <= credits + held_t'(reserve) - held_t'(u_dut.pop);
    end
  end

  // TRACKED BEAT
  tracked_word #(
      .WIDTH  (WIDTH),
      .COUNT_W(HELD_W)
  ) u_tracked (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .check    (started && rst_n),
      .track    (track),
      .push     (in_valid),
      .push_data(in_data),
      .pop      (take),
      .pop_data (out_data),
      .held     (stored)
  );

  // PROPERTIES
  always_comb begin
    if (started && rst_n) begin
      assert (!(in_valid && u_dut.full));
      assert (u_dut.reserved == credits);
      assert (32'(credits) <= DEPTH);
      assert (room == (32'(credits) < DEPTH));
      assert (idle == (pipeline == '0 && stored == '0));
      if (out_valid) assert (stored != '0);
      assert (!corrected && !uncorrectable);
    end
  end
`endif

endmodule
