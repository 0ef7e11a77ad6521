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
  localparam int unsigned COUNT_W = $unsigned($clog2(LANES + 1));

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [RAM_SEL_W-1:0] ram_sel_t;
  typedef logic [RAM_W-1:0] ram_word_t;
  typedef logic [COUNT_W-1:0] count_t;

  typedef struct packed {
    hdr_t sample;
    logic         corrected;
    logic         good;       // neither head nor mantissa failed
  } stored_px_t;

  typedef struct packed {
    hdr_t sample;
    logic good;
  } neighbour_t;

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
  ram_sel_t             write_ram;
  logic      [ROWS-1:0] ram_holds_row;
  logic      [ROWS-1:0] ram_holds_row_now;
  logic      [  ROWS:1] row_valid_now;

  assign beat_now = in_sof ? '0 : beat_count;
  assign ram_holds_row_now = in_sof ? '0 : ram_holds_row;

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
      write_ram     <= '0;
      ram_holds_row <= '0;
    end else if (clear) begin
      beat_count    <= '0;
      write_ram     <= '0;
      ram_holds_row <= '0;
    end else if (in_valid) begin
      beat_count    <= in_eol ? '0 : beat_now + 1'b1;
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

  // Word 0 of the row being written is kept, because its RAM is busy writing when the next row
  // needs it.
  always_ff @(posedge clk) begin
    if (valid_s1 && odd_s1 && word_s1 == '0) first_word <= write_word_s1;
  end

  // Even beats read one word ahead in every RAM. The last beat of a row reads word 0 of the next
  // row in every RAM but the one it writes.
  assign next_in_range_s1 = 32'(word_s1) + 1 < RAM_DEPTH;
  assign shift_s1 = valid_s1 && (!odd_s1 || eol_s1);
  assign read_addr_s1 = odd_s1 ? '0 : word_s1 + 1'b1;

  always_comb begin
    for (int unsigned ram = 0; ram < ROWS; ram++) begin
      ram_write_s1[ram] = valid_s1 && odd_s1 && store_s1 && ram_sel_t'(ram) == write_ram_s1;
      ram_read_s1[ram]  = valid_s1 && (odd_s1 ? eol_s1 && ram_sel_t'(ram) != write_ram_s1
                                              : next_in_range_s1);
      bypass_s1[ram] = odd_s1 && ram_sel_t'(ram) == write_ram_s1;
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
  localparam int unsigned PICK_STAGE = 4;
  localparam int unsigned DECODED_STAGE = PICK_STAGE + SAMPLE_DEC_LAT;
  localparam int unsigned LAST_STAGE = DECODED_STAGE + 1;

  if (LAST_STAGE != LINE_STORE_LAT) begin : gen_latency_mismatch
    $error("da_line_store: pipeline of %0d stages, LINE_STORE_LAT is %0d", LAST_STAGE,
           LINE_STORE_LAT);
  end

  logic     [LAST_STAGE:2] valid_pipe;
  hdr_t     [   LANES-1:0] px_pipe       [DECODED_STAGE:2];
  logic     [  SIDE_W-1:0] side_pipe     [DECODED_STAGE:2];
  logic     [      ROWS:1] row_valid_pipe[DECODED_STAGE:2];
  logic     [         3:2] odd_pipe;
  logic     [         3:2] first_pipe;
  logic     [         3:2] last_pipe;
  ram_sel_t                write_ram_pipe[         3:2];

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
      odd_pipe[2]       <= odd_s1;
      first_pipe[2]     <= beat_s1 == '0;
      last_pipe[2]      <= eol_s1;
      write_ram_pipe[2] <= write_ram_s1;
    end
    if (valid_pipe[2]) begin
      odd_pipe[3]       <= odd_pipe[2];
      first_pipe[3]     <= first_pipe[2];
      last_pipe[3]      <= last_pipe[2];
      write_ram_pipe[3] <= write_ram_pipe[2];
    end
    for (int unsigned stage = 3; stage <= DECODED_STAGE; stage++) begin
      if (valid_pipe[stage-1]) begin
        px_pipe[stage]        <= px_pipe[stage-1];
        side_pipe[stage]      <= side_pipe[stage-1];
        row_valid_pipe[stage] <= row_valid_pipe[stage-1];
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

  // STAGE 3, DECODE INTO THE WINDOW AND PICK THE NEIGHBOURS
  // The window holds two words per RAM. A beat samples it one cycle before its own read lands,
  // so an even beat finds its word in `next` and an odd beat finds its word in `current`.
  stored_word_t [ROWS-1:0] decoded_s3;
  stored_word_t [ROWS-1:0] window_current;
  stored_word_t [ROWS-1:0] window_next;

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
    if (shift_s3) begin
      window_current <= window_next;
      window_next    <= decoded_s3;
    end
  end

  stored_px_t [ROWS:1][LANES-1:0] self_s3;
  neighbour_t [ROWS:1][LANES-1:0] left_s3;
  neighbour_t [ROWS:1][LANES-1:0] right_s3;

  always_comb begin
    for (int unsigned distance = 1; distance <= ROWS; distance++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        ram_sel_t   ram;
        neighbour_t left;
        neighbour_t right;
        ram = ram_above(write_ram_pipe[3], distance);
        if (odd_pipe[3]) begin
          self_s3[distance][lane] = window_current[ram][1][lane];
          left = '{window_current[ram][0][lane].sample, window_current[ram][0][lane].good};
          right = '{window_next[ram][0][lane].sample, window_next[ram][0][lane].good};
        end else begin
          self_s3[distance][lane] = window_next[ram][0][lane];
          left = '{window_current[ram][1][lane].sample, window_current[ram][1][lane].good};
          right = '{window_next[ram][1][lane].sample, window_next[ram][1][lane].good};
        end

        // Mirror at the row ends
        left_s3[distance][lane]  = first_pipe[3] ? right : left;
        right_s3[distance][lane] = last_pipe[3] ? left : right;
      end
    end
  end

  // STAGE 4, PICKED PIXELS
  stored_px_t [ROWS:1][LANES-1:0] self_s4;
  neighbour_t [ROWS:1][LANES-1:0] left_s4;
  neighbour_t [ROWS:1][LANES-1:0] right_s4;

  always_ff @(posedge clk) begin
    if (valid_pipe[PICK_STAGE-1]) begin
      self_s4  <= self_s3;
      left_s4  <= left_s3;
      right_s4 <= right_s3;
    end
  end

  // Per-pixel state carried beside the decoder and the encoder
  typedef struct packed {
    hdr_t self;
    logic self_good;
    logic self_corrected;
    logic left_good;
    logic right_good;
  } choice_t;

  choice_t [ROWS:1][LANES-1:0] choice_s4;
  choice_t [ROWS:1][LANES-1:0] choice_pipe[LAST_STAGE-1:PICK_STAGE+1];

  always_comb begin
    for (int unsigned distance = 1; distance <= ROWS; distance++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        choice_s4[distance][lane] = '{
            self: self_s4[distance][lane].sample,
            self_good: self_s4[distance][lane].good,
            self_corrected: self_s4[distance][lane].corrected,
            left_good: left_s4[distance][lane].good,
            right_good: right_s4[distance][lane].good
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[PICK_STAGE]) choice_pipe[PICK_STAGE+1] <= choice_s4;
    for (int unsigned stage = PICK_STAGE + 2; stage < LAST_STAGE; stage++) begin
      if (valid_pipe[stage-1]) choice_pipe[stage] <= choice_pipe[stage-1];
    end
  end

  // WIDE VALUES
  // The decoders move whenever a beat is inside them, so every beat keeps the fixed latency and
  // bubbles pass through as don't-care.
  logic decode_advance;

  assign decode_advance = |valid_pipe[PICK_STAGE+:SAMPLE_DEC_LAT];

  wide_t [ROWS:0][LANES-1:0] self_wide;
  lin_t  [ROWS:0][LANES-1:0] self_lin;
  wide_t [ROWS:1][LANES-1:0] left_wide;
  lin_t  [ROWS:1][LANES-1:0] left_lin;
  wide_t [ROWS:1][LANES-1:0] right_wide;
  lin_t  [ROWS:1][LANES-1:0] right_lin;

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_input_dec
    da_sample_dec u_dec (
        .clk      (clk),
        .advance  (decode_advance),
        .in_sample(px_pipe[PICK_STAGE][lane]),
        .out_wide (self_wide[0][lane]),
        .out_lin  (self_lin[0][lane])
    );
  end

  for (genvar distance = 1; distance <= ROWS; distance++) begin : gen_row_above
    for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
      da_sample_dec u_self_dec (
          .clk      (clk),
          .advance  (decode_advance),
          .in_sample(self_s4[distance][lane].sample),
          .out_wide (self_wide[distance][lane]),
          .out_lin  (self_lin[distance][lane])
      );

      da_sample_dec u_left_dec (
          .clk      (clk),
          .advance  (decode_advance),
          .in_sample(left_s4[distance][lane].sample),
          .out_wide (left_wide[distance][lane]),
          .out_lin  (left_lin[distance][lane])
      );

      da_sample_dec u_right_dec (
          .clk      (clk),
          .advance  (decode_advance),
          .in_sample(right_s4[distance][lane].sample),
          .out_wide (right_wide[distance][lane]),
          .out_lin  (right_lin[distance][lane])
      );
    end
  end

  // CHOOSE AND MASK
  // L of the mean is (Wl + Wr + 256) >> 9, which equals ((Wl + Wr) >> 1 + 128) >> 8.
  typedef logic [WIDE_W:0] wide_sum_t;

  localparam wide_sum_t MEAN_LIN_HALF = wide_sum_t'(1) << GUARD_W;

  tap_t [ROWS:0][LANES-1:0] final_tap;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      final_tap[0][lane] = '{
          cls: px_pipe[DECODED_STAGE][lane].cls,
          wide: self_wide[0][lane],
          lin: self_lin[0][lane]
      };
    end
    for (int unsigned distance = 1; distance <= ROWS; distance++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        logic      self_good;
        logic      left_good;
        logic      right_good;
        px_class_e self_cls;
        wide_sum_t sum;
        wide_sum_t lin_sum;
        self_good  = choice_pipe[DECODED_STAGE][distance][lane].self_good;
        left_good  = choice_pipe[DECODED_STAGE][distance][lane].left_good;
        right_good = choice_pipe[DECODED_STAGE][distance][lane].right_good;
        self_cls   = choice_pipe[DECODED_STAGE][distance][lane].self.cls;
        sum     = wide_sum_t'(left_wide[distance][lane]) + wide_sum_t'(right_wide[distance][lane]);
        lin_sum = wide_sum_t'(left_wide[distance][lane]) + wide_sum_t'(right_wide[distance][lane])
            + MEAN_LIN_HALF;
        if (!row_valid_pipe[DECODED_STAGE][distance]) begin
          final_tap[distance][lane] = '0;
        end else if (self_good) begin
          final_tap[distance][lane] = '{
              cls: self_cls,
              wide: self_wide[distance][lane],
              lin: self_lin[distance][lane]
          };
        end else if (left_good && right_good) begin
          final_tap[distance][lane] = '{
              cls: CLS_CONCEALED,
              wide: wide_t'(sum >> 1),
              lin: lin_t'(lin_sum >> (GUARD_W + 1))
          };
        end else if (left_good) begin
          final_tap[distance][lane] = '{
              cls: CLS_CONCEALED,
              wide: left_wide[distance][lane],
              lin: left_lin[distance][lane]
          };
        end else if (right_good) begin
          final_tap[distance][lane] = '{
              cls: CLS_CONCEALED,
              wide: right_wide[distance][lane],
              lin: right_lin[distance][lane]
          };
        end else begin
          final_tap[distance][lane] = '{cls: CLS_INVALID, wide: '0, lin: '0};
        end
      end
    end
  end

  // COUNT
  // Only the first read of a stored row, from the row directly below it, counts its events, so
  // a bad pixel counts once however many rows read it.
  count_t corrected_count;
  count_t concealed_count;
  count_t invalid_count;

  always_comb begin
    corrected_count = '0;
    concealed_count = '0;
    invalid_count   = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic counted;
      logic good;
      logic any_good;
      counted  = row_valid_pipe[DECODED_STAGE][1];
      good     = choice_pipe[DECODED_STAGE][1][lane].self_good;
      any_good = choice_pipe[DECODED_STAGE][1][lane].left_good
          || choice_pipe[DECODED_STAGE][1][lane].right_good;
      corrected_count += count_t'(counted && good
                                  && choice_pipe[DECODED_STAGE][1][lane].self_corrected);
      concealed_count += count_t'(counted && !good && any_good);
      invalid_count += count_t'(counted && !good && !any_good);
    end
  end

  // OUTPUT
  always_ff @(posedge clk) begin
    if (valid_pipe[DECODED_STAGE]) begin
      out_tap <= final_tap;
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
