// Prints the package's channel of every site for every PATTERN word and CFA order.
module tb_pkg_channel;

  import da_pkg::*;

  initial begin
    cfg_words_t words;
    frame_cfg_t frame;
    colour_e channel;

    for (int unsigned pattern = 0; pattern < 4; pattern++) begin
      for (int unsigned phase = 0; phase < 16; phase++) begin
        for (int unsigned cfa = 0; cfa < 4; cfa++) begin
          words = '0;
          words[CW_PATTERN] = 32'(pattern) | (32'(phase) << 8);
          words[CW_STAGGER] = 32'(cfa) << 16;
          frame = cfg_from_words(words).frame;
          for (int unsigned row = 0; row < 4; row++) begin
            for (int unsigned col = 0; col < 4; col++) begin
              channel = site_channel(frame, 2'(row), 2'(col));
              $display("%0d %0d %0d %0d %0d %0d", pattern, phase, cfa, row, col, channel);
            end
          end
        end
      end
    end
    $finish;
  end

endmodule
