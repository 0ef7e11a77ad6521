// Assertions bound into every da_line_store.
module da_line_store_checker #(
  parameter int unsigned ROWS       = 4,
  parameter int unsigned RAM_SEL_W  = (ROWS > 1) ? $clog2(ROWS) : 1,
  parameter int unsigned LAST_STAGE = da_pkg::LINE_STORE_LAT
) (
  input logic                                                     clk,
  input logic                                                     rst_n,
  input logic                                                     clear,
  input logic                                                     in_valid,
  input logic                                                     in_sof,
  input logic                                                     in_eol,
  input logic                                                     in_store,
  input da_pkg::frame_cfg_t                                       in_frame,
  input da_pkg::beat_idx_t                                        beat_now,
  input logic                  [RAM_SEL_W-1:0]                    write_ram,
  input logic                                                     valid_s1,
  input logic                  [ LAST_STAGE:2]                    valid_pipe,
  input logic                  [     ROWS-1:0]                    ram_read_s1,
  input logic                  [     ROWS-1:0]                    ram_write_s1,
  input logic                                                     seen_read_s1,
  input logic                                                     seen_write_s1,
  input logic                                                     seen_update_s3,
  input logic                                                     seen_full,
  input logic                                                     seen_lost_s3,
  input logic                  [       ROWS:1][da_pkg::LANES-1:0] count_corrected_s7,
  input logic                  [       ROWS:1][da_pkg::LANES-1:0] count_lost_s7,
  input logic                                                     out_valid,
  input da_pkg::tap_t          [       ROWS:0][da_pkg::LANES-1:0] out_tap,
  input logic                  [       ROWS:0]                    out_row_valid,
  input da_pkg::store_events_t                                    out_events
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || clear);

  // ONE ACCESS PER RAM AND CYCLE
  for (genvar ram = 0; ram < ROWS; ram++) begin : gen_ram
    assert property (disable iff (!rst_n) !(ram_read_s1[ram] && ram_write_s1[ram]))
    else $error("da_line_store %m: RAM %0d read and written in one cycle", ram);
  end

  assert property (disable iff (!rst_n) !(seen_read_s1 && seen_write_s1))
  else $error("da_line_store %m: seen RAM read and written in one cycle");

  // SEEN RECORDS, AT MOST TWO WAITING
  assert property (seen_update_s3 && seen_full |-> seen_write_s1)
  else $error("da_line_store %m: seen record lost");

  // ROWS OF AN EVEN NUMBER OF BEATS
  assert property (in_valid && in_eol |-> beat_now[0])
  else $error("da_line_store %m: row of odd length %0d", beat_now + 1);

  // The row end is known two beats ahead from the frame width.
  assert property (in_valid && in_eol |-> 32'(beat_now) + 1 == 32'(in_frame.width) / 2)
  else $error("da_line_store %m: row of %0d beats in a frame %0d wide", beat_now + 1,
                in_frame.width);

  assert property (in_valid && in_eol |-> beat_now >= 3)
  else $error("da_line_store %m: row of %0d beats, shorter than four", beat_now + 1);

  assert property (in_valid && !in_eol |-> 32'(beat_now) + 1 < da_pkg::MAX_BEATS)
  else $error("da_line_store %m: row longer than %0d beats", da_pkg::MAX_BEATS);

  // ONE STORE FLAG PER ROW
  logic row_store;

  always_ff @(posedge clk) begin
    if (in_valid) row_store <= in_store;
  end

  assert property (in_valid && !in_sof && beat_now != '0 |-> in_store == row_store)
  else $error("da_line_store %m: store flag changed within a row");


  // FIXED LATENCY
  assert property (in_valid |-> ##(da_pkg::LINE_STORE_LAT) out_valid)
  else $error("da_line_store %m: beat not out after %0d cycles", da_pkg::LINE_STORE_LAT);

  // ROWS THAT ARE NOT VALID COME OUT AS ZERO
  for (genvar row = 0; row <= ROWS; row++) begin : gen_row
    assert property (out_valid && !out_row_valid[row] |-> out_tap[row] == '0)
    else $error("da_line_store %m: tap of row %0d not zero where the row is not valid", row);
  end

  assert property (out_valid |-> out_row_valid[0])
  else $error("da_line_store %m: input row not valid");

  // EVENTS OF ONE BEAT, ONE CYCLE LATER
  assert property (out_events != '0 |-> $past(out_valid))
  else $error("da_line_store %m: events with no beat in the cycle before");

  assert property (32'(out_events.corrected) <= ROWS * da_pkg::LANES
                   && 32'(out_events.concealed) <= ROWS * da_pkg::LANES
                   && 32'(out_events.invalid) <= ROWS * da_pkg::LANES)
  else $error("da_line_store %m: more events than stored pixels of one beat");

  // EACH KIND COUNTED ONCE PER STORED PIXEL
  // A shadow of the seen bits follows every beat to the stage that counts. It is cleared where a
  // row overwrites its RAM and where a seen word read as all clear, which lets a pixel count again.
  localparam int unsigned COUNT_STAGE = LAST_STAGE - 1;

  da_pkg::beat_idx_t beat_pipe[COUNT_STAGE:1];
  logic [RAM_SEL_W-1:0] write_ram_pipe[COUNT_STAGE:1];
  logic [COUNT_STAGE:4] lost_pipe;
  logic [da_pkg::LANES-1:0] counted_corrected[ROWS][da_pkg::MAX_BEATS];
  logic [da_pkg::LANES-1:0] counted_lost[ROWS][da_pkg::MAX_BEATS];

  always_ff @(posedge clk) begin
    if (in_valid) begin
      beat_pipe[1]      <= beat_now;
      write_ram_pipe[1] <= write_ram;
    end
    if (valid_s1) begin
      beat_pipe[2]      <= beat_pipe[1];
      write_ram_pipe[2] <= write_ram_pipe[1];
    end
    for (int unsigned stage = 3; stage <= COUNT_STAGE; stage++) begin
      if (valid_pipe[stage-1]) begin
        beat_pipe[stage]      <= beat_pipe[stage-1];
        write_ram_pipe[stage] <= write_ram_pipe[stage-1];
      end
    end
    if (valid_pipe[3]) lost_pipe[4] <= seen_lost_s3;
    for (int unsigned stage = 5; stage <= COUNT_STAGE; stage++) begin
      if (valid_pipe[stage-1]) lost_pipe[stage] <= lost_pipe[stage-1];
    end
  end

  // Later assignments of one cycle win, so the clear of the word read as all clear comes first and
  // the clear of the RAM that the beat overwrites last.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || clear) begin
      for (int unsigned ram = 0; ram < ROWS; ram++) begin
        for (int unsigned beat = 0; beat < da_pkg::MAX_BEATS; beat++) begin
          counted_corrected[ram][beat] <= '0;
          counted_lost[ram][beat]      <= '0;
        end
      end
    end else if (valid_pipe[COUNT_STAGE]) begin
      int unsigned beat;
      int unsigned own_ram;
      logic        word_lost;
      beat = int'(beat_pipe[COUNT_STAGE]);
      own_ram = int'(write_ram_pipe[COUNT_STAGE]);
      word_lost = lost_pipe[COUNT_STAGE];
      if (word_lost) begin
        for (int unsigned ram = 0; ram < ROWS; ram++) begin
          counted_corrected[ram][beat] <= '0;
          counted_lost[ram][beat]      <= '0;
          if (beat + 1 < da_pkg::MAX_BEATS) begin
            counted_corrected[ram][beat+1] <= '0;
            counted_lost[ram][beat+1]      <= '0;
          end
        end
      end
      for (int unsigned distance = 1; distance <= ROWS; distance++) begin
        int unsigned ram;
        ram = (own_ram + ROWS - distance) % ROWS;
        for (int unsigned lane = 0; lane < da_pkg::LANES; lane++) begin
          if (count_corrected_s7[distance][lane]) begin
            assert (word_lost || !counted_corrected[ram][beat][lane])
            else
              $error(
                "da_line_store %m: beat %0d lane %0d, %0d rows up, corrected twice",
                beat,
                lane,
                distance
              );
            counted_corrected[ram][beat][lane] <= 1'b1;
          end
          if (count_lost_s7[distance][lane]) begin
            assert (word_lost || !counted_lost[ram][beat][lane])
            else
              $error(
                "da_line_store %m: beat %0d lane %0d, %0d rows up, lost twice", beat, lane, distance
              );
            counted_lost[ram][beat][lane] <= 1'b1;
          end
        end
      end
      counted_corrected[own_ram][beat] <= '0;
      counted_lost[own_ram][beat]      <= '0;
    end
  end

endmodule

bind da_line_store da_line_store_checker #(.ROWS(ROWS)) u_store_checker (.*);
