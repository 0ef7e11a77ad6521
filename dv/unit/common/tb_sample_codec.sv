// Exhaustive decode and broad rounding checks of the HDR sample codec.
module tb_sample_codec;

  timeunit 1ns; timeprecision 1ps;

  import da_pkg::*;

  localparam int unsigned CODES = 1 << (EXPONENT_W + MANTISSA_W);
  localparam int unsigned SEGMENTS = 80;
  localparam int unsigned SEGMENT_CODES = 24;
  localparam int unsigned RANDOM_VALUES = 200000;
  localparam longint unsigned WIDE_LIMIT = 64'd1 << WIDE_W;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  int unsigned errors = 0;

  function automatic void fail(input string message);
    $error("%s", message);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // VALUES FROM THE RULE
  longint unsigned segment_base[SEGMENTS+1];
  longint unsigned segment_step[SEGMENTS];
  longint unsigned code_value[CODES];

  function automatic longint unsigned rule_value(input int unsigned code);
    int unsigned exponent;
    int unsigned mantissa;
    int unsigned segment;
    int unsigned offset;
    exponent = code >> MANTISSA_W;
    mantissa = code % (1 << MANTISSA_W);
    if (exponent != 0) return (64'd2048 + 64'(mantissa)) << (exponent + 7);
    if (mantissa < 128) return 128 * longint'(mantissa);
    segment = (mantissa - 128) / SEGMENT_CODES;
    offset  = (mantissa - 128) % SEGMENT_CODES;
    return segment_base[segment] + offset * segment_step[segment];
  endfunction

  initial begin
    segment_base[0] = 64'd1 << 14;
    for (int unsigned segment = 0; segment < SEGMENTS; segment++) begin
      segment_step[segment]   = (segment_base[segment] * 1944) >> 20;
      segment_base[segment+1] = segment_base[segment] + SEGMENT_CODES * segment_step[segment];
    end
    for (int unsigned code = 0; code < CODES; code++) code_value[code] = rule_value(code);
  end

  // Nearest code by binary search over the value list, ties to the larger.
  function automatic int unsigned nearest_code(input longint unsigned value);
    int unsigned low;
    int unsigned high;
    low  = 0;
    high = CODES - 1;
    if (value >= code_value[high]) return high;
    while (high - low > 1) begin
      int unsigned middle;
      middle = (low + high) / 2;
      if (code_value[middle] <= value) low = middle;
      else high = middle;
    end
    return (2 * value >= code_value[low] + code_value[high]) ? high : low;
  endfunction

  // DEVICES
  logic      dec_advance;
  hdr_t      dec_sample;
  wide_t     dec_wide;
  lin_t      dec_lin;
  logic      enc_advance;
  wide_t     enc_value;
  px_class_e enc_cls;
  hdr_t      enc_sample;

  da_sample_dec u_dec (
      .clk      (clk),
      .advance  (dec_advance),
      .in_sample(dec_sample),
      .out_wide (dec_wide),
      .out_lin  (dec_lin)
  );

  da_sample_enc u_enc (
      .clk       (clk),
      .advance   (enc_advance),
      .in_value  (enc_value),
      .in_cls    (enc_cls),
      .out_sample(enc_sample)
  );

  // STIMULUS LISTS
  hdr_t            dec_inputs [$];
  longint unsigned enc_inputs [$];
  px_class_e       enc_classes[$];

  task automatic add_value(input longint signed value);
    if (value < 0 || value >= longint'(WIDE_LIMIT)) return;
    enc_inputs.push_back(longint'(value));
    enc_classes.push_back(px_class_e'($urandom_range(3)));
  endtask

  task automatic build_lists();
    hdr_t sample;
    for (int unsigned code = 0; code < CODES; code++) begin
      sample.cls = px_class_e'($urandom_range(3));
      {sample.exponent, sample.mantissa} = (EXPONENT_W + MANTISSA_W)'(code);
      dec_inputs.push_back(sample);
    end

    // codes, midpoints and their neighbours
    for (int unsigned code = 0; code < CODES; code++) begin
      add_value(code_value[code]);
      add_value(code_value[code] + 1);
      if (code + 1 < CODES) begin
        longint unsigned midpoint;
        midpoint = (code_value[code] + code_value[code+1] + 1) / 2;
        add_value(midpoint);
        add_value(midpoint - 1);
      end
    end

    // segment edges and powers of two
    for (int unsigned segment = 0; segment <= SEGMENTS; segment++) begin
      for (longint offset = -3; offset <= 3; offset++)
      add_value(longint'(segment_base[segment]) + offset);
    end
    for (int unsigned power = 0; power < WIDE_W; power++) begin
      for (longint offset = -3; offset <= 3; offset++) add_value((longint'(1) << power) + offset);
    end
    for (longint offset = -600; offset <= 600; offset++) add_value(longint'(64'd1 << 19) + offset);
    for (longint offset = -3; offset <= 3; offset++) add_value(longint'(WIDE_LIMIT) - 1 + offset);

    // random, uniform in the exponent
    for (int unsigned count = 0; count < RANDOM_VALUES; count++) begin
      longint unsigned value;
      int unsigned width;
      width = $urandom_range(WIDE_W);
      value = {$urandom, $urandom};
      value = (width == 0) ? 0 : value % (64'd1 << width);
      add_value(longint'(value));
    end
  endtask

  // DECODER STREAM
  int unsigned dec_checked = 0;

  task automatic run_decoder();
    hdr_t expected[$];
    int unsigned sent;
    sent = 0;
    dec_advance = 1'b0;
    dec_sample = '0;
    while (dec_checked < dec_inputs.size()) begin
      @(negedge clk);
      dec_advance = ($urandom_range(7) != 0);
      if (sent < dec_inputs.size()) dec_sample = dec_inputs[sent];
      else dec_sample = '0;
      @(posedge clk);
      #0.1;
      if (dec_advance) begin
        expected.push_back(dec_sample);
        sent++;
        if (expected.size() > SAMPLE_DEC_LAT) void'(expected.pop_front());
        if (sent >= SAMPLE_DEC_LAT && dec_checked < dec_inputs.size()) begin
          longint unsigned value;
          value = code_value[{expected[0].exponent, expected[0].mantissa}];
          if (dec_wide !== wide_t'(value) || dec_lin !== lin_t'((value + 128) >> 8)) begin
            fail($sformatf(
                 "decode e=%0d m=%0d: wide %0d lin %0d, expected %0d and %0d",
                 expected[0].exponent,
                 expected[0].mantissa,
                 dec_wide,
                 dec_lin,
                 value,
                 (value + 128) >> 8
                 ));
          end
          dec_checked++;
        end
      end
    end
  endtask

  // ENCODER STREAM
  int unsigned enc_checked = 0;

  task automatic run_encoder();
    int unsigned queued[$];
    int unsigned sent;
    hdr_t held;
    sent = 0;
    enc_advance = 1'b0;
    enc_value = '0;
    enc_cls = CLS_VALID;
    while (enc_checked < enc_inputs.size()) begin
      @(negedge clk);
      held = enc_sample;
      enc_advance = ($urandom_range(7) != 0);
      if (sent < enc_inputs.size()) begin
        enc_value = wide_t'(enc_inputs[sent]);
        enc_cls   = enc_classes[sent];
      end
      @(posedge clk);
      #0.1;
      if (!enc_advance) begin
        if (enc_sample !== held) fail("encoder output moved while advance was low");
      end else begin
        queued.push_back(sent);
        sent++;
        if (queued.size() > SAMPLE_ENC_LAT) void'(queued.pop_front());
        if (sent >= SAMPLE_ENC_LAT && enc_checked < enc_inputs.size()) begin
          int unsigned index;
          int unsigned code;
          index = queued[0];
          code  = nearest_code(enc_inputs[index]);
          if ({enc_sample.exponent, enc_sample.mantissa} !== (EXPONENT_W + MANTISSA_W)'(code)
              || enc_sample.cls !== enc_classes[index]) begin
            fail($sformatf(
                 "encode %0d: e=%0d m=%0d, expected e=%0d m=%0d",
                 enc_inputs[index],
                 enc_sample.exponent,
                 enc_sample.mantissa,
                 code >> MANTISSA_W,
                 code % (1 << MANTISSA_W)
                 ));
          end
          enc_checked++;
        end
      end
    end
  endtask

  initial begin
    #0.5;
    build_lists();
    fork
      run_decoder();
      run_encoder();
    join
    $display("decoder: %0d codes, encoder: %0d values", dec_checked, enc_checked);
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
