// Reference of the statistics chapter's arithmetic, written apart from the unit.
package tb_stats_ref_pkg;

  typedef longint unsigned u64_t;

  localparam int BINS = 256;
  localparam int ZONE_GRID = 16;
  localparam int WORDS_PER_ZONE = 8;

  // Scenes
  typedef enum int {
    SCENE_RANDOM,      // each channel log-uniform
    SCENE_LINES,       // one colour per row, so one bin per row
    SCENE_AWB_EDGE,    // channels around the AWB level
    SCENE_LARGEST,     // channels just below the AWB level of 65535
    SCENE_DARK_ZONES,  // some zones black
    SCENE_FLAT,        // one colour for the frame
    SCENE_DIM          // low light, gains above the upper limit
  } scene_e;

  function automatic int unsigned leading_one(u64_t value);
    int unsigned position;
    position = 0;
    for (int unsigned i = 0; i < 64; i++) if (value[i]) position = i;
    return position;
  endfunction

  function automatic int unsigned reciprocal(int unsigned fraction);
    real exact;
    exact = 4194304.0 / real'(128 + fraction) + 0.5;
    return int'($floor(exact));
  endfunction

  class stats_frame;
    int id;
    bit ctx;
    bit camera;
    int width;
    int height;
    int width_code;
    int height_code;
    int awb_level;
    int target;
    int gain_min;
    int gain_max;
    scene_e scene;

    int unsigned red[];
    int unsigned green[];
    int unsigned blue[];

    int unsigned hist[BINS];
    int unsigned zone_value[ZONE_GRID*ZONE_GRID][WORDS_PER_ZONE];
    int gain_zone[$];
    int gain_value[$];
    int zones_x;
    int zones_y;

    function new(int id);
      this.id = id;
    endfunction

    function automatic int unsigned random_channel();
      int unsigned exponent;
      exponent = $urandom_range(26, 0);
      if (exponent == 0) return 0;
      return $urandom() & ((32'd1 << exponent) - 1);
    endfunction

    function automatic int unsigned near_level(int level);
      int integer_part;
      integer_part = level + $urandom_range(3, 0) - 2;
      if (integer_part < 0) integer_part = 0;
      return (int'(integer_part) << 6) | $urandom_range(63, 0);
    endfunction

    function automatic void fill();
      int size;
      int unsigned line_colour[3];
      bit dark[ZONE_GRID*ZONE_GRID];
      size  = width * height;
      red   = new[size];
      green = new[size];
      blue  = new[size];
      foreach (dark[z]) dark[z] = $urandom_range(2, 0) == 0;
      line_colour = '{random_channel(), random_channel(), random_channel()};
      for (int y = 0; y < height; y++) begin
        if (scene == SCENE_LINES) begin
          line_colour = '{random_channel(), random_channel(), random_channel()};
        end
        for (int x = 0; x < width; x++) begin
          int index;
          index = y * width + x;
          case (scene)
            SCENE_LINES, SCENE_FLAT: begin
              red[index]   = line_colour[0];
              green[index] = line_colour[1];
              blue[index]  = line_colour[2];
            end
            SCENE_AWB_EDGE: begin
              red[index]   = near_level(awb_level);
              green[index] = near_level(awb_level);
              blue[index]  = near_level(awb_level);
            end
            SCENE_LARGEST: begin
              red[index]   = (65534 << 6) | $urandom_range(63, 0);
              green[index] = (65534 << 6) | $urandom_range(63, 0);
              blue[index]  = (65534 << 6) | $urandom_range(63, 0);
            end
            SCENE_DARK_ZONES: begin
              int zone;
              zone = 16 * min_int(y >> (5 + height_code), 15) + min_int(x >> (5 + width_code), 15);
              red[index] = dark[zone] ? 0 : random_channel();
              green[index] = dark[zone] ? 0 : random_channel();
              blue[index] = dark[zone] ? 0 : random_channel();
            end
            SCENE_DIM: begin
              red[index]   = random_channel() & 'h3fff;
              green[index] = random_channel() & 'h3fff;
              blue[index]  = random_channel() & 'h3fff;
            end
            default: begin
              red[index]   = random_channel();
              green[index] = random_channel();
              blue[index]  = random_channel();
            end
          endcase
        end
      end
    endfunction

    static function int min_int(int a, int b);
      return (a < b) ? a : b;
    endfunction

    function automatic int unsigned bin_of(int unsigned luma);
      int unsigned lead;
      if (luma < 32) return luma >> 1;
      lead = leading_one(luma);
      return 16 * (lead - 4) + ((luma >> (lead - 4)) & 15);
    endfunction

    function automatic int unsigned zone_gain(u64_t ysum, u64_t pixels);
      int unsigned lead;
      int unsigned fraction;
      u64_t q;
      u64_t raw;
      u64_t limited;
      if (ysum == 0) return gain_max;
      lead = leading_one(ysum);
      fraction = ((ysum << 7) >> lead) & 127;
      q = u64_t'(target) * ((pixels > 65535) ? 65535 : pixels);
      raw = (q * reciprocal(fraction) + (u64_t'(1) << (lead + 6))) >> (lead + 7);
      limited = (raw > u64_t'(gain_min)) ? raw : u64_t'(gain_min);
      limited = (limited < u64_t'(gain_max)) ? limited : u64_t'(gain_max);
      return int'(limited);
    endfunction

    function automatic void compute();
      u64_t sums[ZONE_GRID*ZONE_GRID][6];
      int zone_width;
      int zone_height;
      zone_width = 32 << width_code;
      zone_height = 32 << height_code;
      zones_x = min_int((width + zone_width - 1) / zone_width, 16);
      zones_y = min_int((height + zone_height - 1) / zone_height, 16);
      foreach (hist[i]) hist[i] = 0;
      foreach (sums[z, v]) sums[z][v] = 0;
      for (int y = 0; y < height; y++) begin
        for (int x = 0; x < width; x++) begin
          int   index;
          int   zone;
          u64_t luma;
          u64_t r;
          u64_t g;
          u64_t b;
          index = y * width + x;
          luma  = (u64_t'(red[index]) + 2 * u64_t'(green[index]) + u64_t'(blue[index])) >> 8;
          hist[bin_of(int'(luma))]++;
          r = red[index] >> 6;
          g = green[index] >> 6;
          b = blue[index] >> 6;
          zone = 16 * min_int(y >> (5 + height_code), 15) + min_int(x >> (5 + width_code), 15);
          if (r < awb_level && g < awb_level && b < awb_level) begin
            sums[zone][0] += r;
            sums[zone][1] += g;
            sums[zone][2] += b;
            sums[zone][3] += 1;
          end
          sums[zone][4] += (luma > 65535) ? 65535 : luma;
          sums[zone][5] += 1;
        end
      end
      gain_zone.delete();
      gain_value.delete();
      for (int zone = 0; zone < ZONE_GRID * ZONE_GRID; zone++) begin
        bit in_grid;
        in_grid = (zone % 16) < zones_x && (zone / 16) < zones_y;
        for (int k = 0; k < WORDS_PER_ZONE; k++) zone_value[zone][k] = 0;
        if (in_grid) begin
          zone_value[zone][0] = sums[zone][0][31:0];
          zone_value[zone][1] = sums[zone][1][31:0];
          zone_value[zone][2] = sums[zone][2][31:0];
          zone_value[zone][3] = sums[zone][3] & 'h1ffff;
          zone_value[zone][4] = sums[zone][4][31:0];
          zone_value[zone][5] = sums[zone][5] & 'h1ffff;
          zone_value[zone][6] = zone_gain(sums[zone][4] & 'hffff_ffff, sums[zone][5] & 'h1ffff);
          gain_zone.push_back(zone);
          gain_value.push_back(int'(zone_value[zone][6]));
        end
      end
    endfunction

    // Window word at an index of the statistics windows
    function automatic int unsigned window_word(int index);
      int zone_index;
      if (index < BINS) return hist[index];
      zone_index = index - BINS;
      return zone_value[zone_index/WORDS_PER_ZONE][zone_index%WORDS_PER_ZONE];
    endfunction
  endclass

endpackage
