// da_line_store against a row-level reference, with flips injected into the RAM macros.
module tb_line_store #(
  parameter int unsigned ROWS = 4
);

  timeunit 1ns; timeprecision 1ps;

  import da_pkg::*;
  import dv_ram_pkg::*;
  import tb_sample_rule_pkg::*;

  localparam int unsigned SIDE_W = 32;
  localparam int unsigned LATENCY = LINE_STORE_LAT;
  localparam int unsigned RAM_WORDS = 960;
  localparam int unsigned PX_PER_WORD = 4;
  localparam int unsigned SEEN_DATA_W = 4 * ROWS;  // corrected and lost bit of each lane and row

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // DEVICE UNDER TEST
  logic                                  clear = 1'b0;
  logic                                  in_valid = 1'b0;
  hdr_t          [ LANES-1:0]            in_px = '0;
  logic          [SIDE_W-1:0]            in_side = '0;
  logic                                  in_sof = 1'b0;
  logic                                  in_eol = 1'b0;
  logic                                  in_store = 1'b0;
  frame_cfg_t                            in_frame = '0;
  logic                                  out_valid;
  tap_t          [    ROWS:0][LANES-1:0] out_tap;
  logic          [    ROWS:0]            out_row_valid;
  logic          [SIDE_W-1:0]            out_side;
  store_events_t                         out_events;

  da_line_store #(
    .ROWS  (ROWS),
    .SIDE_W(SIDE_W)
  ) u_dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .in_valid     (in_valid),
    .in_px        (in_px),
    .in_side      (in_side),
    .in_sof       (in_sof),
    .in_eol       (in_eol),
    .in_store     (in_store),
    .in_frame     (in_frame),
    .out_valid    (out_valid),
    .out_tap      (out_tap),
    .out_row_valid(out_row_valid),
    .out_side     (out_side),
    .out_events   (out_events)
  );

  // REFERENCE CODEC, FROM THE WORD FORMAT
  function automatic prot_word_t ref_encode(input hdr_t value);
    logic [10:0] head;
    logic [5:0] head_data;
    prot_word_t result;
    int unsigned next_data;
    head_data = {value.cls, value.exponent};
    head = '0;
    next_data = 0;
    for (int unsigned position = 3; position < 11; position++) begin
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
    for (int unsigned i = 0; i < 11; i++) result[2*i+1] = value.mantissa[i];
    result[22] = ^(value.mantissa & 11'b010_1010_1010);
    result[23] = ^(value.mantissa & 11'b101_0101_0101);
    return result;
  endfunction

  typedef struct {
    hdr_t sample;
    logic corrected;
    logic good;
  } decoded_t;

  function automatic decoded_t ref_decode(input prot_word_t word);
    decoded_t           result;
    logic        [10:0] head;
    logic        [10:0] mantissa;
    logic        [ 5:0] head_data;
    int unsigned        syndrome;
    logic               parity;
    logic               head_fail;
    logic               mantissa_fail;
    int unsigned        next_data;
    for (int unsigned i = 0; i < 11; i++) head[i] = word[2*i];
    for (int unsigned i = 0; i < 11; i++) mantissa[i] = word[2*i+1];
    syndrome = 0;
    for (int unsigned position = 1; position < 11; position++) begin
      if (head[position]) syndrome ^= position;
    end
    parity = ^head;
    result.corrected = 1'b0;
    head_fail = 1'b0;
    if (parity && syndrome <= 10) begin
      head[syndrome] ^= 1'b1;
      result.corrected = 1'b1;
    end else if (parity || syndrome != 0) begin
      head_fail = 1'b1;
    end
    next_data = 0;
    for (int unsigned position = 3; position < 11; position++) begin
      if ($countones(position) != 1) begin
        head_data[next_data] = head[position];
        next_data++;
      end
    end
    mantissa_fail = (^(mantissa & 11'b010_1010_1010) != word[22])
                 || (^(mantissa & 11'b101_0101_0101) != word[23]);
    result.sample = '{
        cls: px_class_e'(head_data[5:4]),
        exponent: head_data[3:0],
        mantissa: mantissa
    };
    result.good = !head_fail && !mantissa_fail;
    return result;
  endfunction

  // REFERENCE STORE
  class stored_row;
    int unsigned beats;
    prot_word_t  word  [$];  // [beat * LANES + lane]
    prot_word_t  flips [$];
    bit          seen_corrected[$];  // counted as corrected in this frame
    bit          seen_lost     [$];  // counted as concealed or invalid in this frame
  endclass

  typedef struct {
    int unsigned row;
    int unsigned index;
    prot_word_t  mask;
    int unsigned effective_row;
  } pending_flip_t;

  stored_row     frame_rows                                                         [$];
  pending_flip_t pending_flips                                                      [$];
  int unsigned   frame_row;  // row of the frame now being sent, flush rows included
  int unsigned   frame_beats;
  int unsigned   ram_next;  // RAM that the next row is written to
  int unsigned   ram_of_row                                                         [$];
  logic          frame_start = 1'b1;  // first beat of a frame carries in_sof

  typedef struct {
    longint unsigned          cycle;
    tap_t [ROWS:0][LANES-1:0] tap;
    logic [ROWS:0]            row_valid;
    logic [SIDE_W-1:0]        side;
  } expected_t;

  expected_t                    expected_beats         [$];
  longint unsigned              cycle = 0;
  int unsigned                  errors = 0;
  int unsigned                  beats_checked = 0;
  logic            [SIDE_W-1:0] sequence_number = '0;

  // Expected counts
  longint unsigned              expected_corrected = 0;
  longint unsigned              expected_concealed = 0;
  longint unsigned              expected_invalid = 0;
  longint unsigned              seen_corrected = 0;
  longint unsigned              seen_concealed = 0;
  longint unsigned              seen_invalid = 0;
  longint unsigned              total_corrected = 0;
  longint unsigned              total_concealed = 0;
  longint unsigned              total_invalid = 0;

  task automatic fail(input string message);
    $error("%s", message);
    errors++;
    if (errors > 30) $fatal(1, "too many errors");
  endtask

  function automatic decoded_t stored_px(input int unsigned row, input int unsigned beat,
                                         input int unsigned lane);
    stored_row record;
    record = frame_rows[row];
    return ref_decode(record.word[beat*LANES+lane] ^ record.flips[beat*LANES+lane]);
  endfunction

  function automatic tap_t tap_of(input longint unsigned wide, input px_class_e cls);
    return '{cls: cls, wide: wide_t'(wide), lin: lin_t'((wide + 128) >> 8)};
  endfunction

  // A neighbour serves when it is good and was not stored invalid.
  int unsigned invalid_neighbours = 0;  // good neighbours turned away by their class

  function automatic bit serves(input decoded_t neighbour);
    if (neighbour.good && neighbour.sample.cls == CLS_INVALID) invalid_neighbours++;
    return neighbour.good && neighbour.sample.cls != CLS_INVALID;
  endfunction

  // COLOUR FILTER PATTERN
  // R and B sites of a 4x4 RGB-IR frame take their neighbours from x - 4 and x + 4.
  typedef enum int {
    TILE_R,
    TILE_G,
    TILE_IR,
    TILE_B
  } tile_colour_e;

  localparam tile_colour_e TILE[4][4] = '{
      '{TILE_B, TILE_G, TILE_R, TILE_G},
      '{TILE_G, TILE_IR, TILE_G, TILE_IR},
      '{TILE_R, TILE_G, TILE_B, TILE_G},
      '{TILE_G, TILE_IR, TILE_G, TILE_IR}
  };

  pattern_e    frame_pattern = PATTERN_BAYER;
  logic [3:0]  frame_phase = '0;
  int unsigned next_row_phase = 0;  // the store's count of rows since the frame start, mod 4
  int unsigned first_row_phase = 0;  // that count at row 0 of the frame being sent

  function automatic bit far_neighbours(input int unsigned row, input int unsigned beat,
                                        input int unsigned lane);
    tile_colour_e colour;
    if (frame_pattern != PATTERN_RGBIR_4) return 1'b0;
    colour = TILE[(first_row_phase + row + int'(frame_phase[3:2])) % 4]
        [(beat * LANES + lane + int'(frame_phase[1:0])) % 4];
    return colour == TILE_R || colour == TILE_B;
  endfunction

  // Value delivered for stored row `row`, with concealment from x - 2 and x + 2, or x - 4 and
  // x + 4. A pixel counts as corrected at the first read that finds its head corrected, and as
  // concealed or invalid at the first read that finds it lost.
  function automatic tap_t delivered(input int unsigned row, input int unsigned beat,
                                     input int unsigned lane, inout int unsigned corrected,
                                     inout int unsigned concealed, inout int unsigned invalid);
    decoded_t    self;
    decoded_t    left;
    decoded_t    right;
    bit          left_serves;
    bit          right_serves;
    int unsigned beats;
    int unsigned index;
    bit          counted;
    int unsigned step;
    beats = frame_rows[row].beats;
    index = beat * LANES + lane;
    self  = stored_px(row, beat, lane);
    if (self.good) begin
      if (self.corrected && !frame_rows[row].seen_corrected[index]) begin
        frame_rows[row].seen_corrected[index] = 1'b1;
        corrected++;
      end
      return tap_of(wide_of(self.sample), self.sample.cls);
    end
    counted = !frame_rows[row].seen_lost[index];
    frame_rows[row].seen_lost[index] = 1'b1;
    step = far_neighbours(row, beat, lane) ? 2 : 1;
    left = stored_px(row, (beat < step) ? beat + step : beat - step, lane);
    right = stored_px(row, (beat + step >= beats) ? beat - step : beat + step, lane);
    left_serves = serves(left);
    right_serves = serves(right);
    if (left_serves && right_serves) begin
      if (counted) concealed++;
      return tap_of((wide_of(left.sample) + wide_of(right.sample)) / 2, CLS_CONCEALED);
    end else if (left_serves || right_serves) begin
      if (counted) concealed++;
      return tap_of(wide_of(left_serves ? left.sample : right.sample), CLS_CONCEALED);
    end
    if (counted) invalid++;
    return '{cls: CLS_INVALID, wide: '0, lin: '0};
  endfunction

  // DRIVER
  function automatic hdr_t random_sample();
    hdr_t sample;
    sample = hdr_t'($urandom);
    case ($urandom_range(
        0, 7
    ))
      0: sample.exponent = '0;
      1: sample.exponent = '1;
      default: ;
    endcase
    return sample;
  endfunction

  task automatic idle(input int unsigned cycles);
    repeat (cycles) begin
      @(posedge clk);
      #0.5;
      in_valid = 1'b0;
    end
  endtask

  // Sends one beat after `gap` idle cycles and records what must come out.
  task automatic send_beat(input int unsigned beat, input logic sof, input logic store,
                           input int unsigned gap);
    expected_t               expected;
    hdr_t        [LANES-1:0] px;
    int unsigned             corrected;
    int unsigned             concealed;
    int unsigned             invalid;
    logic                    eol;

    idle(gap);
    eol = (beat == frame_beats - 1);
    for (int unsigned lane = 0; lane < LANES; lane++) px[lane] = random_sample();
    foreach (planned_classes[i]) begin
      if (planned_classes[i].row == frame_row && planned_classes[i].beat == beat) begin
        px[planned_classes[i].lane].cls = planned_classes[i].cls;
      end
    end

    // An uncorrectable seen word clears the seen bits of both its beats in every stored row
    if (int'(frame_row) == seen_lost_row && beat == 2 * seen_lost_word) begin
      for (int unsigned distance = 1; distance <= ROWS; distance++) begin
        if (frame_row >= distance && frame_row - distance < frame_rows.size()) begin
          for (int unsigned index = beat * LANES; index < (beat + 2) * LANES; index++) begin
            frame_rows[frame_row-distance].seen_corrected[index] = 1'b0;
            frame_rows[frame_row-distance].seen_lost[index] = 1'b0;
          end
        end
      end
    end

    // Rows above this one
    corrected = 0;
    concealed = 0;
    invalid = 0;
    expected.tap = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      expected.tap[0][lane] = tap_of(wide_of(px[lane]), px[lane].cls);
    end
    expected.row_valid = '0;
    expected.row_valid[0] = 1'b1;
    for (int unsigned distance = 1; distance <= ROWS; distance++) begin
      if (frame_row >= distance && frame_row - distance < frame_rows.size()) begin
        expected.row_valid[distance] = 1'b1;
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          expected.tap[distance][lane] = delivered(frame_row - distance, beat, lane, corrected,
                                                   concealed, invalid);
        end
      end
    end
    expected_corrected += 64'(corrected);
    expected_concealed += 64'(concealed);
    expected_invalid += 64'(invalid);
    expected.side = sequence_number;

    // Store the beat
    if (store) begin
      if (beat == 0) begin
        stored_row record;
        record = new();
        record.beats = frame_beats;
        frame_rows.push_back(record);
      end
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        frame_rows[frame_row].word.push_back(ref_encode(px[lane]));
        frame_rows[frame_row].flips.push_back('0);
        frame_rows[frame_row].seen_corrected.push_back(1'b0);
        frame_rows[frame_row].seen_lost.push_back(1'b0);
      end
    end

    @(posedge clk);
    #0.5;
    in_valid = 1'b1;
    in_px = px;
    in_side = sequence_number;
    in_sof = sof;
    in_eol = eol;
    in_store = store;
    expected.cycle = cycle;
    expected_beats.push_back(expected);
    sequence_number++;
  endtask

  // INJECTION
  int unsigned macro_width;
  int unsigned macro_depth;

  function automatic void find_macro_shape();
    for (int handle = 0; handle < dv_ram_count(); handle++) begin
      string path;
      path = dv_ram_path(handle);
      for (int i = 0; i + 15 <= path.len(); i++) begin
        if (path.substr(i, i + 14) == "u_dut.gen_ram[0") begin
          macro_width = dv_ram_width(handle);
          macro_depth = dv_ram_depth(handle);
          return;
        end
      end
    end
    $fatal(1, "no macro of the line store registered");
  endfunction

  int unsigned seen_macro_width;
  int unsigned seen_macro_depth;
  int unsigned seen_flips = 0;

  function automatic void find_seen_macro_shape();
    for (int handle = 0; handle < dv_ram_count(); handle++) begin
      string path;
      path = dv_ram_path(handle);
      for (int i = 0; i + 16 <= path.len(); i++) begin
        if (path.substr(i, i + 15) == "u_dut.u_seen.u_r") begin
          seen_macro_width = dv_ram_width(handle);
          seen_macro_depth = dv_ram_depth(handle);
          return;
        end
      end
    end
    $fatal(1, "no macro of the seen bits registered");
  endfunction

  // Flips one bit of a seen word. Single and adjacent double flips there change no count.
  task automatic inject_seen(input int unsigned word, input int unsigned bit_index);
    string path;
    path = $sformatf(
        "u_dut.u_seen.u_ram.gen_macros.gen_row[%0d].gen_column[%0d].",
        word / seen_macro_depth,
        bit_index / seen_macro_width
    );
    if (dv_ram_inject(path, int'(word % seen_macro_depth), int'(bit_index % seen_macro_width))
        != 1) begin
      fail($sformatf("injection into %s matched no single macro", path));
    end
    seen_flips++;
  endtask

  // Seen word bit of the corrected (kind 0) or lost (kind 1) bit of a stored pixel. Data bits sit
  // at the codeword positions that are not powers of two, from 3 up.
  function automatic int unsigned seen_bit(input int unsigned row, input int unsigned beat,
                                           input int unsigned lane, input int unsigned kind);
    int unsigned data_bit;
    int unsigned position;
    int unsigned found;
    data_bit = 4 * ram_of_row[row] + 2 * lane + kind;
    found = 0;
    for (position = 3; found <= data_bit; position++) begin
      if ((position & (position - 1)) != 0) found++;
    end
    return 2 * (position - 1) + beat % 2;
  endfunction

  // Flips bit `bit_index` of the protected word of (row, beat, lane) in its RAM.
  task automatic inject(input int unsigned row, input int unsigned beat, input int unsigned lane,
                        input int unsigned bit_index);
    int unsigned   word;
    int unsigned   ram_bit;
    string         path;
    pending_flip_t flip;
    word = beat / 2;
    ram_bit = ((beat % 2) * LANES + lane) * PROT_W + bit_index;
    path = $sformatf(
        "u_dut.gen_ram[%0d].u_ram.gen_macros.gen_row[%0d].gen_column[%0d].",
        ram_of_row[row],
        word / macro_depth,
        ram_bit / macro_width
    );
    if (dv_ram_inject(path, int'(word % macro_depth), int'(ram_bit % macro_width)) != 1) begin
      fail($sformatf("injection into %s matched no single macro", path));
    end

    // Word 0 for the next row was read at the end of the last one, so its flips show a row later.
    flip.row = row;
    flip.index = beat * LANES + lane;
    flip.mask = prot_word_t'(1) << bit_index;
    flip.effective_row = frame_row + ((word == 0) ? 1 : 0);
    pending_flips.push_back(flip);
  endtask

  task automatic apply_pending_flips();
    pending_flip_t waiting[$];
    foreach (pending_flips[i]) begin
      if (pending_flips[i].effective_row <= frame_row) begin
        frame_rows[pending_flips[i].row].flips[pending_flips[i].index] ^= pending_flips[i].mask;
      end else begin
        waiting.push_back(pending_flips[i]);
      end
    end
    pending_flips = waiting;
  endtask

  // Flips in rows that the next row reads but does not overwrite.
  int unsigned directed_case = 0;

  task automatic inject_between_rows();
    int unsigned stored;
    int unsigned lowest;
    stored = frame_rows.size();
    if (stored == 0) return;
    lowest = (frame_row >= ROWS - 1) ? frame_row - (ROWS - 1) : 0;
    if (lowest >= stored) return;

    repeat ($urandom_range(
        0, 3
    )) begin
      int unsigned row;
      int unsigned beat;
      int unsigned lane;
      int unsigned bit_index;
      row = $urandom_range(lowest, stored - 1);
      beat = $urandom_range(0, frame_beats - 1);
      lane = $urandom_range(0, LANES - 1);
      bit_index = $urandom_range(0, PROT_W - 1);
      inject(row, beat, lane, bit_index);
      if ($urandom_range(0, 2) == 0) begin
        // Adjacent double, across protected words when the first bit is the last one of a word
        if (bit_index == PROT_W - 1 && lane + 1 < LANES) inject(row, beat, lane + 1, 0);
        else if (bit_index + 1 < PROT_W) inject(row, beat, lane, bit_index + 1);
      end
    end

    // Seen words, single or adjacent double
    if ($urandom_range(0, 1) == 0) begin
      int unsigned word;
      int unsigned bit_index;
      word = $urandom_range(0, frame_beats / 2 - 1);
      bit_index = $urandom_range(0, 2 * secded_width(SEEN_DATA_W) - 2);
      inject_seen(word, bit_index);
      if ($urandom_range(0, 1) == 0) inject_seen(word, bit_index + 1);
    end

    // Directed cases
    begin
      int unsigned row;
      int unsigned lane;
      int unsigned step;
      row  = $urandom_range(lowest, stored - 1);
      lane = $urandom_range(0, LANES - 1);
      step = far_neighbours(row, 0, lane) ? 2 : 1;
      case (directed_case % 8)
        0: inject(row, 0, lane, 1);  // both neighbours of the first beat bad
        1: inject(row, frame_beats - 1, lane, 1);
        2: begin  // first beat and its only neighbour bad
          inject(row, 0, lane, 3);
          inject(row, step, lane, 5);
        end
        3: begin  // last beat and its only neighbour bad
          inject(row, frame_beats - 1, lane, 23);
          inject(row, frame_beats - 1 - step, lane, 22);
        end
        4: begin  // uncorrectable head
          inject(row, frame_beats / 2, lane, 0);
          inject(row, frame_beats / 2, lane, 4);
        end
        5: begin  // second beat and its neighbour on the right bad
          inject(row, 1, lane, 7);
          inject(row, 1 + step, lane, 9);
        end
        6: begin  // second last beat and its neighbour on the left bad
          inject(row, frame_beats - 2, lane, 11);
          inject(row, frame_beats - 2 - step, lane, 13);
        end
        default: inject(row, frame_beats / 2, lane, 2 * $urandom_range(0, 10));  // head corrected
      endcase
      directed_case++;
    end
  endtask

  // MONITOR
  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    if (rst_n) begin
      seen_corrected += longint'(out_events.corrected);
      seen_concealed += longint'(out_events.concealed);
      seen_invalid += longint'(out_events.invalid);
      if (out_valid) begin
        if (expected_beats.size() == 0) begin
          fail($sformatf("output beat %0d with nothing expected", out_side));
        end else begin
          expected_t expected;
          expected = expected_beats.pop_front();
          if (cycle - expected.cycle != 64'(LATENCY)) begin
            fail($sformatf(
                 "beat %0d came out after %0d cycles", expected.side, cycle - expected.cycle));
          end
          if (out_side !== expected.side) begin
            fail($sformatf("beat %0d: side %0d", expected.side, out_side));
          end
          if (out_row_valid !== expected.row_valid) begin
            fail($sformatf(
                 "beat %0d: row valid %b, expected %b",
                 expected.side,
                 out_row_valid,
                 expected.row_valid
                 ));
          end
          for (int unsigned distance = 0; distance <= ROWS; distance++) begin
            if (out_tap[distance] !== expected.tap[distance]) begin
              fail($sformatf(
                   "beat %0d row -%0d: %h, expected %h",
                   expected.side,
                   distance,
                   out_tap[distance],
                   expected.tap[distance]
                   ));
            end
          end
          beats_checked++;
        end
      end
    end
  end

  task automatic check_events(input string where);
    if (seen_corrected != expected_corrected || seen_concealed != expected_concealed
        || seen_invalid != expected_invalid) begin
      fail($sformatf(
           "%s: events %0d/%0d/%0d, expected %0d/%0d/%0d (corrected/concealed/invalid)",
           where,
           seen_corrected,
           seen_concealed,
           seen_invalid,
           expected_corrected,
           expected_concealed,
           expected_invalid
           ));
    end
    total_corrected += seen_corrected;
    total_concealed += seen_concealed;
    total_invalid += seen_invalid;
    seen_corrected = 0;
    seen_concealed = 0;
    seen_invalid = 0;
    expected_corrected = 0;
    expected_concealed = 0;
    expected_invalid = 0;
  endtask

  // FRAMES
  // Planted flips, each injected once row `after` has been sent
  typedef struct {
    int unsigned after;
    int unsigned row;
    int unsigned beat;
    int unsigned lane;
    int unsigned bit_index;
  } planned_flip_t;

  planned_flip_t planned_flips[$];

  // Seen bits flipped once row `after` has been sent, with the next bit too when `double` is set
  typedef struct {
    int unsigned after;
    int unsigned row;
    int unsigned beat;
    int unsigned lane;
    int unsigned kind;
    bit          double;
  } planned_seen_flip_t;

  planned_seen_flip_t planned_seen_flips[$];

  // Stored classes given to chosen pixels
  typedef struct {
    int unsigned row;
    int unsigned beat;
    int unsigned lane;
    px_class_e   cls;
  } planned_class_t;

  planned_class_t planned_classes[$];
  int            seen_lost_row = -1;  // row whose read of seen word `seen_lost_word` fails
  int unsigned   seen_lost_word;

  task automatic run_frame(input int unsigned beats, input int unsigned rows,
                           input int unsigned flush_rows, input int unsigned abort_row,
                           input int unsigned gap_percent, input logic faults);
    frame_rows.delete();
    pending_flips.delete();
    ram_of_row.delete();
    frame_beats = beats;
    in_frame.width = 12'(beats * LANES);
    in_frame.pattern = frame_pattern;
    in_frame.phase = frame_phase;
    if (frame_start) next_row_phase = 0;
    first_row_phase = next_row_phase;
    for (frame_row = 0; frame_row < rows + flush_rows; frame_row++) begin
      logic store;
      store = frame_row < rows;
      ram_of_row.push_back(ram_next);
      apply_pending_flips();
      for (int unsigned beat = 0; beat < beats; beat++) begin
        int unsigned gap;
        gap = 0;
        if ($urandom_range(1, 100) <= gap_percent) begin
          gap = ($urandom_range(0, 9) == 0) ? $urandom_range(4, 30) : $urandom_range(1, 3);
        end

        // Abort in the middle of a row
        if (frame_row == abort_row && beat == beats / 2) begin
          abort();
          return;
        end
        send_beat(beat, frame_start && frame_row == 0 && beat == 0, store, gap);
      end
      ram_next = (ram_next + 1) % ROWS;
      next_row_phase = (next_row_phase + 1) % 4;

      // Two flips in one codeword of a seen word
      if (int'(frame_row) + 1 == seen_lost_row) begin
        idle(2);
        inject_seen(seen_lost_word, 0);
        inject_seen(seen_lost_word, 4);
      end

      // Planted flips, read by the rows below
      foreach (planned_flips[i]) begin
        if (planned_flips[i].after == frame_row) begin
          idle(2);
          frame_row++;
          inject(planned_flips[i].row, planned_flips[i].beat, planned_flips[i].lane,
                 planned_flips[i].bit_index);
          frame_row--;
        end
      end

      foreach (planned_seen_flips[i]) begin
        if (planned_seen_flips[i].after == frame_row) begin
          int unsigned bit_index;
          bit_index = seen_bit(planned_seen_flips[i].row, planned_seen_flips[i].beat,
                               planned_seen_flips[i].lane, planned_seen_flips[i].kind);
          idle(2);
          inject_seen(planned_seen_flips[i].beat / 2, bit_index);
          if (planned_seen_flips[i].double) begin
            inject_seen(planned_seen_flips[i].beat / 2, bit_index + 1);
          end
        end
      end

      // Between rows of one frame, flips for the next row
      if (faults && frame_row + 1 < rows + flush_rows && $urandom_range(0, 1) == 0) begin
        idle(2);
        frame_row++;
        inject_between_rows();
        frame_row--;
        idle($urandom_range(0, 3));
      end
    end
    idle(LATENCY + 4);
    if (dv_ram_active() != 0) fail("a flip was armed but no read took it");
    wait_for_events();
    check_events($sformatf("frame %0dx%0d", beats, rows));
  endtask

  task automatic wait_for_events();
    repeat (4) begin
      idle(1);
    end
  endtask

  task automatic abort();
    longint unsigned abort_cycle;
    expected_t kept[$];
    idle($urandom_range(0, 2));
    @(posedge clk);
    #0.5;
    in_valid = ($urandom_range(0, 1) == 0);
    clear = 1'b1;
    abort_cycle = cycle;
    repeat ($urandom_range(
        1, 3
    )) begin
      @(posedge clk);
      #0.5;
    end
    clear = 1'b0;
    in_valid = 1'b0;

    // Beats that had not come out when the clear was first seen are dropped
    foreach (expected_beats[i]) begin
      if (expected_beats[i].cycle + 64'(LATENCY) <= abort_cycle) kept.push_back(expected_beats[i]);
    end
    expected_beats = kept;
    ram_next = 0;
    next_row_phase = 0;
    idle(LATENCY + 80);
    dv_ram_clear();
    seen_corrected = 0;
    seen_concealed = 0;
    seen_invalid = 0;
    expected_corrected = 0;
    expected_concealed = 0;
    expected_invalid = 0;
  endtask

  // Runs a frame with the planted flips and checks the totals that they must give. The pixels up
  // to two beats beside a flip are stored valid unless the test plans their class, so that the
  // totals do not hang on the random classes of the simulator's random stream.
  task automatic run_planned(input int unsigned beats, input int unsigned rows,
                             input int unsigned corrected, input int unsigned concealed,
                             input int unsigned invalid);
    longint unsigned corrected_before;
    longint unsigned concealed_before;
    longint unsigned invalid_before;
    planned_class_t  planned[$];
    planned_class_t  beside[$];
    planned = planned_classes;
    foreach (planned_flips[i]) begin
      for (int step = -2; step <= 2; step++) begin
        int beat;
        beat = int'(planned_flips[i].beat) + step;
        if (step != 0 && beat >= 0 && beat < int'(beats)) begin
          beside.push_back('{
                           row: planned_flips[i].row,
                           beat: beat,
                           lane: planned_flips[i].lane,
                           cls: CLS_VALID
                           });
        end
      end
    end
    planned_classes = {beside, planned};
    corrected_before = total_corrected;
    concealed_before = total_concealed;
    invalid_before   = total_invalid;
    run_frame(beats, rows, 0, 1000, 0, 1'b0);
    planned_classes = planned;
    if (total_corrected - corrected_before != 64'(corrected)
        || total_concealed - concealed_before != 64'(concealed)
        || total_invalid - invalid_before != 64'(invalid)) begin
      fail($sformatf(
           "planted flips in a %0dx%0d frame counted %0d/%0d/%0d, expected %0d/%0d/%0d",
           beats,
           rows,
           total_corrected - corrected_before,
           total_concealed - concealed_before,
           total_invalid - invalid_before,
           corrected,
           concealed,
           invalid
           ));
    end
  endtask

  initial begin
    idle(4);
    rst_n = 1'b1;
    idle(2);
    find_macro_shape();
    find_seen_macro_shape();
    $display("line store RAM tiles: %0d words x %0d bits", macro_depth, macro_width);

    // Rows straight after reset or a clear, before any frame start, count from beat 0 and RAM 0
    frame_start = 1'b0;
    run_frame(8, 6, 2, 1000, 0, 1'b0);
    frame_start = 1'b1;
    run_frame(8, 6, 0, 3, 0, 1'b0);
    frame_start = 1'b0;
    run_frame(8, 6, 2, 1000, 0, 1'b0);
    frame_start = 1'b1;

    // Rows of the first frame read nothing of an earlier frame
    run_frame(8, 6, 2, 1000, 0, 1'b0);

    // A lost pixel is concealed by every row that reads it but counts once
    planned_flips = '{'{after: 1, row: 1, beat: 3, lane: 0, bit_index: 1}};
    run_planned(8, 7, 0, 1, 0);

    // A flip in word 0 first shows at distance 2 and counts there once, also in the shortest rows
    // sent back to back
    planned_flips = '{'{after: 1, row: 1, beat: 0, lane: 1, bit_index: 1}};
    run_planned(4, 7, 0, 1, 0);
    planned_flips = '{'{after: 2, row: 2, beat: 1, lane: 0, bit_index: 4}};
    run_planned(4, 7, 1, 0, 0);
    planned_flips = '{'{after: 1, row: 1, beat: 0, lane: 0, bit_index: 6}};
    run_planned(8, 7, 1, 0, 0);

    // A flip after the first read counts at the next read. A lost pixel that flips again counts
    // nothing more, while a corrected pixel that a later flip makes unreadable counts again
    planned_flips = '{
        '{after: 2, row: 1, beat: 5, lane: 1, bit_index: 7},
        '{after: 3, row: 1, beat: 5, lane: 1, bit_index: 2},
        '{after: 2, row: 1, beat: 2, lane: 0, bit_index: 2},
        '{after: 3, row: 1, beat: 2, lane: 0, bit_index: 9}
    };
    if (ROWS < 3) planned_flips = '{planned_flips[0], planned_flips[2]};
    run_planned(8, 8, 1, (ROWS >= 3) ? 2 : 1, 0);

    // Corrected at distance 1, lost at distance 2, and a further mantissa flip counts nothing
    planned_flips = '{
        '{after: 1, row: 1, beat: 3, lane: 0, bit_index: 4},
        '{after: 2, row: 1, beat: 3, lane: 0, bit_index: 9},
        '{after: 3, row: 1, beat: 3, lane: 0, bit_index: 11}
    };
    if (ROWS < 3) planned_flips = '{planned_flips[0], planned_flips[1]};
    run_planned(8, 8, 1, 1, 0);

    // Stored invalid neighbours never serve
    planned_classes = '{
        '{row: 1, beat: 2, lane: 0, cls: CLS_INVALID},
        '{row: 1, beat: 4, lane: 0, cls: CLS_INVALID},
        '{row: 1, beat: 2, lane: 1, cls: CLS_INVALID},
        '{row: 1, beat: 4, lane: 1, cls: CLS_VALID}
    };
    planned_flips = '{
        '{after: 1, row: 1, beat: 3, lane: 0, bit_index: 1},
        '{after: 1, row: 1, beat: 3, lane: 1, bit_index: 3}
    };
    run_planned(8, 7, 0, 1, 1);

    // Saturated and concealed neighbours serve, also mirrored at the row ends
    planned_classes = '{
        '{row: 2, beat: 4, lane: 0, cls: CLS_SATURATED},
        '{row: 2, beat: 6, lane: 0, cls: CLS_CONCEALED},
        '{row: 2, beat: 1, lane: 1, cls: CLS_INVALID},
        '{row: 2, beat: 6, lane: 1, cls: CLS_SATURATED},
        '{row: 2, beat: 1, lane: 0, cls: CLS_CONCEALED}
    };
    planned_flips = '{
        '{after: 2, row: 2, beat: 5, lane: 0, bit_index: 5},
        '{after: 2, row: 2, beat: 0, lane: 1, bit_index: 7},
        '{after: 2, row: 2, beat: 7, lane: 1, bit_index: 13},
        '{after: 2, row: 2, beat: 0, lane: 0, bit_index: 15}
    };
    run_planned(8, 7, 0, 3, 1);
    planned_classes.delete();

    // Single and adjacent double flips of set seen bits are corrected and count nothing again.
    // Row `top` sits in the last RAM, whose bits take the top of the seen word. Each seen word
    // takes one flip or one adjacent pair, so every codeword holds at most one flip.
    begin
      int unsigned top;
      for (top = 1; (ram_next + top) % ROWS != ROWS - 1; top++);
      planned_flips = '{
          '{after: 1, row: 1, beat: 2, lane: 0, bit_index: 1},
          '{after: top, row: top, beat: 5, lane: 1, bit_index: 6},
          '{after: top, row: top, beat: 6, lane: 0, bit_index: 3}
      };
      planned_seen_flips = '{
          '{after: 2, row: 1, beat: 2, lane: 0, kind: 1, double: 1'b0},
          '{after: top + 1, row: top, beat: 5, lane: 1, kind: 0, double: 1'b1},
          '{after: top + 1, row: top, beat: 6, lane: 0, kind: 1, double: 1'b1}
      };
      run_planned(8, top + 4, 1, 2, 0);
      planned_seen_flips.delete();
    end

    // An uncorrectable seen word reads as all clear, so a pixel counted before counts again
    planned_flips = '{'{after: 1, row: 1, beat: 2, lane: 0, bit_index: 9}};
    seen_lost_row = 4;
    seen_lost_word = 1;
    run_planned(8, 8, 0, (ROWS >= 3) ? 2 : 1, 0);
    seen_lost_row = -1;
    planned_flips.delete();

    // In a 4x4 RGB-IR frame of phase 0, lane 0 of an even row holds R and B. Beat 1 has only
    // beat 3, which is stored invalid, beat 6 only beat 4, and G at beat 0 of lane 1 takes beat 1.
    frame_pattern = PATTERN_RGBIR_4;
    planned_classes = '{
        '{row: 2, beat: 3, lane: 0, cls: CLS_INVALID},
        '{row: 2, beat: 4, lane: 0, cls: CLS_SATURATED},
        '{row: 2, beat: 5, lane: 0, cls: CLS_INVALID},
        '{row: 2, beat: 7, lane: 0, cls: CLS_INVALID},
        '{row: 2, beat: 1, lane: 1, cls: CLS_VALID}
    };
    planned_flips = '{
        '{after: 2, row: 2, beat: 1, lane: 0, bit_index: 1},
        '{after: 2, row: 2, beat: 6, lane: 0, bit_index: 3},
        '{after: 2, row: 2, beat: 0, lane: 1, bit_index: 5}
    };
    run_planned(8, 7, 0, 2, 1);

    // Odd rows hold G and IR only, and with a row phase of 1 the odd rows hold R and B. The
    // neighbours that the other rule would take are stored invalid.
    planned_flips = '{
        '{after: 1, row: 1, beat: 2, lane: 0, bit_index: 1},
        '{after: 1, row: 1, beat: 2, lane: 1, bit_index: 1}
    };
    planned_classes = '{
        '{row: 1, beat: 0, lane: 0, cls: CLS_INVALID},
        '{row: 1, beat: 1, lane: 0, cls: CLS_INVALID},
        '{row: 1, beat: 3, lane: 0, cls: CLS_VALID},
        '{row: 1, beat: 4, lane: 0, cls: CLS_INVALID},
        '{row: 1, beat: 1, lane: 1, cls: CLS_VALID},
        '{row: 1, beat: 3, lane: 1, cls: CLS_VALID}
    };
    run_planned(8, 6, 0, 2, 0);
    frame_phase = 4'b0100;
    planned_classes = '{
        '{row: 1, beat: 0, lane: 0, cls: CLS_INVALID},
        '{row: 1, beat: 1, lane: 0, cls: CLS_INVALID},
        '{row: 1, beat: 3, lane: 0, cls: CLS_INVALID},
        '{row: 1, beat: 4, lane: 0, cls: CLS_VALID},
        '{row: 1, beat: 1, lane: 1, cls: CLS_VALID},
        '{row: 1, beat: 3, lane: 1, cls: CLS_VALID}
    };
    run_planned(8, 6, 0, 2, 0);
    planned_classes = '{
        '{row: 1, beat: 0, lane: 0, cls: CLS_INVALID},
        '{row: 1, beat: 1, lane: 0, cls: CLS_VALID},
        '{row: 1, beat: 3, lane: 0, cls: CLS_VALID},
        '{row: 1, beat: 4, lane: 0, cls: CLS_INVALID},
        '{row: 1, beat: 1, lane: 1, cls: CLS_VALID},
        '{row: 1, beat: 3, lane: 1, cls: CLS_VALID}
    };
    run_planned(8, 6, 0, 1, 1);
    planned_classes.delete();
    planned_flips.delete();
    frame_phase = '0;

    // Random frames of every pattern
    for (int unsigned frame = 0; frame < 120; frame++) begin
      int unsigned beats;
      int unsigned rows;
      frame_pattern = pattern_e'(frame % 3);
      frame_phase = 4'($urandom);
      beats = 2 * $urandom_range(2, 24);
      if (frame % 10 == 9) beats = 2 * $urandom_range(25, 80);
      rows = $urandom_range(1, 9);
      run_frame(beats, rows, $urandom_range(0, 2), (frame % 17 == 5) ? $urandom_range(0, rows
                ) : 1000, (frame % 3) * 30, 1'b1);
    end

    // Widest row, back to back
    frame_pattern = PATTERN_RGBIR_4;
    run_frame(MAX_BEATS, 6, 2, 1000, 0, 1'b1);
    frame_pattern = PATTERN_BAYER;
    run_frame(MAX_BEATS, 3, 0, 1000, 20, 1'b1);

    idle(20);
    if (expected_beats.size() != 0)
      fail($sformatf("%0d beats never came out", expected_beats.size()));
    dv_ram_print();
    $display("%0d flips in seen words, %0d good neighbours turned away as stored invalid",
             seen_flips, invalid_neighbours);
    $display("%0d beats checked, events %0d corrected, %0d concealed, %0d invalid", beats_checked,
             total_corrected, total_concealed, total_invalid);
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
