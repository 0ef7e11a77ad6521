// Prints the sample encoder's rounding of every value in a vector file, and the decoder's values of the result.
module tb_pkg_round;

  import da_pkg::*;

  localparam int unsigned LATENCY = SAMPLE_ENC_LAT + SAMPLE_DEC_LAT;

  logic  clk;
  wide_t value;
  hdr_t  sample;
  wide_t wide;
  lin_t  lin;
  hdr_t  sample_delayed[SAMPLE_DEC_LAT];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  da_sample_enc u_enc (
      .clk       (clk),
      .advance   (1'b1),
      .in_value  (value),
      .in_cls    (CLS_VALID),
      .out_sample(sample)
  );

  da_sample_dec u_dec (
      .clk      (clk),
      .advance  (1'b1),
      .in_sample(sample),
      .out_wide (wide),
      .out_lin  (lin)
  );

  // The decoded values trail the sample by the decoder's depth.
  always_ff @(posedge clk) begin
    sample_delayed[0] <= sample;
    for (int unsigned stage = 1; stage < SAMPLE_DEC_LAT; stage++) begin
      sample_delayed[stage] <= sample_delayed[stage-1];
    end
  end

  initial begin
    string path;
    int fd;
    longint unsigned raw;
    longint unsigned values[$];

    if (!$value$plusargs("vectors=%s", path)) path = "vectors.txt";
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(
        fd, "%d\n", raw
    ) == 1) begin
      values.push_back(raw);
    end
    $fclose(fd);

    for (int unsigned index = 0; index < values.size() + LATENCY; index++) begin
      @(negedge clk);
      value = (index < values.size()) ? wide_t'(values[index]) : '0;
      if (index >= LATENCY) begin
        hdr_t result;
        result = sample_delayed[SAMPLE_DEC_LAT-1];
        $display("%0d %0d %0d %0d %0d %0d", values[index-LATENCY], result.cls, result.exponent,
                 result.mantissa, wide, lin);
      end
    end
    $finish;
  end

endmodule
