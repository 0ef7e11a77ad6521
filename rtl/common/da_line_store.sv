// Protected row buffer that delivers a column of stored rows with every beat.
module da_line_store
  import da_pkg::*;
#(
    parameter int unsigned ROWS   = 4,
    parameter int unsigned SIDE_W = 1
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  clear,
    input  logic                                  in_valid,
    input  hdr_t          [ LANES-1:0]            in_px,
    input  logic          [SIDE_W-1:0]            in_side,
    input  logic                                  in_sof,
    input  logic                                  in_eol,
    input  logic                                  in_store,
    /* verilator lint_off UNUSEDSIGNAL */  // only the width and the colour filter pattern
    input  frame_cfg_t                            in_frame,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                  out_valid,
    output tap_t          [    ROWS:0][LANES-1:0] out_tap,
    output logic          [    ROWS:0]            out_row_valid,
    output logic          [SIDE_W-1:0]            out_side,
    output store_events_t                         out_events
);

  localparam int unsigned BEATS_PER_WORD = 2;
  localparam int unsigned PX_PER_WORD = BEATS_PER_WORD * LANES;
  localparam int unsigned RAM_W = PX_PER_WORD * PROT_W;
  localparam int unsigned RAM_DEPTH = MAX_BEATS / BEATS_PER_WORD;
  localparam int unsigned ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned RAM_SEL_W = (ROWS > 1) ? $unsigned($clog2(ROWS)) : 32'd1;
  localparam int unsigned COUNT_W = $unsigned($clog2(ROWS * LANES + 1));

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [RAM_SEL_W-1:0] ram_sel_t;
  typedef logic [RAM_W-1:0] ram_word_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [ROWS:1][LANES-1:0] row_lane_t;

  typedef struct packed {
    hdr_t sample;
    logic         corrected;
    logic         good;       // neither head nor mantissa failed
  } stored_px_t;

  typedef stored_px_t [BEATS_PER_WORD-1:0][LANES-1:0] stored_word_t;  // [beat][lane]

  // RAM holding the row `distance` rows above the one being written to `current`.
  function automatic ram_sel_t ram_above(input ram_sel_t current, input int unsigned distance);
    logic [RAM_SEL_W:0] index;
    index = {1'b0, current} + (RAM_SEL_W + 1)'(ROWS - distance % ROWS);
    if (index >= (RAM_SEL_W + 1)'(ROWS)) index -= (RAM_SEL_W + 1)'(ROWS);
    return index[RAM_SEL_W-1:0];
  endfunction

  // BEAT POSITION, ROTATION AND STORED ROWS
  beat_idx_t            beat_count;
  beat_idx_t            beat_now;
  logic      [     1:0] row_phase;  // row mod 4
  logic      [     1:0] row_phase_now;
  ram_sel_t             write_ram;
  logic      [ROWS-1:0] ram_holds_row;
  logic      [ROWS-1:0] ram_holds_row_now;
  logic      [  ROWS:1] row_valid_now;
  logic                 row_end_now;
  row_lane_t            wide_now;

  assign beat_now = in_sof ? '0 : beat_count;
  assign row_phase_now = in_sof ? '0 : row_phase;
  assign ram_holds_row_now = in_sof ? '0 : ram_holds_row;

  // The last two beats of a row pick pixels of the next row.
  assign row_end_now = in_eol || beat_now == beat_idx_t'(in_frame.width >> 1) - beat_idx_t'(2);

  // R and B pixels of a 4x4 RGB-IR frame are concealed from two beats away.
  always_comb begin
    for (int unsigned distance = 1; distance <= ROWS; distance++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        colour_e channel;
        channel = site_channel(in_frame, row_phase_now - 2'(distance), {beat_now[0], 1'(lane)});
        wide_now[distance][lane] = in_frame.pattern == PATTERN_RGBIR_4
            && (channel == CH_R || channel == CH_B);
      end
    end
  end

  always_comb begin
    for (int unsigned distance = 1; distance <= ROWS; distance++) begin
      row_valid_now[distance] = ram_holds_row_now[ram_above(write_ram, distance)];
    end
  end

  // A row that is not stored still takes its turn in the rotation, so the rows above keep their
  // distance while a unit flushes its last rows.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count    <= '0;
      row_phase     <= '0;
      write_ram     <= '0;
      ram_holds_row <= '0;
    end else if (clear) begin
      beat_count    <= '0;
      row_phase     <= '0;
      write_ram     <= '0;
      ram_holds_row <= '0;
    end else if (in_valid) begin
      beat_count    <= in_eol ? '0 : beat_now + 1'b1;
      row_phase     <= in_eol ? row_phase_now + 1'b1 : row_phase_now;
      ram_holds_row <= ram_holds_row_now;
      if (in_eol) begin
        ram_holds_row[write_ram] <= in_store;
        write_ram <= (32'(write_ram) == ROWS - 1) ? '0 : write_ram + 1'b1;
      end
    end
  end

  // STAGE 1, RAM ACCESS
  logic                   valid_s1;
  hdr_t      [ LANES-1:0] px_s1;
  logic      [SIDE_W-1:0] side_s1;
  beat_idx_t              beat_s1;
  logic                   eol_s1;
  logic                   row_end_s1;
  row_lane_t              wide_s1;
  logic                   store_s1;
  ram_sel_t               write_ram_s1;
  logic      [    ROWS:1] row_valid_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_valid && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      px_s1        <= in_px;
      side_s1      <= in_side;
      beat_s1      <= beat_now;
      eol_s1       <= in_eol;
      row_end_s1   <= row_end_now;
      wide_s1      <= wide_now;
      store_s1     <= in_store;
      write_ram_s1 <= write_ram;
      row_valid_s1 <= row_valid_now;
    end
  end

  logic                              odd_s1;
  addr_t                             word_s1;
  logic      [LANES-1:0][PROT_W-1:0] encoded_s1;
  logic      [LANES-1:0][PROT_W-1:0] held_encoded;
  ram_word_t                         write_word_s1;
  ram_word_t                         first_word;
  logic                              next_in_range_s1;
  logic                              shift_s1;
  logic      [ ROWS-1:0]             ram_read_s1;
  logic      [ ROWS-1:0]             ram_write_s1;
  addr_t                             read_addr_s1;
  logic      [ ROWS-1:0]             bypass_s1;

  assign odd_s1  = beat_s1[0];
  assign word_s1 = addr_t'(beat_s1 >> 1);

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_encode
    da_prot_enc u_enc (
        .sample(px_s1[lane]),
        .word  (encoded_s1[lane])
    );
  end

  // An even beat waits in flops and is written together with its odd partner.
  always_ff @(posedge clk) begin
    if (valid_s1 && !odd_s1) held_encoded <= encoded_s1;
  end

  assign write_word_s1 = {encoded_s1, held_encoded};

  // Word 0 of the row being written is kept in flops for the row below, so the row directly
  // below never sees a flip in it, as in the fault model. The copy is taken with beat 1 and read
  // with the second-last beat, so rows must be at least four beats long.
  always_ff @(posedge clk) begin
    if (valid_s1 && odd_s1 && word_s1 == '0) first_word <= write_word_s1;
  end

  // Even beats read one word ahead in every RAM. The even beat before the last one of a row reads
  // word 0 of the next row in every RAM but the one of its own row.
  assign next_in_range_s1 = 32'(word_s1) + 1 < RAM_DEPTH;
  assign shift_s1 = valid_s1 && !odd_s1;
  assign read_addr_s1 = row_end_s1 ? '0 : word_s1 + 1'b1;

  always_comb begin
    for (int unsigned ram = 0; ram < ROWS; ram++) begin
      ram_write_s1[ram] = valid_s1 && odd_s1 && store_s1 && ram_sel_t'(ram) == write_ram_s1;
      ram_read_s1[ram]  = shift_s1 && (row_end_s1 ? ram_sel_t'(ram) != write_ram_s1
                                                  : next_in_range_s1);
      bypass_s1[ram] = row_end_s1 && ram_sel_t'(ram) == write_ram_s1;
    end
  end

  ram_word_t [ROWS-1:0] read_word_s2;

  for (genvar ram = 0; ram < ROWS; ram++) begin : gen_ram
    da_ram_sp #(
        .WIDTH(RAM_W),
        .DEPTH(RAM_DEPTH)
    ) u_ram (
        .clk  (clk),
        .en   (ram_read_s1[ram] || ram_write_s1[ram]),
        .we   (ram_write_s1[ram]),
        .addr (ram_write_s1[ram] ? word_s1 : read_addr_s1),
        .wdata(write_word_s1),
        .rdata(read_word_s2[ram])
    );
  end

  // BEAT PIPELINE
  // Stage 3 picks the stored pixel two beats after the beat's own, stages 4 to 7 decode it, and
  // stage 7 forms the taps from a delay line over beats.
  localparam int unsigned PICK_STAGE = 4;
  localparam int unsigned DECODED_STAGE = PICK_STAGE + SAMPLE_DEC_LAT;
  localparam int unsigned LAST_STAGE = DECODED_STAGE + 1;

  if (LAST_STAGE != LINE_STORE_LAT) begin : gen_latency_mismatch
    $error(
        "da_line_store: pipeline of %0d stages, LINE_STORE_LAT is %0d", LAST_STAGE, LINE_STORE_LAT
    );
  end

  logic [LAST_STAGE:2] valid_pipe;
  hdr_t [LANES-1:0] px_pipe[PICK_STAGE:2];
  logic [SIDE_W-1:0] side_pipe[DECODED_STAGE:2];
  logic [ROWS:1] row_valid_pipe[DECODED_STAGE:2];
  logic [DECODED_STAGE:2] first_pipe;
  logic [DECODED_STAGE:2] last_pipe;
  logic [DECODED_STAGE:2] start_pipe;  // one of the first two beats
  logic [DECODED_STAGE:2] end_pipe;  // one of the last two beats
  row_lane_t wide_pipe[DECODED_STAGE:2];
  px_class_e [LANES-1:0] cls_pipe[DECODED_STAGE:PICK_STAGE+1];
  logic [3:2] odd_pipe;
  addr_t word_pipe[3:2];
  ram_sel_t write_ram_pipe[3:2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else if (clear) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[LAST_STAGE-1:2], valid_s1};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      px_pipe[2]        <= px_s1;
      side_pipe[2]      <= side_s1;
      row_valid_pipe[2] <= row_valid_s1;
      first_pipe[2]     <= beat_s1 == '0;
      last_pipe[2]      <= eol_s1;
      start_pipe[2]     <= beat_s1 <= beat_idx_t'(1);
      end_pipe[2]       <= row_end_s1;
      wide_pipe[2]      <= wide_s1;
      odd_pipe[2]       <= odd_s1;
      word_pipe[2]      <= word_s1;
      write_ram_pipe[2] <= write_ram_s1;
    end
    if (valid_pipe[2]) begin
      odd_pipe[3]       <= odd_pipe[2];
      word_pipe[3]      <= word_pipe[2];
      write_ram_pipe[3] <= write_ram_pipe[2];
    end
    for (int unsigned stage = 3; stage <= PICK_STAGE; stage++) begin
      if (valid_pipe[stage-1]) px_pipe[stage] <= px_pipe[stage-1];
    end
    if (valid_pipe[PICK_STAGE]) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        cls_pipe[PICK_STAGE+1][lane] <= px_pipe[PICK_STAGE][lane].cls;
      end
    end
    for (int unsigned stage = PICK_STAGE + 2; stage <= DECODED_STAGE; stage++) begin
      if (valid_pipe[stage-1]) cls_pipe[stage] <= cls_pipe[stage-1];
    end
    for (int unsigned stage = 3; stage <= DECODED_STAGE; stage++) begin
      if (valid_pipe[stage-1]) begin
        side_pipe[stage]      <= side_pipe[stage-1];
        row_valid_pipe[stage] <= row_valid_pipe[stage-1];
        first_pipe[stage]     <= first_pipe[stage-1];
        last_pipe[stage]      <= last_pipe[stage-1];
        start_pipe[stage]     <= start_pipe[stage-1];
        end_pipe[stage]       <= end_pipe[stage-1];
        wide_pipe[stage]      <= wide_pipe[stage-1];
      end
    end
  end

  // STAGE 2, READ DATA REGISTERED
  logic      [ROWS-1:0] bypass_s2;
  logic                 shift_s2;
  logic                 shift_s3;
  ram_word_t [ROWS-1:0] read_word_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_s2 <= 1'b0;
      shift_s3 <= 1'b0;
    end else if (clear) begin
      shift_s2 <= 1'b0;
      shift_s3 <= 1'b0;
    end else begin
      shift_s2 <= shift_s1;
      shift_s3 <= shift_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (shift_s1) bypass_s2 <= bypass_s1;
    if (shift_s2) begin
      for (int unsigned ram = 0; ram < ROWS; ram++) begin
        read_word_s3[ram] <= bypass_s2[ram] ? first_word : read_word_s2[ram];
      end
    end
  end

  // STAGE 3, DECODE AND PICK
  // `window` holds the word that the last even beat brought in. An even beat 2p finds word p
  // there and word p + 1 in its own read, and an odd beat finds word p + 1 there. The last two
  // beats of a row pick pixels 0 and 1 of the next row from word 0.
  stored_word_t [ROWS-1:0] decoded_s3;
  stored_word_t [ROWS-1:0] window;

  for (genvar ram = 0; ram < ROWS; ram++) begin : gen_decode
    for (genvar beat = 0; beat < BEATS_PER_WORD; beat++) begin : gen_beat
      for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
        prot_status_t status;

        da_prot_dec u_dec (
            .word  (read_word_s3[ram][(beat*LANES+lane)*PROT_W+:PROT_W]),
            .sample(decoded_s3[ram][beat][lane].sample),
            .status(status)
        );

        assign decoded_s3[ram][beat][lane].corrected = status.corrected;
        assign decoded_s3[ram][beat][lane].good = !status.head_fail && !status.mantissa_fail;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (shift_s3) window <= decoded_s3;
  end

  ram_sel_t                       next_write_ram_s3;
  ram_sel_t                       pick_ram_s3;
  stored_px_t [ROWS:1][LANES-1:0] pick_s3;

  assign next_write_ram_s3 = (32'(write_ram_pipe[3]) == ROWS - 1) ? '0 : write_ram_pipe[3] + 1'b1;
  assign pick_ram_s3 = end_pipe[3] ? next_write_ram_s3 : write_ram_pipe[3];

  always_comb begin
    for (int unsigned distance = 1; distance <= ROWS; distance++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (odd_pipe[3]) begin
          pick_s3[distance][lane] = window[ram_above(pick_ram_s3, distance)][1][lane];
        end else begin
          pick_s3[distance][lane] = decoded_s3[ram_above(pick_ram_s3, distance)][0][lane];
        end
      end
    end
  end

  // SEEN BITS
  // An even beat reads the seen word of its own word p and records what its reads of word p
  // found. The odd beat after it uses the same seen word.
  typedef struct packed {
    logic lost;       // counted as concealed or invalid
    logic corrected;  // counted as corrected
  } seen_px_t;

  typedef seen_px_t [BEATS_PER_WORD-1:0][ROWS-1:0][LANES-1:0] seen_word_t;  // [beat][ram][lane]

  seen_word_t found_s3;
  seen_word_t seen_word_s3;
  seen_px_t [ROWS-1:0][LANES-1:0] seen_odd_held;
  logic [ROWS-1:0] keep_s3;
  logic [ROWS-1:0] ram_valid_s3;
  seen_px_t [ROWS:1][LANES-1:0] seen_s3;
  seen_px_t [ROWS:1][LANES-1:0] seen_pipe[DECODED_STAGE:PICK_STAGE];
  logic seen_read_s1;
  logic seen_write_s1;
  logic seen_update_s3;
  /* verilator lint_off UNUSEDSIGNAL */
  logic seen_full;  // read by the bound checker
  logic seen_lost_s3;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */

  assign seen_read_s1   = valid_s1 && !odd_s1;
  assign seen_write_s1  = valid_s1 && odd_s1;
  assign seen_update_s3 = valid_pipe[3] && !odd_pipe[3];

  // A new word keeps the bits of the rows that are still read. Those of the row being overwritten
  // and of rows that are not valid are cleared, so every bit a later read sees was written by a
  // record made since its row was stored.
  always_comb begin
    ram_valid_s3 = '0;
    for (int unsigned distance = 1; distance <= ROWS; distance++) begin
      ram_valid_s3[ram_above(write_ram_pipe[3], distance)] = row_valid_pipe[3][distance];
    end
    for (int unsigned ram = 0; ram < ROWS; ram++) begin
      keep_s3[ram] = ram_valid_s3[ram] && ram_sel_t'(ram) != write_ram_pipe[3];
      for (int unsigned beat = 0; beat < BEATS_PER_WORD; beat++) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          logic good;
          logic corrected;
          good = window[ram][beat][lane].good;
          corrected = window[ram][beat][lane].corrected;
          found_s3[beat][ram][lane].lost = ram_valid_s3[ram] && !good;
          found_s3[beat][ram][lane].corrected = ram_valid_s3[ram] && good && corrected;
        end
      end
    end
  end

  da_line_store_seen #(
      .ROWS (ROWS),
      .DEPTH(RAM_DEPTH)
  ) u_seen (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .read_s1     (seen_read_s1),
      .write_s1    (seen_write_s1),
      .word_s1     (word_s1),
      .capture_s2  (valid_pipe[2] && !odd_pipe[2]),
      .update_s3   (seen_update_s3),
      .word_s3     (word_pipe[3]),
      .found_s3    (found_s3),
      .keep_s3     (keep_s3),
      .seen_s3     (seen_word_s3),
      .records_full(seen_full),
      .word_lost_s3(seen_lost_s3)
  );

  always_ff @(posedge clk) begin
    if (seen_update_s3) seen_odd_held <= seen_word_s3[1];
  end

  always_comb begin
    for (int unsigned distance = 1; distance <= ROWS; distance++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        ram_sel_t ram;
        ram = ram_above(write_ram_pipe[3], distance);
        seen_s3[distance][lane] = odd_pipe[3] ? seen_odd_held[ram][lane]
                                              : seen_word_s3[0][ram][lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[3]) seen_pipe[PICK_STAGE] <= seen_s3;
    for (int unsigned stage = PICK_STAGE + 1; stage <= DECODED_STAGE; stage++) begin
      if (valid_pipe[stage-1]) seen_pipe[stage] <= seen_pipe[stage-1];
    end
  end

  // STAGE 4, PICKED PIXELS
  typedef struct packed {
    px_class_e cls;
    logic      corrected;
    logic      good;
    logic      serves;     // good and not stored invalid
  } flags_t;

  stored_px_t [ROWS:1][LANES-1:0] pick_s4;
  flags_t     [ROWS:1][LANES-1:0] flags_pipe[DECODED_STAGE:PICK_STAGE+1];

  always_ff @(posedge clk) begin
    if (valid_pipe[PICK_STAGE-1]) pick_s4 <= pick_s3;
    if (valid_pipe[PICK_STAGE]) begin
      for (int unsigned distance = 1; distance <= ROWS; distance++) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          stored_px_t picked;
          picked = pick_s4[distance][lane];
          flags_pipe[PICK_STAGE+1][distance][lane] <= '{
              cls: picked.sample.cls,
              corrected: picked.corrected,
              good: picked.good,
              serves: picked.good && picked.sample.cls != CLS_INVALID
          };
        end
      end
    end
    for (int unsigned stage = PICK_STAGE + 2; stage <= DECODED_STAGE; stage++) begin
      if (valid_pipe[stage-1]) flags_pipe[stage] <= flags_pipe[stage-1];
    end
  end

  // WIDE VALUES
  // The decoders move whenever a beat is inside them, so every beat keeps the fixed latency and
  // bubbles pass through as don't-care.
  logic decode_advance;

  assign decode_advance = |valid_pipe[PICK_STAGE+:SAMPLE_DEC_LAT];

  wide_t [ROWS:0][LANES-1:0] decoded_wide;
  lin_t  [ROWS:0][LANES-1:0] decoded_lin;

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_input_dec
    da_sample_dec u_dec (
        .clk      (clk),
        .advance  (decode_advance),
        .in_sample(px_pipe[PICK_STAGE][lane]),
        .out_wide (decoded_wide[0][lane]),
        .out_lin  (decoded_lin[0][lane])
    );
  end

  for (genvar distance = 1; distance <= ROWS; distance++) begin : gen_row_above
    for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
      da_sample_dec u_dec (
          .clk      (clk),
          .advance  (decode_advance),
          .in_sample(pick_s4[distance][lane].sample),
          .out_wide (decoded_wide[distance][lane]),
          .out_lin  (decoded_lin[distance][lane])
      );
    end
  end

  // DELAY LINE OVER BEATS
  // The decoder output of a beat is the pixel two beats on, and becomes the next pixel, the pixel
  // itself, the previous and the one two beats back in the beats that follow.
  typedef struct packed {
    flags_t flags;
    wide_t  wide;
    lin_t   lin;
  } line_px_t;

  line_px_t [ROWS:1][LANES-1:0] ahead_px;
  line_px_t [ROWS:1][LANES-1:0] next_px;
  line_px_t [ROWS:1][LANES-1:0] self_px;
  line_px_t [ROWS:1][LANES-1:0] previous_px;
  line_px_t [ROWS:1][LANES-1:0] behind_px;

  always_comb begin
    for (int unsigned distance = 1; distance <= ROWS; distance++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        ahead_px[distance][lane] = '{
            flags: flags_pipe[DECODED_STAGE][distance][lane],
            wide: decoded_wide[distance][lane],
            lin: decoded_lin[distance][lane]
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[DECODED_STAGE]) begin
      next_px     <= ahead_px;
      self_px     <= next_px;
      previous_px <= self_px;
      behind_px   <= previous_px;
    end
  end

  // STAGE 7, CONCEALMENT
  // At a row end both neighbours are the same pixel, whose mean is that pixel. The row-end flags
  // therefore only pick among the results and stay off the adder inputs. L of the mean is
  // (Wl + Wr + 256) >> 9, which equals ((Wl + Wr) >> 1 + 128) >> 8.
  typedef logic [WIDE_W:0] wide_sum_t;

  localparam wide_sum_t MEAN_LIN_HALF = wide_sum_t'(1) << GUARD_W;

  tap_t   [ROWS:0][LANES-1:0] final_tap;
  logic   [ROWS:1][LANES-1:0] count_corrected_s7;
  logic   [ROWS:1][LANES-1:0] count_lost_s7;
  count_t                     corrected_count;
  count_t                     concealed_count;
  count_t                     invalid_count;

  always_comb begin
    corrected_count = '0;
    concealed_count = '0;
    invalid_count   = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      final_tap[0][lane] = '{
          cls: cls_pipe[DECODED_STAGE][lane],
          wide: decoded_wide[0][lane],
          lin: decoded_lin[0][lane]
      };
    end
    for (int unsigned distance = 1; distance <= ROWS; distance++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        line_px_t  self;
        line_px_t  left;
        line_px_t  right;
        logic      first;
        logic      last;
        seen_px_t  seen;
        wide_sum_t sum;
        wide_sum_t lin_sum;
        tap_t      mean;
        tap_t      single;
        logic      single_serves;
        logic      any_serves;
        self = self_px[distance][lane];
        if (wide_pipe[DECODED_STAGE][distance][lane]) begin
          left  = behind_px[distance][lane];
          right = ahead_px[distance][lane];
          first = start_pipe[DECODED_STAGE];
          last  = end_pipe[DECODED_STAGE];
        end else begin
          left  = previous_px[distance][lane];
          right = next_px[distance][lane];
          first = first_pipe[DECODED_STAGE];
          last  = last_pipe[DECODED_STAGE];
        end
        seen = seen_pipe[DECODED_STAGE][distance][lane];
        sum = wide_sum_t'(left.wide) + wide_sum_t'(right.wide);
        lin_sum = wide_sum_t'(left.wide) + wide_sum_t'(right.wide) + MEAN_LIN_HALF;
        mean = '{
            cls: CLS_CONCEALED,
            wide: wide_t'(sum >> 1),
            lin: lin_t'(lin_sum >> (GUARD_W + 1))
        };

        // Single serving neighbour, or the mirrored one at a row end
        if (first) begin
          single        = '{cls: CLS_CONCEALED, wide: right.wide, lin: right.lin};
          single_serves = right.flags.serves;
          any_serves    = right.flags.serves;
        end else if (last || left.flags.serves) begin
          single        = '{cls: CLS_CONCEALED, wide: left.wide, lin: left.lin};
          single_serves = left.flags.serves;
          any_serves    = left.flags.serves;
        end else begin
          single        = '{cls: CLS_CONCEALED, wide: right.wide, lin: right.lin};
          single_serves = right.flags.serves;
          any_serves    = right.flags.serves;
        end

        if (!row_valid_pipe[DECODED_STAGE][distance]) begin
          final_tap[distance][lane] = '0;
        end else if (self.flags.good) begin
          final_tap[distance][lane] = '{cls: self.flags.cls, wide: self.wide, lin: self.lin};
        end else if (!first && !last && left.flags.serves && right.flags.serves) begin
          final_tap[distance][lane] = mean;
        end else if (single_serves) begin
          final_tap[distance][lane] = single;
        end else begin
          final_tap[distance][lane] = '{cls: CLS_INVALID, wide: '0, lin: '0};
        end

        // Count each kind at the first read that finds it
        count_corrected_s7[distance][lane] = row_valid_pipe[DECODED_STAGE][distance]
            && self.flags.good && self.flags.corrected && !seen.corrected;
        count_lost_s7[distance][lane] = row_valid_pipe[DECODED_STAGE][distance]
            && !self.flags.good && !seen.lost;
        corrected_count += count_t'(count_corrected_s7[distance][lane]);
        concealed_count += count_t'(count_lost_s7[distance][lane] && any_serves);
        invalid_count += count_t'(count_lost_s7[distance][lane] && !any_serves);
      end
    end
  end

  // OUTPUT
  always_ff @(posedge clk) begin
    if (valid_pipe[DECODED_STAGE]) begin
      out_tap       <= final_tap;
      out_row_valid <= {row_valid_pipe[DECODED_STAGE], 1'b1};
      out_side      <= side_pipe[DECODED_STAGE];
    end
  end

  assign out_valid = valid_pipe[LAST_STAGE];

  // EVENTS, ONE CYCLE AFTER THE BEAT
  store_events_t beat_events;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_events <= '0;
      out_events  <= '0;
    end else if (clear) begin
      beat_events <= '0;
      out_events  <= '0;
    end else begin
      beat_events <= '0;
      if (valid_pipe[DECODED_STAGE]) begin
        beat_events.corrected <= event_count_t'(corrected_count);
        beat_events.concealed <= event_count_t'(concealed_count);
        beat_events.invalid   <= event_count_t'(invalid_count);
      end
      out_events <= beat_events;
    end
  end

endmodule
