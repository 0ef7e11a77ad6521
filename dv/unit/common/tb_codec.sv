// Exhaustive flip tests of the SEC-DED codes, the RAM word pair and the protected word.
module tb_codec;

  timeunit 1ns; timeprecision 1ps;

  import da_pkg::*;

  localparam int unsigned PAIR_SAMPLES = 20000;

  // SEC-DED CODES IN USE
  logic [2:0] secded_done;
  int unsigned secded_errors[3];

  secded_exerciser #(
    .DATA_W(4)
  ) u_history (
    .done  (secded_done[0]),
    .errors(secded_errors[0])
  );
  secded_exerciser #(
    .DATA_W(6)
  ) u_head (
    .done  (secded_done[1]),
    .errors(secded_errors[1])
  );
  secded_exerciser #(
    .DATA_W(12)
  ) u_raw (
    .done  (secded_done[2]),
    .errors(secded_errors[2])
  );

  // PROTECTED WORD
  localparam int unsigned WORD_FLIPS = 2 * PROT_W - 1;  // 24 single, 23 adjacent double

  hdr_t         sample;
  prot_word_t   word;
  hdr_t         clean_sample;
  prot_status_t clean_status;
  hdr_t         flipped_sample[WORD_FLIPS];
  prot_status_t flipped_status[WORD_FLIPS];

  function automatic prot_word_t word_flip(input int unsigned pattern);
    prot_word_t mask;
    mask = '0;
    if (pattern < PROT_W) begin
      mask[pattern] = 1'b1;
    end else begin
      mask[pattern-PROT_W]   = 1'b1;
      mask[pattern-PROT_W+1] = 1'b1;
    end
    return mask;
  endfunction

  da_prot_enc u_prot_enc (
    .sample(sample),
    .word  (word)
  );

  da_prot_dec u_prot_dec_clean (
    .word  (word),
    .sample(clean_sample),
    .status(clean_status)
  );

  for (genvar pattern = 0; pattern < WORD_FLIPS; pattern++) begin : gen_word_flip
    da_prot_dec u_prot_dec (
      .word  (word ^ word_flip(pattern)),
      .sample(flipped_sample[pattern]),
      .status(flipped_status[pattern])
    );
  end

  // Reference layout written from the word's bit table.
  function automatic prot_word_t reference_word(input hdr_t value);
    logic [10:0] head;
    logic [5:0] head_data;
    prot_word_t result;
    int unsigned next_data;
    head_data = {value.cls, value.exponent};
    head = '0;
    next_data = 0;
    for (int unsigned position = 1; position < 11; position++) begin
      if ($countones(position) != 1) begin
        head[position] = head_data[next_data];
        next_data++;
      end
    end
    for (int unsigned position = 3; position < 11; position++) begin
      if ($countones(position) != 1) begin
        for (int unsigned check = 1; check < 11; check <<= 1) begin
          if ((position & check) != 0) head[check] ^= head[position];
        end
      end
    end
    head[0] = ^head;
    result  = '0;
    for (int unsigned i = 0; i < 11; i++) result[2*i] = head[i];
    for (int unsigned i = 0; i < 6; i++) result[1+4*i] = value.mantissa[2*i];
    for (int unsigned i = 0; i < 5; i++) result[3+4*i] = value.mantissa[2*i+1];
    result[22] = ^{value.mantissa[1], value.mantissa[3], value.mantissa[5], value.mantissa[7],
                   value.mantissa[9]};
    result[23] = ^{value.mantissa[0], value.mantissa[2], value.mantissa[4], value.mantissa[6],
                   value.mantissa[8], value.mantissa[10]};
    return result;
  endfunction

  // RAM WORD PAIR
  localparam int unsigned PAIR_W = 2 * RAW_CODE_W;
  localparam int unsigned PAIR_FLIPS = 2 * PAIR_W - 1;

  logic        [ RAW_W-1:0] data_a;
  logic        [ RAW_W-1:0] data_b;
  logic        [PAIR_W-1:0] pair_word;
  logic        [ RAW_W-1:0] pair_a       [PAIR_FLIPS + 1];
  logic        [ RAW_W-1:0] pair_b       [PAIR_FLIPS + 1];
  ecc_status_t              pair_status_a[PAIR_FLIPS + 1];
  ecc_status_t              pair_status_b[PAIR_FLIPS + 1];

  function automatic logic [PAIR_W-1:0] pair_flip(input int unsigned pattern);
    logic [PAIR_W-1:0] mask;
    mask = '0;
    if (pattern == 0) begin
      mask = '0;
    end else if (pattern <= PAIR_W) begin
      mask[pattern-1] = 1'b1;
    end else begin
      mask[pattern-PAIR_W-1] = 1'b1;
      mask[pattern-PAIR_W]   = 1'b1;
    end
    return mask;
  endfunction

  da_ecc_pair_enc #(
    .DATA_W(RAW_W)
  ) u_pair_enc (
    .data_a(data_a),
    .data_b(data_b),
    .word  (pair_word)
  );

  for (genvar pattern = 0; pattern <= PAIR_FLIPS; pattern++) begin : gen_pair_flip
    da_ecc_pair_dec #(
      .DATA_W(RAW_W)
    ) u_pair_dec (
      .word    (pair_word ^ pair_flip(pattern)),
      .data_a  (pair_a[pattern]),
      .data_b  (pair_b[pattern]),
      .status_a(pair_status_a[pattern]),
      .status_b(pair_status_b[pattern])
    );
  end

  int unsigned errors = 0;

  task automatic fail(input string message);
    $error("%s", message);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  initial begin
    int unsigned corrected_count;
    int unsigned flagged_count;

    // PROTECTED WORD, EVERY SAMPLE
    corrected_count = 0;
    flagged_count   = 0;
    for (int unsigned value = 0; value < (1 << HDR_W); value++) begin
      sample = hdr_t'(value);
      #1;
      if (word !== reference_word(sample)) begin
        fail($sformatf("sample %h: word %h, expected %h", sample, word, reference_word(sample)));
      end
      if (clean_sample !== sample || clean_status !== '0) begin
        fail($sformatf("sample %h: clean decode %h status %b", sample, clean_sample, clean_status));
      end
      for (int unsigned pattern = 0; pattern < WORD_FLIPS; pattern++) begin
        prot_word_t   mask;
        hdr_t         got;
        prot_status_t status;
        logic         head_hit;
        logic         mantissa_hit;
        mask = word_flip(pattern);
        got = flipped_sample[pattern];
        status = flipped_status[pattern];
        head_hit = (mask & 24'h15_5555) != 0;
        mantissa_hit = (mask & 24'hea_aaaa) != 0;

        // Never a silent change
        if (status == '0 && got !== sample) begin
          fail($sformatf("sample %h flips %h: silent change to %h", sample, mask, got));
        end

        // The head is corrected, the mantissa flagged, nothing else
        if (status.head_fail) begin
          fail($sformatf("sample %h flips %h: head uncorrectable", sample, mask));
        end
        if (status.corrected !== head_hit || status.mantissa_fail !== mantissa_hit) begin
          fail($sformatf("sample %h flips %h: status %b", sample, mask, status));
        end
        if (got.cls !== sample.cls || got.exponent !== sample.exponent) begin
          fail($sformatf("sample %h flips %h: head decoded as %h", sample, mask, got));
        end
        if (!mantissa_hit && got.mantissa !== sample.mantissa) begin
          fail($sformatf("sample %h flips %h: mantissa %h", sample, mask, got.mantissa));
        end
        corrected_count += 32'(status.corrected);
        flagged_count += 32'(status.mantissa_fail);
      end
    end
    $display("protected word: %0d samples, %0d flip patterns each, %0d corrected, %0d flagged",
             1 << HDR_W, WORD_FLIPS, corrected_count, flagged_count);

    // RAM WORD PAIR, RANDOM DATA
    for (int unsigned trial = 0; trial < PAIR_SAMPLES; trial++) begin
      logic [PAIR_W-1:0] expected;
      data_a = RAW_W'($urandom);
      data_b = RAW_W'($urandom);
      #1;
      for (int unsigned i = 0; i < RAW_CODE_W; i++) begin
        expected[2*i]   = u_raw.reference_encode(data_a) [i];
        expected[2*i+1] = u_raw.reference_encode(data_b) [i];
      end
      if (pair_word !== expected) begin
        fail($sformatf("pair %h %h: word %h, expected %h", data_a, data_b, pair_word, expected));
      end
      for (int unsigned pattern = 0; pattern <= PAIR_FLIPS; pattern++) begin
        int unsigned corrections;
        corrections = 32'(pair_status_a[pattern].corrected) + 32'(pair_status_b[pattern].corrected);
        if (pair_a[pattern] !== data_a || pair_b[pattern] !== data_b) begin
          fail($sformatf(
               "pair %h %h flips %h: decoded %h %h",
               data_a,
               data_b,
               pair_flip(
                   pattern
               ),
               pair_a[pattern],
               pair_b[pattern]
               ));
        end
        if (pair_status_a[pattern].uncorrectable || pair_status_b[pattern].uncorrectable
            || corrections != 32'($countones(
                pair_flip(pattern)
            ))) begin
          fail($sformatf(
               "pair %h %h flips %h: status %b %b",
               data_a,
               data_b,
               pair_flip(
                   pattern
               ),
               pair_status_a[pattern],
               pair_status_b[pattern]
               ));
        end
      end
    end
    $display("ram word pair: %0d random pairs, %0d flip patterns each", PAIR_SAMPLES, PAIR_FLIPS);

    wait (&secded_done);
    for (int unsigned code = 0; code < 3; code++) errors += secded_errors[code];
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
