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
  output hdr_t          [    ROWS:0][LANES-1:0] out_px,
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
  localparam int unsigned SUM_W = LIN_W + 1;
  localparam int unsigned COUNT_W = $unsigned($clog2(ROWS * LANES + 1));
  localparam int unsigned BACKLOG_W = 8;
  localparam event_count_t EVENT_MAX = '1;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [RAM_SEL_W-1:0] ram_sel_t;
  typedef logic [RAM_W-1:0] ram_word_t;
  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [BACKLOG_W-1:0] backlog_t;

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

  typedef struct packed {
    logic corrected;
    logic concealed;
    logic invalid;
  } px_events_t;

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
  localparam int unsigned LAST_STAGE = 9;

  logic     [LAST_STAGE:2] valid_pipe;
  hdr_t     [   LANES-1:0] px_pipe       [LAST_STAGE:2];
  logic     [  SIDE_W-1:0] side_pipe     [LAST_STAGE:2];
  logic     [      ROWS:1] row_valid_pipe[LAST_STAGE:2];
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
    for (int unsigned stage = 3; stage <= LAST_STAGE; stage++) begin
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

  // STAGE 4, LINEAR VALUES OF THE NEIGHBOURS
  stored_px_t [ROWS:1][LANES-1:0] self_s4;
  neighbour_t [ROWS:1][LANES-1:0] left_s4;
  neighbour_t [ROWS:1][LANES-1:0] right_s4;

  always_ff @(posedge clk) begin
    if (valid_pipe[3]) begin
      self_s4  <= self_s3;
      left_s4  <= left_s3;
      right_s4 <= right_s3;
    end
  end

  // Per-pixel data from stage 5 on
  typedef struct packed {
    hdr_t       self;
    logic       self_good;
    logic       self_corrected;
    logic [1:0] good_neighbours;
    hdr_t       single;           // the good neighbour when there is only one
  } choice_t;

  choice_t [ROWS:1][LANES-1:0] choice_s5;
  lin_t [ROWS:1][LANES-1:0]    left_lin_s5;
  lin_t [ROWS:1][LANES-1:0]    right_lin_s5;

  always_ff @(posedge clk) begin
    if (valid_pipe[4]) begin
      for (int unsigned distance = 1; distance <= ROWS; distance++) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          choice_s5[distance][lane].self <= self_s4[distance][lane].sample;
          choice_s5[distance][lane].self_good <= self_s4[distance][lane].good;
          choice_s5[distance][lane].self_corrected <= self_s4[distance][lane].corrected;
          choice_s5[distance][lane].good_neighbours <=
              2'(left_s4[distance][lane].good) + 2'(right_s4[distance][lane].good);
          choice_s5[distance][lane].single <= left_s4[distance][lane].good
              ? left_s4[distance][lane].sample : right_s4[distance][lane].sample;
          left_lin_s5[distance][lane] <= hdr_to_lin(left_s4[distance][lane].sample);
          right_lin_s5[distance][lane] <= hdr_to_lin(right_s4[distance][lane].sample);
        end
      end
    end
  end

  // STAGE 5, SUM
  choice_t [ROWS:1][LANES-1:0] choice_s6;
  sum_t [ROWS:1][LANES-1:0]    sum_s6;

  always_ff @(posedge clk) begin
    if (valid_pipe[5]) begin
      choice_s6 <= choice_s5;
      for (int unsigned distance = 1; distance <= ROWS; distance++) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          sum_s6[distance][lane] <= SUM_W'(left_lin_s5[distance][lane])
                                  + SUM_W'(right_lin_s5[distance][lane]);
        end
      end
    end
  end

  // STAGE 6, LEADING ONE OF THE HALF-SUM
  // The half-sum in u20.14 is the u20.6 sum shifted up by seven.
  choice_t [ROWS:1][LANES-1:0] choice_s7;
  sum_t    [ROWS:1][LANES-1:0] sum_s7;
  lead_t   [ROWS:1][LANES-1:0] lead_s7;

  always_ff @(posedge clk) begin
    if (valid_pipe[6]) begin
      choice_s7 <= choice_s6;
      for (int unsigned distance = 1; distance <= ROWS; distance++) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          sum_s7[distance][lane]  <= sum_s6[distance][lane];
          lead_s7[distance][lane] <= wide_lead({sum_s6[distance][lane], (GUARD_W - 1)'(0)});
        end
      end
    end
  end

  // STAGE 7, ROUND THE MEAN
  choice_t [ROWS:1][LANES-1:0] choice_s8;
  hdr_t [ROWS:1][LANES-1:0]    mean_s8;

  always_ff @(posedge clk) begin
    if (valid_pipe[7]) begin
      choice_s8 <= choice_s7;
      for (int unsigned distance = 1; distance <= ROWS; distance++) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          mean_s8[distance][lane] <= wide_round({sum_s7[distance][lane], (GUARD_W - 1)'(0)},
                                                lead_s7[distance][lane], CLS_CONCEALED);
        end
      end
    end
  end

  // STAGE 8, CHOOSE, MASK AND COUNT
  hdr_t       [ROWS:1][LANES-1:0] final_s8;
  px_events_t [ROWS:1][LANES-1:0] events_s8;
  count_t                         corrected_s8;
  count_t                         concealed_s8;
  count_t                         invalid_s8;

  always_comb begin
    corrected_s8 = '0;
    concealed_s8 = '0;
    invalid_s8   = '0;
    for (int unsigned distance = 1; distance <= ROWS; distance++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        choice_t choice;
        hdr_t    chosen;
        choice = choice_s8[distance][lane];
        if (choice.self_good) begin
          chosen = choice.self;
        end else if (choice.good_neighbours == 2'd2) begin
          chosen = mean_s8[distance][lane];
        end else if (choice.good_neighbours == 2'd1) begin
          chosen = '{
              cls: CLS_CONCEALED,
              exponent: choice.single.exponent,
              mantissa: choice.single.mantissa
          };
        end else begin
          chosen = '{cls: CLS_INVALID, exponent: '0, mantissa: '0};
        end

        events_s8[distance][lane].corrected = choice.self_good && choice.self_corrected;
        events_s8[distance][lane].concealed = !choice.self_good && choice.good_neighbours != '0;
        events_s8[distance][lane].invalid   = !choice.self_good && choice.good_neighbours == '0;
        if (!row_valid_pipe[8][distance]) begin
          chosen = '0;
          events_s8[distance][lane] = '0;
        end
        final_s8[distance][lane] = chosen;

        corrected_s8 += count_t'(events_s8[distance][lane].corrected);
        concealed_s8 += count_t'(events_s8[distance][lane].concealed);
        invalid_s8 += count_t'(events_s8[distance][lane].invalid);
      end
    end
  end

  // OUTPUT
  always_ff @(posedge clk) begin
    if (valid_pipe[8]) begin
      out_px[0] <= px_pipe[8];
      for (int unsigned distance = 1; distance <= ROWS; distance++) begin
        out_px[distance] <= final_s8[distance];
      end
      out_row_valid <= {row_valid_pipe[8], 1'b1};
      out_side      <= side_pipe[8];
    end
  end

  assign out_valid = valid_pipe[LAST_STAGE];

  // EVENTS
  // A beat can carry more events of one kind than an increment holds, so the excess waits in a
  // backlog and goes out in the following cycles.
  localparam int unsigned KINDS = 3;  // corrected, concealed, invalid

  count_t       [KINDS-1:0] counts_s9;
  backlog_t     [KINDS-1:0] backlog;
  event_count_t [KINDS-1:0] increments;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counts_s9 <= '0;
    end else if (clear || !valid_pipe[8]) begin
      counts_s9 <= '0;
    end else begin
      counts_s9 <= {corrected_s8, concealed_s8, invalid_s8};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backlog    <= '0;
      increments <= '0;
    end else if (clear) begin
      backlog    <= '0;
      increments <= '0;
    end else begin
      for (int unsigned kind = 0; kind < KINDS; kind++) begin
        logic [BACKLOG_W:0] total;
        logic [BACKLOG_W:0] remaining;
        total = {1'b0, backlog[kind]} + (BACKLOG_W + 1)'(counts_s9[kind]);
        if (total > (BACKLOG_W + 1)'(EVENT_MAX)) begin
          increments[kind] <= EVENT_MAX;
          remaining = total - (BACKLOG_W + 1)'(EVENT_MAX);
        end else begin
          increments[kind] <= event_count_t'(total);
          remaining = '0;
        end
        backlog[kind] <= remaining[BACKLOG_W] ? '1 : remaining[BACKLOG_W-1:0];
      end
    end
  end

  assign out_events.corrected = increments[2];
  assign out_events.concealed = increments[1];
  assign out_events.invalid   = increments[0];

endmodule
