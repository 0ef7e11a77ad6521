// Reference arithmetic of the temporal denoiser and of the words it reads and writes.
package tb_tnr_ref;

  // SAMPLE VALUES
  // Sample codes {e, m} in ascending order of W, built from the rule of "HDR sample".
  longint unsigned code_wide[32768];

  function automatic void build_codes();
    longint unsigned base[81];
    longint unsigned step[80];
    base[0] = 64'd16384;
    for (int s = 0; s < 80; s++) begin
      step[s]   = (base[s] * 64'd1944) >> 20;
      base[s+1] = base[s] + 64'd24 * step[s];
    end
    for (int code = 0; code < 32768; code++) begin
      int e;
      int m;
      e = code >> 11;
      m = code & 2047;
      if (e != 0) code_wide[code] = longint'(2048 + m) << (e + 7);
      else if (m < 128) code_wide[code] = 64'd128 * longint'(m);
      else code_wide[code] = base[(m-128)/24] + longint'((m - 128) % 24) * step[(m-128)/24];
    end
  endfunction

  function automatic longint unsigned wide_of(logic [16:0] sample);
    return code_wide[sample[14:0]];
  endfunction

  function automatic longint unsigned lin_of(logic [16:0] sample);
    return (wide_of(sample) + 128) >> 8;
  endfunction

  // Nearest sample, the larger of two equally near ones, clamped to the largest.
  function automatic logic [14:0] nearest_code(longint unsigned value);
    int low;
    int high;
    if (value >= code_wide[32767]) return 15'h7fff;
    low  = 0;
    high = 32767;
    while (high - low > 1) begin
      int middle;
      middle = (low + high) / 2;
      if (code_wide[middle] <= value) low = middle;
      else high = middle;
    end
    if (value - code_wide[low] >= code_wide[high] - value) return 15'(high);
    return 15'(low);
  endfunction

  // SEC-DED, checks at powers of two, overall parity in bit 0
  function automatic int unsigned hamming_checks(int unsigned k);
    int unsigned r;
    r = 0;
    while ((1 << r) < k + r + 1) r++;
    return r;
  endfunction

  function automatic logic [63:0] secded_encode(logic [63:0] data, int unsigned k);
    logic [63:0] code;
    int unsigned n;
    int unsigned next;
    n = k + hamming_checks(k) + 1;
    code = '0;
    next = 0;
    for (int unsigned position = 1; position < n; position++) begin
      if ((position & (position - 1)) != 0) begin
        code[position] = data[next];
        next++;
      end
    end
    for (int unsigned position = 1; position < n; position++) begin
      if ((position & (position - 1)) == 0) begin
        logic parity;
        parity = 1'b0;
        for (int unsigned other = 1; other < n; other++) begin
          if ((other & (other - 1)) != 0 && (other & position) != 0) parity ^= code[other];
        end
        code[position] = parity;
      end
    end
    code[0] = 1'b0;
    for (int unsigned position = 1; position < n; position++) code[0] ^= code[position];
    return code;
  endfunction

  // Returns the data bits; corrected and failed report the decode.
  function automatic logic [63:0] secded_decode(logic [63:0] code, int unsigned k,
                                                output bit corrected, output bit failed);
    int unsigned n;
    int unsigned syndrome;
    bit parity;
    logic [63:0] data;
    int unsigned next;
    n = k + hamming_checks(k) + 1;
    syndrome = 0;
    parity = 0;
    for (int unsigned position = 0; position < n; position++) begin
      if (code[position]) begin
        syndrome ^= position;
        parity ^= 1;
      end
    end
    corrected = 0;
    failed = 0;
    if (parity && syndrome < n) begin
      corrected = 1;
      code[syndrome] = !code[syndrome];
    end else if (parity || syndrome != 0) begin
      failed = 1;
    end
    data = '0;
    next = 0;
    for (int unsigned position = 1; position < n; position++) begin
      if ((position & (position - 1)) != 0) begin
        data[next] = code[position];
        next++;
      end
    end
    return data;
  endfunction

  // REFERENCE WORD
  // Data bits of each check row of the mantissa-and-history code, m[0] to m[10] as 0 to 10 and
  // h[0] to h[2] as 11 to 13. Rows E and O are the mantissa parity bits 23 and 22 of the
  // protected word, rows 0 to 4 the check bits in word bits 27 to 31.
  localparam int unsigned CODE_ROWS = 7;
  localparam logic [13:0] ROW_DATA[CODE_ROWS] = '{
      14'b00_0101_0101_0101,  // E
      14'b00_0010_1010_1010,  // O
      14'b01_1100_0001_0011,  // 0
      14'b10_0010_0110_1001,  // 1
      14'b11_0110_1100_0100,  // 2
      14'b10_1001_0000_1110,  // 3
      14'b01_1001_1011_0000  // 4
  };
  localparam int unsigned ROW_BIT[CODE_ROWS] = '{23, 22, 27, 28, 29, 30, 31};

  function automatic logic [13:0] code_data(logic [31:0] word);
    logic [13:0] data;
    for (int i = 0; i < 6; i++) data[2*i] = word[1+4*i];
    for (int i = 0; i < 5; i++) data[2*i+1] = word[3+4*i];
    data[13:11] = word[26:24];
    return data;
  endfunction

  function automatic logic [31:0] ref_encode(logic [16:0] sample, logic [2:0] history);
    logic [31:0] word;
    logic [63:0] head;
    logic [13:0] data;
    word = '0;
    head = secded_encode(64'(sample[16:11]), 6);
    for (int i = 0; i < 11; i++) word[2*i] = head[i];
    for (int i = 0; i < 6; i++) word[1+4*i] = sample[2*i];
    for (int i = 0; i < 5; i++) word[3+4*i] = sample[2*i+1];
    word[26:24] = history;
    data = code_data(word);
    for (int row = 0; row < CODE_ROWS; row++) word[ROW_BIT[row]] = ^(data & ROW_DATA[row]);
    return word;
  endfunction

  typedef struct {
    logic [16:0] sample;
    logic [2:0]          history;
    bit                  corrected;  // head, mantissa or history repaired
    bit                  broken;     // head uncorrectable
    bit                  flagged;    // mantissa and history uncorrectable
  } ref_read_t;

  function automatic ref_read_t ref_decode(logic [31:0] word);
    ref_read_t read;
    logic [63:0] head_code;
    logic [63:0] head;
    logic [13:0] data;
    logic [CODE_ROWS-1:0] syndrome;
    int unsigned flipped;
    int unsigned column_hits;
    bit head_corrected;
    bit head_failed;
    head_code = '0;
    for (int i = 0; i < 11; i++) head_code[i] = word[2*i];
    head = secded_decode(head_code, 6, head_corrected, head_failed);
    data = code_data(word);
    for (int row = 0; row < CODE_ROWS; row++) begin
      syndrome[row] = word[ROW_BIT[row]] ^ (^(data & ROW_DATA[row]));
    end
    column_hits = 0;
    for (int index = 0; index < 14; index++) begin
      logic [CODE_ROWS-1:0] column;
      for (int row = 0; row < CODE_ROWS; row++) column[row] = ROW_DATA[row][index];
      if (syndrome == column) begin
        data[index] = !data[index];
        column_hits++;
      end
    end
    flipped = $countones(syndrome);
    read.sample = {head[5:0], data[10:0]};
    read.history = data[13:11];
    read.broken = head_failed;
    read.flagged = flipped != 0 && flipped != 1 && column_hits == 0;
    read.corrected = head_corrected || (flipped != 0 && !read.flagged);
    return read;
  endfunction

  // SETTINGS OF ONE CONTEXT
  typedef struct {
    bit              enable;
    int unsigned     hist_max;
    longint unsigned still;
    longint unsigned slope;
    longint unsigned noise[32];
  } tnr_settings_t;

  localparam longint unsigned RECIP[10] = '{
      0,
      65536,
      32768,
      21845,
      16384,
      13107,
      10923,
      9362,
      8192,
      7282
  };

  typedef struct {
    logic [16:0] out;
    logic [2:0]  history;
    int unsigned weight;
    bit          counted_corrected;
    bit          counted_flagged;
  } pixel_result_t;

  function automatic int mirror(int position, int size);
    if (position < 0) return 1;
    if (position >= size) return size - 2;
    return position;
  endfunction

  // One output pixel. cur and words are whole frames, usable per pixel of the reference frame.
  function automatic pixel_result_t filter_pixel(
      ref logic [16:0] cur[], ref logic [31:0] words[], ref bit usable[], input int width,
      input int height, input int x, input int y, input tnr_settings_t cfg);
    pixel_result_t result;
    longint unsigned sad;
    longint unsigned count;
    longint unsigned mean;
    longint unsigned motion;
    longint unsigned centre_lin;
    longint unsigned ramp;
    longint unsigned cap;
    longint unsigned value;
    int lead;
    int history;
    bit allowed;
    bit centre_good;
    logic [16:0] centre;
    ref_read_t centre_read;

    sad   = 0;
    count = 0;
    for (int dy = -1; dy <= 1; dy++) begin
      for (int dx = -1; dx <= 1; dx++) begin
        int index;
        ref_read_t read;
        bit good;
        index = mirror(y + dy, height) * width + mirror(x + dx, width);
        read  = ref_decode(words[index]);
        good  = usable[index] && !read.broken && !read.flagged && read.sample[16:15] != 2'd3;
        if (dx == 0 && dy == 0) begin
          centre_good = good;
          centre_read = read;
        end
        if (good && cur[index][16:15] != 2'd3) begin
          longint unsigned a;
          longint unsigned b;
          a = lin_of(cur[index]);
          b = lin_of(read.sample);
          sad += (a > b) ? a - b : b - a;
          count++;
        end
      end
    end
    if (sad > 64'hff_ffff) sad = 64'hff_ffff;
    mean = (sad * RECIP[count]) >> 20;
    if (mean > 65535) mean = 65535;

    centre = cur[y*width+x];
    centre_lin = lin_of(centre);
    lead = 0;
    for (int bit_index = 0; bit_index < 26; bit_index++) begin
      if (centre_lin[bit_index]) lead = bit_index;
    end
    motion = (mean * cfg.noise[lead]) >> 12;
    if (motion > 65535) motion = 65535;

    allowed = cfg.enable && centre_good && centre_read.sample[16:15] != 2'd1
              && (centre[16:15] == 2'd0 || centre[16:15] == 2'd2);
    history = (centre_read.history < cfg.hist_max) ? centre_read.history : cfg.hist_max;

    if (motion <= cfg.still) begin
      ramp = 256;
    end else begin
      longint unsigned drop;
      drop = ((motion - cfg.still) * cfg.slope) >> 8;
      ramp = 256 - ((drop < 256) ? drop : 256);
    end
    cap = (256 * history) / (history + 1);
    result.weight = allowed ? int'((ramp < cap) ? ramp : cap) : 0;
    if (allowed && motion <= cfg.still) begin
      result.history = 3'((history + 1 < cfg.hist_max) ? history + 1 : cfg.hist_max);
    end else begin
      result.history = 3'((cfg.hist_max < 1) ? cfg.hist_max : 1);
    end

    if (result.weight == 0) begin
      result.out = centre;
    end else begin
      value = (wide_of(centre) * (256 - result.weight) +
               wide_of(centre_read.sample) * result.weight + 128) >> 8;
      result.out = {centre[16:15], nearest_code(value)};
    end

    result.counted_flagged = usable[y*width+x] && (centre_read.broken || centre_read.flagged);
    result.counted_corrected = usable[y*width+x] && !centre_read.broken && !centre_read.flagged
                               && centre_read.corrected;
    return result;
  endfunction

endpackage
