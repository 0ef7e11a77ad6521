// Four row slots of reference words under a SEC-DED code, one single-port RAM each.
module da_ref_cache
  import da_pkg::*;
  import da_ref_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // FILL FROM THE READ ENGINE
    input logic        write_valid,
    input slot_t       write_slot,
    input slot_addr_t  write_addr,
    input cache_word_t write_data,

    // COLUMN READS, DATA TWO CYCLES LATER
    input  logic                       read_valid,
    input  slot_t       [REF_ROWS-1:0] read_slot,
    input  slot_addr_t                 read_addr,
    output data_t       [REF_ROWS-1:0] read_data,
    output cache_fail_t                read_fail
);

  logic        [   SLOTS-1:0]                     slot_read;
  cache_word_t [   SLOTS-1:0]                     slot_code;
  slot_t       [REF_ROWS-1:0]                     read_slot_q;
  logic                                           ram_valid;
  cache_word_t [REF_ROWS-1:0]                     row_code;
  ref_word_t   [REF_ROWS-1:0][WORDS_PER_BEAT-1:0] word_data;

  /* verilator lint_off UNUSEDSIGNAL */
  ecc_status_t [REF_ROWS-1:0][WORDS_PER_BEAT-1:0] word_status;  // corrections are not counted
  /* verilator lint_on UNUSEDSIGNAL */

  // SLOT ENABLES
  always_comb begin
    slot_read = '0;
    for (int unsigned row = 0; row < REF_ROWS; row++) begin
      if (read_valid) slot_read[read_slot[row]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) read_slot_q <= read_slot;
  end

  // Codewords are split over 32-bit macro columns. Keeping each in one macro
  // takes 256 x 256 macros, which cost more footprint.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_slot
    localparam slot_t SLOT_INDEX = slot_t'(slot);

    logic slot_write;

    assign slot_write = write_valid && (write_slot == SLOT_INDEX);

    da_ram_sp #(
        .WIDTH(CACHE_W),
        .DEPTH(SLOT_DEPTH)
    ) u_ram (
        .clk  (clk),
        .en   (slot_write || slot_read[slot]),
        .we   (slot_write),
        .addr (slot_write ? write_addr : read_addr),
        .wdata(write_data),
        .rdata(slot_code[slot])
    );
  end

  // ROW SELECT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_valid <= 1'b0;
    end else begin
      ram_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_valid) begin
      for (int unsigned row = 0; row < REF_ROWS; row++)
      row_code[row] <= slot_code[read_slot_q[row]];
    end
  end

  // CHECK AND CORRECT
  // A word the cache code cannot correct leaves as FLAGGED_WORD, which also
  // decodes as flagged should its cleared usable bit ever be ignored.
  for (genvar row = 0; row < REF_ROWS; row++) begin : gen_row
    for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : gen_word
      da_secded_dec #(
          .DATA_W(REF_W)
      ) u_dec (
          .code  (row_code[row][word*CACHE_CODE_W+:CACHE_CODE_W]),
          .data  (word_data[row][word]),
          .status(word_status[row][word])
      );

      assign read_fail[row][word] = word_status[row][word].uncorrectable;
      assign read_data[row][word*REF_W+:REF_W] =
          read_fail[row][word] ? FLAGGED_WORD : word_data[row][word];
    end
  end

endmodule
