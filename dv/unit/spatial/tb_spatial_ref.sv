// Reference arithmetic of the spatial denoiser, demosaic and colour matrix.
package tb_spatial_ref;

  import da_pkg::*;
  import tb_sample_rule_pkg::*;

  localparam longint LEVEL_MAX = 64'd4095 << 14;

  // 4x4 corner cases met by the models
  int unsigned corner_taps = 0;  // denoiser taps mirrored in one coordinate
  int unsigned corner_partners = 0;  // demosaic candidates at a corner that take the partner
  int unsigned stranded_candidates = 0;  // demosaic candidates left out with the partner outside

  // FRAMES
  class hdr_frame;
    int unsigned width;
    int unsigned height;
    stamp_t      stamp;
    hdr_t        px     [];

    function new(int unsigned width, int unsigned height);
      this.width = width;
      this.height = height;
      px = new[width * height];
    endfunction

    function hdr_t at(int x, int y);
      return px[mirror(y, height)*width+mirror(x, width)];
    endfunction
  endclass

  class rgb_frame;
    int unsigned width;
    int unsigned height;
    stamp_t      stamp;
    longint      r      [];
    longint      g      [];
    longint      b      [];
    longint      ir     [];  // IR estimate, 0 in Bayer frames
    bit          ir_sat [];
    ir_lin_t     ir_beat[];  // IR sample of each beat

    function new(int unsigned width, int unsigned height);
      this.width = width;
      this.height = height;
      r = new[width * height];
      g = new[width * height];
      b = new[width * height];
      ir = new[width * height];
      ir_sat = new[width * height];
      ir_beat = new[width * height / 2];
    endfunction
  endclass

  // Settings that a frame was sent with.
  class frame_settings;
    int unsigned width;
    int unsigned height;
    int unsigned cfa;
    stamp_t      stamp;
    bit          sdn_enable;
    pattern_e    pattern = PATTERN_BAYER;
    int unsigned phase = 0;  // PATTERN[11:8]
    int unsigned strength   [16];
    int          coef       [ 3] [3];
    int          offset     [ 3];
    int          coef_ir    [ 3];
  endclass

  // EDGES
  function automatic int mirror(int k, int unsigned n);
    if (k < 0) return -k;
    if (k >= int'(n)) return 2 * int'(n) - 2 - k;
    return k;
  endfunction

  // SAMPLE FORMAT
  // Units after the temporal denoiser compute on L, the rounded u20.6 value of a sample.
  function automatic longint level(hdr_t sample);
    return longint'(lin_of(sample));
  endfunction

  function automatic hdr_t to_sample(longint value, px_class_e cls);
    return nearest(longint'(value), cls);
  endfunction

  function automatic longint magnitude(longint value);
    return (value < 0) ? -value : value;
  endfunction

  // SPATIAL DENOISE
  // Rows of the 4x4 tile, B G R G / G IR G IR / R G B G / G IR G IR, shifted by the phase.
  function automatic byte tile_channel(frame_settings settings, int x, int y);
    string tile[4] = '{"BGRG", "GIGI", "RGBG", "GIGI"};
    int row;
    int col;
    row = (y + int'(settings.phase[3:2])) % 4;
    col = (x + int'(settings.phase[1:0])) % 4;
    return tile[row][col];
  endfunction

  function automatic bit in_frame(hdr_frame in, int x, int y);
    return x >= 0 && x < int'(in.width) && y >= 0 && y < int'(in.height);
  endfunction

  function automatic hdr_frame denoise(hdr_frame in, frame_settings settings);
    hdr_frame out;
    out = new(in.width, in.height);
    out.stamp = in.stamp;
    for (int y = 0; y < int'(in.height); y++) begin
      for (int x = 0; x < int'(in.width); x++) begin
        out.px[y*in.width+x] = denoise_pixel(in, settings, x, y);
      end
    end
    return out;
  endfunction

  function automatic hdr_t denoise_pixel(hdr_frame in, frame_settings settings, int x, int y);
    hdr_t centre;
    longint c;
    longint tap[3][3];
    longint a[4];
    longint b[4];
    longint grad;
    longint best_grad;
    longint pair;
    longint weight;
    longint value;
    bit tile;
    bit diagonal;
    centre = in.at(x, y);
    tile = settings.pattern == PATTERN_RGBIR_4;
    diagonal = tile && tile_channel(settings, x, y) inside {"R", "B"};
    if (!settings.sdn_enable || settings.strength[centre.exponent] == 0
        || centre.cls == CLS_SATURATED || centre.cls == CLS_INVALID) begin
      return centre;
    end
    c = level(centre);
    for (int row = 0; row < 3; row++) begin
      for (int col = 0; col < 3; col++) begin
        hdr_t neighbour;
        int   dx;
        int   dy;
        dx = 2 * col - 2;
        dy = 2 * row - 2;
        // Outside taps of a 4x4 frame take the partner, or near a corner the tap mirrored in
        // the outside coordinate.
        if (tile && !in_frame(in, x + dx, y + dy)) begin
          if (in_frame(in, x - dx, y - dy)) begin
            dx = -dx;
            dy = -dy;
          end else begin
            corner_taps++;
            if (!in_frame(in, x + dx, y)) dx = -dx;
            if (!in_frame(in, x, y + dy)) dy = -dy;
          end
        end
        neighbour = in.at(x + dx, y + dy);
        tap[row][col] = (neighbour.cls == CLS_INVALID) ? c : level(neighbour);
      end
    end
    a[0] = tap[1][0];
    b[0] = tap[1][2];
    a[1] = tap[0][1];
    b[1] = tap[2][1];
    a[2] = tap[0][0];
    b[2] = tap[2][2];
    a[3] = tap[0][2];
    b[3] = tap[2][0];
    best_grad = -1;
    pair = 0;
    for (int dir = diagonal ? 2 : 0; dir < 4; dir++) begin
      grad = magnitude(a[dir] - c) + magnitude(b[dir] - c);
      if (best_grad < 0 || grad < best_grad) begin
        best_grad = grad;
        pair = a[dir] + b[dir];
      end
    end
    weight = longint'(settings.strength[centre.exponent]);
    if (weight > 128) weight = 128;
    value = 256 * c + weight * (pair - 2 * c);
    return to_sample(value, centre.cls);
  endfunction

  // DEMOSAIC
  // Colour letters of the four CFA phases, row by row.
  function automatic byte colour_of(int unsigned cfa, int x, int y);
    string order[4] = '{"RGGB", "GRBG", "GBRG", "BGGR"};
    return order[cfa][2*(y%2)+(x%2)];
  endfunction

  function automatic longint to_level(longint sum);
    longint value;
    value = (sum + 8) >>> 4;
    if (value < 0) return 0;
    if (value > LEVEL_MAX) return LEVEL_MAX;
    return value;
  endfunction

  function automatic rgb_frame demosaic(hdr_frame in, frame_settings settings);
    rgb_frame out;
    out = new(in.width, in.height);
    out.stamp = in.stamp;
    for (int y = 0; y < int'(in.height); y++) begin
      for (int x = 0; x < int'(in.width); x++) begin
        longint c, h1, v1, h2, v2, d1;
        longint f_g, f_row, f_col, f_diag;
        longint red, green, blue;
        byte own;
        byte beside;
        int  index;
        c = level(in.at(x, y));
        h1 = level(in.at(x - 1, y)) + level(in.at(x + 1, y));
        v1 = level(in.at(x, y - 1)) + level(in.at(x, y + 1));
        h2 = level(in.at(x - 2, y)) + level(in.at(x + 2, y));
        v2 = level(in.at(x, y - 2)) + level(in.at(x, y + 2));
        d1 = level(in.at(x - 1, y - 1)) + level(in.at(x + 1, y - 1)) + level(in.at(x - 1, y + 1)) +
            level(in.at(x + 1, y + 1));
        f_g = 8 * c + 4 * (h1 + v1) - 2 * (h2 + v2);
        f_row = 10 * c + 8 * h1 - 2 * h2 - 2 * d1 + v2;
        f_col = 10 * c + 8 * v1 - 2 * v2 - 2 * d1 + h2;
        f_diag = 12 * c + 4 * d1 - 3 * (h2 + v2);
        own = colour_of(settings.cfa, x, y);
        beside = colour_of(settings.cfa, x + 1, y);
        case (own)
          "R": begin
            red   = c;
            green = to_level(f_g);
            blue  = to_level(f_diag);
          end
          "B": begin
            red   = to_level(f_diag);
            green = to_level(f_g);
            blue  = c;
          end
          default: begin
            green = c;
            if (beside == "R") begin
              red  = to_level(f_row);
              blue = to_level(f_col);
            end else begin
              red  = to_level(f_col);
              blue = to_level(f_row);
            end
          end
        endcase
        index = y * int'(in.width) + x;
        out.r[index] = red;
        out.g[index] = green;
        out.b[index] = blue;
        out.ir[index] = 0;
        out.ir_sat[index] = 0;
      end
    end
    foreach (out.ir_beat[beat]) out.ir_beat[beat] = '0;
    return out;
  endfunction

  // RGB-IR DEMOSAIC
  // Channel letters of the 2x2 cell and the 4x4 tile, row by row, before the phase shift.
  function automatic byte rgbir_channel(frame_settings settings, int x, int y);
    string cell_letters = "GRBI";
    string tile_letters = "BGRGGIGIRGBGGIGI";
    int    row;
    int    col;
    byte   letter;
    if (settings.pattern == 1) begin
      row = (y + int'((settings.phase >> 1) & 1)) % 2;
      col = (x + int'(settings.phase & 1)) % 2;
      letter = cell_letters[2*row+col];
      if (settings.phase[2] && letter == "R") letter = "B";
      else if (settings.phase[2] && letter == "B") letter = "R";
      return letter;
    end
    row = (y + int'((settings.phase >> 2) & 3)) % 4;
    col = (x + int'(settings.phase & 3)) % 4;
    return tile_letters[4*row+col];
  endfunction

  // Mean of n taps with the sum S: Q[n] of the specification up to n = 4, and at 2^29 with
  // Q[n] = ceil(2^29 / n) above, which only 4x4 G from the eight sites of ring 5 needs.
  function automatic longint ring_mean(longint sum, int n);
    longint q27[5] = '{0, 64'd1 << 27, 64'd1 << 26, 64'd44739243, 64'd1 << 25};
    if (n <= 4) return (sum * q27[n] + (64'd1 << 26)) >>> 27;
    return (sum * (((64'd1 << 29) + longint'(n) - 1) / longint'(n)) + (64'd1 << 28)) >>> 29;
  endfunction

  function automatic bit outside(hdr_frame in, int x, int y);
    return x < 0 || y < 0 || x >= int'(in.width) || y >= int'(in.height);
  endfunction

  function automatic bit near_corner(hdr_frame in, int x, int y);
    return (x < 2 || x >= int'(in.width) - 2) && (y < 2 || y >= int'(in.height) - 2);
  endfunction

  // Estimate of channel k at (x, y); returns the mean and sets saturated.
  function automatic longint ring_estimate(hdr_frame in, frame_settings settings, int x, int y,
                                           byte k, output bit saturated);
    int rings[5] = '{1, 2, 4, 5, 8};
    saturated = 0;
    foreach (rings[ring]) begin
      int    site_dy[$];
      int    site_dx[$];
      hdr_t  tap    [$];
      int    tap_dy [$];
      int    tap_dx [$];
      bit    left_out;
      bit    symmetric;
      longint sum;
      left_out = 0;
      for (int dy = -2; dy <= 2; dy++) begin
        for (int dx = -2; dx <= 2; dx++) begin
          if (dy * dy + dx * dx == rings[ring] && rgbir_channel(settings, x + dx + 8, y + dy + 8) == k)
          begin
            site_dy.push_back(dy);
            site_dx.push_back(dx);
          end
        end
      end
      if (site_dy.size() == 0) continue;
      symmetric = 1;
      foreach (site_dy[i]) begin
        bit partner;
        hdr_t sample;
        partner = 0;
        foreach (site_dy[j]) partner |= site_dy[j] == -site_dy[i] && site_dx[j] == -site_dx[i];
        symmetric &= partner;
        if (settings.pattern == 2 && outside(in, x + site_dx[i], y + site_dy[i])) begin
          if (!partner || outside(in, x - site_dx[i], y - site_dy[i])) begin
            if (partner) stranded_candidates++;
            left_out = 1;
            continue;
          end
          if (near_corner(in, x, y)) corner_partners++;
          sample = in.at(x - site_dx[i], y - site_dy[i]);
        end else begin
          sample = in.at(x + site_dx[i], y + site_dy[i]);
        end
        if (sample.cls == CLS_INVALID) begin
          left_out = 1;
          continue;
        end
        tap.push_back(sample);
        tap_dy.push_back(site_dy[i]);
        tap_dx.push_back(site_dx[i]);
      end
      if (tap.size() == 0) continue;

      // Two pairs through the centre, none left out: the pair of the smaller difference.
      // The first site in raster order belongs to the pair that wins a tie.
      if (site_dy.size() == 4 && symmetric && !left_out) begin
        int     first;
        int     second;
        longint spread[2];
        int     pick;
        for (int pair = 0; pair < 2; pair++) begin
          first = (pair == 0) ? 0 : 1;
          while (pair == 1 && (tap_dy[first] == -tap_dy[0] && tap_dx[first] == -tap_dx[0])) first++;
          for (second = 0; second < 4; second++) begin
            if (tap_dy[second] == -tap_dy[first] && tap_dx[second] == -tap_dx[first]) break;
          end
          spread[pair] = magnitude(level(tap[first]) - level(tap[second]));
        end
        pick = (spread[1] < spread[0]) ? 1 : 0;
        first = (pick == 0) ? 0 : 1;
        while (pick == 1 && (tap_dy[first] == -tap_dy[0] && tap_dx[first] == -tap_dx[0])) first++;
        for (second = 0; second < 4; second++) begin
          if (tap_dy[second] == -tap_dy[first] && tap_dx[second] == -tap_dx[first]) break;
        end
        saturated = tap[first].cls == CLS_SATURATED || tap[second].cls == CLS_SATURATED;
        return ring_mean(level(tap[first]) + level(tap[second]), 2);
      end

      sum = 0;
      foreach (tap[i]) begin
        sum += level(tap[i]);
        saturated |= tap[i].cls == CLS_SATURATED;
      end
      return ring_mean(sum, tap.size());
    end
    return 0;
  endfunction

  function automatic rgb_frame demosaic_rgbir(hdr_frame in, frame_settings settings);
    rgb_frame out;
    out = new(in.width, in.height);
    out.stamp = in.stamp;
    for (int y = 0; y < int'(in.height); y++) begin
      for (int x = 0; x < int'(in.width); x++) begin
        byte    own;
        hdr_t   centre;
        longint value[4];
        bit     saturated[4];
        string  letters = "RGBI";
        int     index;
        own = rgbir_channel(settings, x, y);
        centre = in.at(x, y);
        foreach (value[k]) begin
          if (letters[k] == own) begin
            value[k] = level(centre);
            saturated[k] = centre.cls == CLS_SATURATED;
          end else begin
            value[k] = ring_estimate(in, settings, x, y, letters[k], saturated[k]);
          end
        end
        index = y * int'(in.width) + x;
        out.r[index] = value[0];
        out.g[index] = value[1];
        out.b[index] = value[2];
        out.ir[index] = value[3];
        out.ir_sat[index] = saturated[3];
        if (own == "I") begin
          out.ir_beat[index/2].valid = 1'b1;
          out.ir_beat[index/2].value = lin_t'(value[3]);
        end
      end
    end
    return out;
  endfunction

  // COLOUR MATRIX
  function automatic rgb_frame colour_matrix(rgb_frame in, frame_settings settings);
    rgb_frame out;
    longint x[3];
    longint y[3];
    out = new(in.width, in.height);
    out.stamp = in.stamp;
    for (int index = 0; index < int'(in.width * in.height); index++) begin
      x[0] = in.r[index];
      x[1] = in.g[index];
      x[2] = in.b[index];
      for (int row = 0; row < 3; row++) begin
        longint total;
        total = longint'(settings.offset[row]) * (64'sd1 << 18);
        for (int col = 0; col < 3; col++) begin
          total += longint'(settings.coef[row][col]) * x[col];
        end
        if (settings.pattern != 0) total += longint'(settings.coef_ir[row]) * in.ir[index];
        y[row] = (total + 2048) >>> 12;
        if (y[row] < 0) y[row] = 0;
        if (y[row] > LEVEL_MAX) y[row] = LEVEL_MAX;
        if (settings.pattern != 0 && in.ir_sat[index] && settings.coef_ir[row] != 0) begin
          y[row] = LEVEL_MAX;
        end
      end
      out.r[index] = y[0];
      out.g[index] = y[1];
      out.b[index] = y[2];
    end
    out.ir_beat = in.ir_beat;
    return out;
  endfunction

endpackage
