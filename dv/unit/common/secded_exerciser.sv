// Every data word of one SEC-DED code with every single and double flip.
module secded_exerciser #(
  parameter int unsigned DATA_W  = 12,
  parameter int unsigned SAMPLES = 0    // 0 runs every data word
) (
  output logic        done,
  output int unsigned errors
);

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned CODE_W = da_pkg::secded_width(DATA_W);
  localparam int unsigned PAIRS = CODE_W * (CODE_W - 1) / 2;
  localparam int unsigned PATTERNS = CODE_W + PAIRS;

  typedef logic [CODE_W-1:0] code_t;

  // Reference encoder written from the code's definition.
  function automatic code_t reference_encode(input logic [DATA_W-1:0] data);
    code_t       code;
    int unsigned next_data;
    code = '0;
    next_data = 0;
    for (int unsigned position = 1; position < CODE_W; position++) begin
      if ($countones(position) != 1) begin
        code[position] = data[next_data];
        next_data++;
      end
    end
    for (int unsigned position = 1; position < CODE_W; position++) begin
      if ($countones(position) != 1) begin
        for (int unsigned check = 1; check < CODE_W; check <<= 1) begin
          if ((position & check) != 0) code[check] ^= code[position];
        end
      end
    end
    code[0] = ^code;
    return code;
  endfunction

  function automatic code_t flip_mask(input int unsigned pattern);
    code_t       mask;
    int unsigned index;
    mask = '0;
    if (pattern < CODE_W) begin
      mask[pattern] = 1'b1;
    end else begin
      index = CODE_W;
      for (int unsigned low = 0; low < CODE_W; low++) begin
        for (int unsigned high = low + 1; high < CODE_W; high++) begin
          if (index == pattern) begin
            mask[low]  = 1'b1;
            mask[high] = 1'b1;
          end
          index++;
        end
      end
    end
    return mask;
  endfunction

  logic                [DATA_W-1:0] data;
  code_t                            code;
  logic                [DATA_W-1:0] clean_data;
  da_pkg::ecc_status_t              clean_status;
  logic                [DATA_W-1:0] flipped_data  [PATTERNS];
  da_pkg::ecc_status_t              flipped_status[PATTERNS];

  da_secded_enc #(
    .DATA_W(DATA_W)
  ) u_enc (
    .data(data),
    .code(code)
  );

  da_secded_dec #(
    .DATA_W(DATA_W)
  ) u_dec_clean (
    .code  (code),
    .data  (clean_data),
    .status(clean_status)
  );

  for (genvar pattern = 0; pattern < PATTERNS; pattern++) begin : gen_pattern
    da_secded_dec #(
      .DATA_W(DATA_W)
    ) u_dec (
      .code  (code ^ flip_mask(pattern)),
      .data  (flipped_data[pattern]),
      .status(flipped_status[pattern])
    );
  end

  function automatic logic [DATA_W-1:0] data_as_read(input code_t word);
    logic        [DATA_W-1:0] bits;
    int unsigned              next_data;
    next_data = 0;
    for (int unsigned position = 1; position < CODE_W; position++) begin
      if ($countones(position) != 1) begin
        bits[next_data] = word[position];
        next_data++;
      end
    end
    return bits;
  endfunction

  initial begin
    int unsigned words;
    done   = 1'b0;
    errors = 0;
    words  = (SAMPLES == 0) ? (1 << DATA_W) : SAMPLES;

    for (int unsigned sample = 0; sample < words; sample ++) begin
      data = (SAMPLES == 0) ? DATA_W'(sample) : DATA_W'($urandom);
      #1;

      if (code !== reference_encode(data)) begin
        $error("(%0d) data %h: code %h, expected %h", CODE_W, data, code, reference_encode(data));
        errors++;
      end
      if (clean_data !== data || clean_status !== '0) begin
        $error("(%0d) data %h: clean decode %h status %b", CODE_W, data, clean_data, clean_status);
        errors++;
      end

      // Single flips are corrected, and double flips are flagged with the data as read.
      for (int unsigned pattern = 0; pattern < PATTERNS; pattern++) begin
        if (pattern < CODE_W) begin
          if (flipped_data[pattern] !== data || flipped_status[pattern] !== 2'b10) begin
            $error("(%0d) data %h bit %0d: decode %h status %b", CODE_W, data, pattern,
                   flipped_data[pattern], flipped_status[pattern]);
            errors++;
          end
        end else if (flipped_status[pattern] !== 2'b01 || flipped_data[pattern] !== data_as_read(
                code ^ flip_mask(pattern)
            )) begin
          $error("(%0d) data %h flips %h: decode %h status %b", CODE_W, data, flip_mask(pattern),
                 flipped_data[pattern], flipped_status[pattern]);
          errors++;
        end
        if (errors > 20) $fatal(1, "too many errors");
      end
    end
    $display("secded (%0d,%0d): %0d words, %0d flip patterns each", CODE_W, DATA_W, words,
             PATTERNS);
    done = 1'b1;
  end

endmodule
