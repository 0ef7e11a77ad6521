// Output buffer of a unit: credits, a FIFO of SEC-DED protected words and a skid.
module da_elastic #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // CREDITS
    input  logic reserve,  // a beat entered the pipeline ahead
    output logic room,     // a further beat may enter
    output logic idle,     // nothing reserved and nothing held

    // BEATS
    input  logic             in_valid,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data,

    // EVENTS, ONE CYCLE AFTER THE WORD IS READ
    output logic corrected,
    output logic uncorrectable
);

  localparam int unsigned PAIRS = da_pkg::elastic_pairs(WIDTH);
  localparam int unsigned DATA_W = da_pkg::elastic_data_width(WIDTH);
  localparam int unsigned CODES = 2 * PAIRS;
  localparam int unsigned PADDED_W = CODES * DATA_W;
  localparam int unsigned PAIR_W = 2 * da_pkg::secded_width(DATA_W);

  typedef logic [PAIR_W-1:0] pair_word_t;
  typedef logic [$clog2(DEPTH+1)-1:0] count_t;

  count_t                             reserved;
  count_t                             count;
  logic                               push;
  logic                               pop;
  logic                               full;
  logic                               fifo_valid;
  logic                               skid_ready;

  logic                [PADDED_W-1:0] write_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                [PADDED_W-1:0] read_data;  // padding bits above WIDTH are dropped
  /* verilator lint_on UNUSEDSIGNAL */
  da_pkg::ecc_status_t [   CODES-1:0] read_status;

  // Every pair FIFO sees the same pushes and pops, so pair 0 speaks for all.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                [   PAIRS-1:0] pair_ready;  // credits keep every FIFO from filling
  logic                [   PAIRS-1:0] pair_valid;
  count_t              [   PAIRS-1:0] pair_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign count      = pair_count[0];
  assign fifo_valid = pair_valid[0];
  assign full       = count == count_t'(DEPTH);
  assign push       = in_valid && !full;
  assign pop        = fifo_valid && skid_ready;
  assign write_data = PADDED_W'(in_data);

  // CREDITS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved <= '0;
    end else if (clear) begin
      reserved <= '0;
    end else if (reserve != pop) begin
      reserved <= reserve ? reserved + 1'b1 : reserved - 1'b1;
    end
  end

  assign room = reserved < count_t'(DEPTH);
  assign idle = (reserved == '0) && !out_valid;

  // STORAGE, ONE FIFO PER CODEWORD PAIR
  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair
    pair_word_t write_word;
    pair_word_t read_word;

    da_ecc_pair_enc #(
        .DATA_W(DATA_W)
    ) u_enc (
        .data_a(write_data[2*pair*DATA_W+:DATA_W]),
        .data_b(write_data[(2*pair+1)*DATA_W+:DATA_W]),
        .word  (write_word)
    );

    da_fifo #(
        .WIDTH(PAIR_W),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (clear),
        .in_valid (push),
        .in_ready (pair_ready[pair]),
        .in_data  (write_word),
        .out_valid(pair_valid[pair]),
        .out_ready(skid_ready),
        .out_data (read_word),
        .count    (pair_count[pair])
    );

    da_ecc_pair_dec #(
        .DATA_W(DATA_W)
    ) u_dec (
        .word    (read_word),
        .data_a  (read_data[2*pair*DATA_W+:DATA_W]),
        .data_b  (read_data[(2*pair+1)*DATA_W+:DATA_W]),
        .status_a(read_status[2*pair]),
        .status_b(read_status[2*pair+1])
    );
  end

  // SKID
  // The decode sits between the read mux and the skid registers, so the
  // corrected word is registered before it leaves the unit.
  da_skid #(
      .WIDTH(WIDTH)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (fifo_valid),
      .in_ready (skid_ready),
      .in_data  (read_data[WIDTH-1:0]),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  // EVENTS
  logic read_corrected;
  logic read_uncorrectable;

  always_comb begin
    read_corrected     = 1'b0;
    read_uncorrectable = 1'b0;
    for (int unsigned code = 0; code < CODES; code++) begin
      read_corrected |= read_status[code].corrected;
      read_uncorrectable |= read_status[code].uncorrectable;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected     <= 1'b0;
      uncorrectable <= 1'b0;
    end else begin
      corrected     <= pop && !clear && read_corrected;
      uncorrectable <= pop && !clear && read_uncorrectable;
    end
  end

endmodule
