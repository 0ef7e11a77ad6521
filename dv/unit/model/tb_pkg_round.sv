// Prints the package rounding of every value in a vector file.
module tb_pkg_round;
  import da_pkg::*;

  initial begin
    string path;
    int fd;
    longint unsigned raw;
    wide_t value;
    hdr_t sample;

    if (!$value$plusargs("vectors=%s", path)) path = "vectors.txt";
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(
        fd, "%d\n", raw
    ) == 1) begin
      value  = wide_t'(raw);
      sample = wide_round(value, wide_lead(value), CLS_VALID);
      $display("%0d %0d %0d %0d", raw, sample.cls, sample.exponent, sample.mantissa);
    end
    $fclose(fd);
    $finish;
  end
endmodule
