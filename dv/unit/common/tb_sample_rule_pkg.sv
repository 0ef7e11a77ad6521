// HDR sample values and rounding written out from the sample rule, for testbench references.
package tb_sample_rule_pkg;

  import da_pkg::*;

  localparam int unsigned CODES = 1 << (EXPONENT_W + MANTISSA_W);
  localparam int unsigned LINEAR_CODES = 128;
  localparam int unsigned SEGMENTS = 80;
  localparam int unsigned SEGMENT_CODES = 24;

  longint unsigned code_wide[CODES];
  bit              table_ready = 1'b0;

  function automatic void build_table();
    longint unsigned base;
    longint unsigned step;
    base = 64'd1 << 14;
    for (int unsigned code = 0; code < LINEAR_CODES; code++) begin
      code_wide[code] = 64'(code) * 128;
    end
    for (int unsigned segment = 0; segment < SEGMENTS; segment++) begin
      step = (base * 1944) >> 20;
      for (int unsigned offset = 0; offset < SEGMENT_CODES; offset++) begin
        code_wide[LINEAR_CODES+segment*SEGMENT_CODES+offset] = base + 64'(offset) * step;
      end
      base += SEGMENT_CODES * step;
    end
    for (int unsigned code = 1 << MANTISSA_W; code < CODES; code++) begin
      int unsigned exponent;
      int unsigned mantissa;
      exponent = code >> MANTISSA_W;
      mantissa = code % (1 << MANTISSA_W);
      code_wide[code] = (64'd2048 + 64'(mantissa)) << (exponent + 7);
    end
    table_ready = 1'b1;
  endfunction

  // Exact value W in units of 2^-14.
  function automatic longint unsigned wide_of(input hdr_t sample);
    if (!table_ready) build_table();
    return code_wide[{sample.exponent, sample.mantissa}];
  endfunction

  // Linear value L = (W + 128) >> 8 in units of 2^-6.
  function automatic longint unsigned lin_of(input hdr_t sample);
    return (wide_of(sample) + 128) >> 8;
  endfunction

  // Sample whose W is nearest to the value, the larger of two equally near, clamped at the top.
  function automatic hdr_t nearest(input longint unsigned value, input px_class_e cls);
    int unsigned low;
    int unsigned high;
    int unsigned code;
    hdr_t        sample;
    if (!table_ready) build_table();
    low  = 0;
    high = CODES - 1;
    if (value >= code_wide[high]) begin
      code = high;
    end else begin
      while (high - low > 1) begin
        int unsigned middle;
        middle = (low + high) / 2;
        if (code_wide[middle] <= value) low = middle;
        else high = middle;
      end
      code = (2 * value >= code_wide[low] + code_wide[high]) ? high : low;
    end
    sample.cls = cls;
    {sample.exponent, sample.mantissa} = (EXPONENT_W + MANTISSA_W)'(code);
    return sample;
  endfunction

endpackage
