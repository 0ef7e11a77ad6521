// Assertions bound into every da_line_store.
module da_line_store_checker #(
  parameter int unsigned ROWS = 4
) (
  input logic                                                clk,
  input logic                                                rst_n,
  input logic                                                clear,
  input logic                                                in_valid,
  input logic                                                in_sof,
  input logic                                                in_eol,
  input logic                                                in_store,
  input da_pkg::beat_idx_t                                   beat_now,
  input logic                  [ROWS-1:0]                    ram_read_s1,
  input logic                  [ROWS-1:0]                    ram_write_s1,
  input logic                                                seen_read_s1,
  input logic                                                seen_write_s1,
  input logic                                                seen_update_s3,
  input logic                                                seen_full,
  input logic                                                out_valid,
  input da_pkg::tap_t          [  ROWS:0][da_pkg::LANES-1:0] out_tap,
  input logic                  [  ROWS:0]                    out_row_valid,
  input da_pkg::store_events_t                               out_events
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

endmodule

bind da_line_store da_line_store_checker #(.ROWS(ROWS)) u_store_checker (.*);
