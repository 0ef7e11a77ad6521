// Random words and flips through the proof wrappers, checked by the bound codec checkers.
module tb_codec_proofs;

  import da_pkg::*;

  localparam int unsigned CYCLES = 200_000;
  localparam int unsigned SECDED_CODES = 5;
  localparam int unsigned PAIR_CODES = 3;
  localparam int unsigned SECDED_DATA_W[SECDED_CODES] = '{6, 11, 12, 32, 40};
  localparam int unsigned PAIR_DATA_W[PAIR_CODES] = '{11, 12, 40};

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // SEC-DED CODES ALONE
  logic [63:0] secded_data  [SECDED_CODES];
  logic [63:0] secded_probe [SECDED_CODES];
  logic [ 1:0] secded_flips [SECDED_CODES];
  logic [ 5:0] secded_first [SECDED_CODES];
  logic [ 5:0] secded_second[SECDED_CODES];

  for (genvar code = 0; code < SECDED_CODES; code++) begin : gen_secded
    localparam int unsigned DATA_W = SECDED_DATA_W[code];
    localparam int unsigned CODE_W = secded_width(DATA_W);
    localparam int unsigned INDEX_W = $clog2(CODE_W);

    secded_proof #(
      .DATA_W(DATA_W),
      .CODE_W(CODE_W)
    ) u_proof (
      .clk   (clk),
      .data  (secded_data[code][DATA_W-1:0]),
      .flips (secded_flips[code]),
      .first (secded_first[code][INDEX_W-1:0]),
      .second(secded_second[code][INDEX_W-1:0]),
      .probe (secded_probe[code][CODE_W-1:0])
    );
  end

  // INTERLEAVED PAIRS
  logic [63:0] pair_data_a[PAIR_CODES];
  logic [63:0] pair_data_b[PAIR_CODES];
  logic [ 1:0] pair_flips [PAIR_CODES];
  logic [ 6:0] pair_first [PAIR_CODES];

  for (genvar code = 0; code < PAIR_CODES; code++) begin : gen_pair
    localparam int unsigned DATA_W = PAIR_DATA_W[code];
    localparam int unsigned CODE_W = secded_width(DATA_W);

    ecc_pair_proof #(
      .DATA_W(DATA_W),
      .CODE_W(CODE_W)
    ) u_proof (
      .clk   (clk),
      .data_a(pair_data_a[code][DATA_W-1:0]),
      .data_b(pair_data_b[code][DATA_W-1:0]),
      .flips (pair_flips[code]),
      .first (pair_first[code][$clog2(2*CODE_W)-1:0])
    );
  end

  // PROTECTED WORD
  hdr_t             prot_sample;
  logic       [1:0] prot_flips;
  logic       [4:0] prot_first;
  prot_word_t       prot_probe;

  prot_proof u_prot_proof (
    .clk   (clk),
    .sample(prot_sample),
    .flips (prot_flips),
    .first (prot_first),
    .probe (prot_probe)
  );

  // REFERENCE WORD
  hdr_t                   ref_sample;
  logic      [HIST_W-1:0] ref_history;
  logic      [       1:0] ref_flips;
  logic      [       4:0] ref_first;
  logic      [       4:0] ref_second;
  ref_word_t              ref_probe;

  ref_proof u_ref_proof (
    .clk    (clk),
    .sample (ref_sample),
    .history(ref_history),
    .flips  (ref_flips),
    .first  (ref_first),
    .second (ref_second),
    .probe  (ref_probe)
  );

  // STIMULUS
  // Draws a flip count and a lower bit that keeps every flipped bit inside the word.
  task automatic draw_flips(input int unsigned width, input logic adjacent,
                            output logic [1:0] flips, output logic [6:0] first,
                            output logic [6:0] second);
    flips  = 2'($urandom_range(2));
    first  = 7'($urandom_range(width - 1 - 32'(adjacent && flips == 2'd2)));
    second = first;
    if (!adjacent) begin
      while (second == first) second = 7'($urandom_range(width - 1));
    end
  endtask

  int unsigned flip_counts[3] = '{0, 0, 0};

  initial begin
    logic [6:0] first;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [6:0] second;  // only pair flips reach bit 6 of first
    /* verilator lint_on UNUSEDSIGNAL */

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      for (int unsigned code = 0; code < SECDED_CODES; code++) begin
        secded_data[code]  = {$urandom, $urandom};
        secded_probe[code] = {$urandom, $urandom};
        draw_flips(secded_width(SECDED_DATA_W[code]), 1'b0, secded_flips[code], first, second);
        secded_first[code]  = first[5:0];
        secded_second[code] = second[5:0];
      end

      for (int unsigned code = 0; code < PAIR_CODES; code++) begin
        pair_data_a[code] = {$urandom, $urandom};
        pair_data_b[code] = {$urandom, $urandom};
        draw_flips(2 * secded_width(PAIR_DATA_W[code]), 1'b1, pair_flips[code], first, second);
        pair_first[code] = first;
      end

      prot_sample = hdr_t'($urandom);
      prot_probe  = prot_word_t'($urandom);
      draw_flips(PROT_W, 1'b1, prot_flips, first, second);
      prot_first = first[4:0];
      flip_counts[prot_flips]++;

      ref_sample  = hdr_t'($urandom);
      ref_history = HIST_W'($urandom);
      ref_probe   = ref_word_t'($urandom);
      draw_flips(REF_W, 1'b0, ref_flips, first, second);
      ref_first  = first[4:0];
      ref_second = second[4:0];

      @(negedge clk);
    end

    $display("%0d cycles, protected word with 0, 1, 2 flips: %0d, %0d, %0d", CYCLES,
             flip_counts[0], flip_counts[1], flip_counts[2]);
    $display("PASS");
    $finish;
  end

endmodule
