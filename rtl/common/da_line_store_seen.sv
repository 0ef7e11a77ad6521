// Seen bits of the line store, a corrected and a lost bit per stored pixel, in a protected RAM.
module da_line_store_seen
  import da_pkg::*;
#(
    parameter int unsigned ROWS   = 4,
    parameter int unsigned DEPTH  = 960,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        clear,
    input  logic                                        read_s1,       // even beat
    input  logic                                        write_s1,      // odd beat, takes a record
    input  logic [ADDR_W-1:0]                           word_s1,
    input  logic                                        capture_s2,    // even beat, read data
    input  logic                                        update_s3,     // even beat, new record
    input  logic [ADDR_W-1:0]                           word_s3,
    // [beat][ram][lane][lost, corrected]
    input  logic [       1:0][ROWS-1:0][LANES-1:0][1:0] found_s3,
    input  logic [  ROWS-1:0]                           keep_s3,
    output logic [       1:0][ROWS-1:0][LANES-1:0][1:0] seen_s3,
    output logic                                        records_full,
    output logic                                        word_lost_s3   // read as all clear
);

  localparam int unsigned DATA_W = ROWS * LANES * 2;
  localparam int unsigned CODE_W = 2 * secded_width(DATA_W);
  localparam int unsigned RECORDS = 2;

  typedef logic [1:0][ROWS-1:0][LANES-1:0][1:0] seen_word_t;
  typedef logic [CODE_W-1:0] code_t;
  typedef logic [ADDR_W-1:0] addr_t;

  // RECORDS WAITING FOR A WRITE SLOT
  // A record is made in stage 3 of an even beat and written by a later odd beat, at most two
  // records in flight. The newest record is also forwarded, because the next even beat may read
  // the same word before the record reaches the RAM (rows of two beats).
  logic       [RECORDS-1:0] record_valid;
  addr_t      [RECORDS-1:0] record_word;
  code_t      [RECORDS-1:0] record_code;
  logic                     newest_valid;
  addr_t                    newest_word;
  seen_word_t               newest_seen;
  seen_word_t               record_s3;
  code_t                    record_code_s3;

  logic                     ram_write;

  assign records_full = record_valid[RECORDS-1];
  assign ram_write    = write_s1 && record_valid[0];

  da_ecc_pair_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_a(record_s3[0]),
      .data_b(record_s3[1]),
      .word  (record_code_s3)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid <= '0;
      newest_valid <= 1'b0;
    end else if (clear) begin
      record_valid <= '0;
      newest_valid <= 1'b0;
    end else begin
      logic [RECORDS-1:0] valid;
      valid = record_valid;
      if (ram_write) valid = {1'b0, valid[RECORDS-1:1]};
      if (update_s3) valid = {valid[RECORDS-2:0], 1'b1};
      record_valid <= valid;
      if (update_s3) newest_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_write) begin
      record_word[0] <= record_word[1];
      record_code[0] <= record_code[1];
    end
    if (update_s3) begin
      if (ram_write ? !record_valid[1] : !record_valid[0]) begin
        record_word[0] <= word_s3;
        record_code[0] <= record_code_s3;
      end else begin
        record_word[1] <= word_s3;
        record_code[1] <= record_code_s3;
      end
      newest_word <= word_s3;
      newest_seen <= record_s3;
    end
  end

  // SEEN RAM
  code_t read_code_s2;
  code_t read_code_s3;

  da_ram_sp #(
      .WIDTH(CODE_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .en   (read_s1 || ram_write),
      .we   (ram_write),
      .addr (ram_write ? record_word[0] : word_s1),
      .wdata(record_code[0]),
      .rdata(read_code_s2)
  );

  always_ff @(posedge clk) begin
    if (capture_s2) read_code_s3 <= read_code_s2;
  end

  // STAGE 3, DECODE AND MERGE
  seen_word_t  stored_s3;

  // Corrections of seen bits are counted nowhere.
  /* verilator lint_off UNUSEDSIGNAL */
  ecc_status_t status_a;
  ecc_status_t status_b;
  /* verilator lint_on UNUSEDSIGNAL */

  da_ecc_pair_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .word    (read_code_s3),
      .data_a  (stored_s3[0]),
      .data_b  (stored_s3[1]),
      .status_a(status_a),
      .status_b(status_b)
  );

  // An uncorrectable word reads as all clear, so its pixels may count again.
  logic forward_s3;

  assign forward_s3 = newest_valid && newest_word == word_s3;
  assign word_lost_s3 = update_s3 && !forward_s3
                     && (status_a.uncorrectable || status_b.uncorrectable);

  always_comb begin
    if (forward_s3) begin
      seen_s3 = newest_seen;
    end else if (status_a.uncorrectable || status_b.uncorrectable) begin
      seen_s3 = '0;
    end else begin
      seen_s3 = stored_s3;
    end
    for (int unsigned beat = 0; beat < 2; beat++) begin
      for (int unsigned ram = 0; ram < ROWS; ram++) begin
        record_s3[beat][ram] = keep_s3[ram] ? seen_s3[beat][ram] | found_s3[beat][ram] : '0;
      end
    end
  end

endmodule
