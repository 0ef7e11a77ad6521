// Four-row RAW store of one exposure for the defective-pixel window.
module da_fe_store
  import da_pkg::*;
  import da_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // STEP CONTROL, CYCLE OF THE STEP
    input logic                       step_read_s0,        // even beat, fetch the word
    input logic                       step_write_s0,       // odd beat, store the word
    input logic                       step_valid_s0,
    input logic                       step_odd_s0,
    input logic    [             1:0] step_up_ram_s0,
    input logic    [             1:0] step_centre_ram_s0,
    input logic    [             1:0] step_write_ram_s0,
    input logic    [STORE_ADDR_W-1:0] step_word_s0,
    input raw_px_t [       LANES-1:0] step_even_beat_s0,   // beat 2k, held by the caller
    input raw_px_t [       LANES-1:0] step_odd_beat_s0,    // beat 2k + 1

    // DECODED ROWS, TWO CYCLES LATER
    output raw_t        [LANES-1:0] store_up_s2,
    output raw_t        [LANES-1:0] store_centre_s2,
    output ecc_status_t [LANES-1:0] store_centre_status_s2
);

  localparam int unsigned RAM_W = 2 * POOL_WORD_W;

  typedef logic [POOL_WORD_W-1:0] pool_word_t;

  // Inverting the five check bits gives syndrome 31 with odd parity, an
  // uncorrectable pattern that no single or adjacent double flip repairs.
  localparam logic [RAW_CODE_W-1:0] POISON_CODE = 18'h10116;

  function automatic pool_word_t poison_mask(input logic [LANES-1:0] flags);
    pool_word_t mask;
    for (int unsigned bit_index = 0; bit_index < RAW_CODE_W; bit_index++) begin
      mask[2*bit_index]   = flags[0] && POISON_CODE[bit_index];
      mask[2*bit_index+1] = flags[1] && POISON_CODE[bit_index];
    end
    return mask;
  endfunction

  pool_word_t even_code_s0;
  pool_word_t odd_code_s0;
  logic [RAM_W-1:0] write_word_s0;

  logic [STORE_ROWS-1:0] ram_en;
  logic [STORE_ROWS-1:0][RAM_W-1:0] ram_rdata;

  logic step_valid_s1;
  logic step_odd_s1;
  logic [1:0] step_up_ram_s1;
  logic [1:0] step_centre_ram_s1;
  pool_word_t up_hold;
  pool_word_t centre_hold;
  pool_word_t up_word_s1;
  pool_word_t centre_word_s1;
  pool_word_t up_word_s2;
  pool_word_t centre_word_s2;
  /* verilator lint_off UNUSEDSIGNAL */
  ecc_status_t [LANES-1:0] up_status_s2;  // neighbour rows are used corrected, never counted
  /* verilator lint_on UNUSEDSIGNAL */

  // ENCODE
  da_ecc_pair_enc #(
      .DATA_W(RAW_W)
  ) u_enc_even (
      .data_a(step_even_beat_s0[0].value),
      .data_b(step_even_beat_s0[1].value),
      .word  (even_code_s0)
  );

  da_ecc_pair_enc #(
      .DATA_W(RAW_W)
  ) u_enc_odd (
      .data_a(step_odd_beat_s0[0].value),
      .data_b(step_odd_beat_s0[1].value),
      .word  (odd_code_s0)
  );

  assign write_word_s0 = {
    odd_code_s0 ^ poison_mask({step_odd_beat_s0[1].flag, step_odd_beat_s0[0].flag}),
    even_code_s0 ^ poison_mask({step_even_beat_s0[1].flag, step_even_beat_s0[0].flag})
  };

  // ROW RAMS
  for (genvar row = 0; row < STORE_ROWS; row++) begin : g_row
    localparam logic [1:0] ROW_ID = 2'(row);

    logic row_read;
    logic row_write;

    assign row_read = step_read_s0 && (step_up_ram_s0 == ROW_ID || step_centre_ram_s0 == ROW_ID);
    assign row_write = step_write_s0 && step_write_ram_s0 == ROW_ID;
    assign ram_en[row] = step_valid_s0 && (row_read || row_write);

    da_ram_sp #(
        .WIDTH(RAM_W),
        .DEPTH(STORE_WORDS)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en[row]),
        .we   (row_write),
        .addr (step_word_s0),
        .wdata(write_word_s0),
        .rdata(ram_rdata[row])
    );
  end

  // READ SELECT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_s1 <= 1'b0;
    end else begin
      step_valid_s1 <= step_valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (step_valid_s0) begin
      step_odd_s1 <= step_odd_s0;
      step_up_ram_s1 <= step_up_ram_s0;
      step_centre_ram_s1 <= step_centre_ram_s0;
    end
  end

  // The odd beat of a word is read together with the even one and waits here.
  always_comb begin
    up_word_s1 = ram_rdata[step_up_ram_s1][POOL_WORD_W-1:0];
    centre_word_s1 = ram_rdata[step_centre_ram_s1][POOL_WORD_W-1:0];
    if (step_odd_s1) begin
      up_word_s1 = up_hold;
      centre_word_s1 = centre_hold;
    end
  end

  always_ff @(posedge clk) begin
    if (step_valid_s1 && !step_odd_s1) begin
      up_hold <= ram_rdata[step_up_ram_s1][RAM_W-1:POOL_WORD_W];
      centre_hold <= ram_rdata[step_centre_ram_s1][RAM_W-1:POOL_WORD_W];
    end
    if (step_valid_s1) begin
      up_word_s2 <= up_word_s1;
      centre_word_s2 <= centre_word_s1;
    end
  end

  // DECODE
  da_ecc_pair_dec #(
      .DATA_W(RAW_W)
  ) u_dec_up (
      .word    (up_word_s2),
      .data_a  (store_up_s2[0]),
      .data_b  (store_up_s2[1]),
      .status_a(up_status_s2[0]),
      .status_b(up_status_s2[1])
  );

  da_ecc_pair_dec #(
      .DATA_W(RAW_W)
  ) u_dec_centre (
      .word    (centre_word_s2),
      .data_a  (store_centre_s2[0]),
      .data_b  (store_centre_s2[1]),
      .status_a(store_centre_status_s2[0]),
      .status_b(store_centre_status_s2[1])
  );

endmodule
