// Assertions bound into da_align: slot access, output handshake, pool occupancy.
module da_align_checker
  import da_pkg::*;
  import da_align_pkg::*;
(
  input logic                        clk,
  input logic                        rst_n,
  input logic                        ctrl_all_abort,
  input logic                        s_axis_tready,
  input logic                        align_ctrl_frame_start,
  input logic                        align_ctrl_frame_accept,
  input fault_t                      align_ctrl_fault,
  input logic                        align_fe_valid,
  input raw3_beat_t                  align_fe_beat,
  input logic                        fe_align_ready,
  input slot_mask_t                  pool_slot_read,
  input slot_mask_t                  pool_slot_write,
  input slot_mask_t                  pool_free_mask,
  input logic                        pool_reserve_valid,
  input slot_count_t [EXPOSURES-1:0] pool_queue_count,
  input logic                        pool_read_held
);

  int unsigned free_count;
  int unsigned held_count;

  assign free_count = $countones(pool_free_mask) + 32'(pool_reserve_valid);
  assign held_count = 32'(pool_queue_count[0]) + 32'(pool_queue_count[1])
                      + 32'(pool_queue_count[2]) + (pool_read_held ? 32'(EXPOSURES) : 0);

  // NO SLOT READ AND WRITTEN IN ONE CYCLE
  assert property (@(posedge clk) disable iff (!rst_n) (pool_slot_read & pool_slot_write) == '0)
  else
    $error("da_align: slot read and written in one cycle (%h)", pool_slot_read & pool_slot_write);

  // OUTPUT HELD UNTIL READY
  // An abort empties the skid buffer, so a beat waiting in that cycle may go.
  logic       out_waiting;
  raw3_beat_t out_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_waiting <= 1'b0;
    end else begin
      out_waiting <= align_fe_valid && !fe_align_ready && !ctrl_all_abort;
    end
  end

  always_ff @(posedge clk) begin
    out_before <= align_fe_beat;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    out_waiting |-> align_fe_valid && align_fe_beat == out_before)
  else $error("da_align: output beat dropped or changed before ready");

  // FREE LIST BOUNDS
  assert property (@(posedge clk) disable iff (!rst_n) free_count <= SLOTS)
  else $error("da_align: %0d free slots", free_count);

  // Every slot is free, reserved, queued or being read, exactly once.
  assert property (@(posedge clk) disable iff (!rst_n) free_count + held_count == SLOTS)
  else $error("da_align: %0d free and %0d held slots", free_count, held_count);

  // FRAME START PULSES
  assert property (@(posedge clk) disable iff (!rst_n)
    align_ctrl_frame_accept |-> align_ctrl_frame_start && !align_ctrl_fault.valid)
  else $error("da_align: accept without a clean frame start");

  // READY DURING ABORT
  logic abort_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_seen <= 1'b0;
    end else begin
      abort_seen <= ctrl_all_abort;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) abort_seen |-> s_axis_tready)
  else $error("da_align: tready low during abort");

endmodule

bind da_align da_align_checker u_align_checker (.*);

bind da_align da_axis_checker #(
  .DATA_W(32),
  .USER_W(3)
) u_axis_checker (
  .clk   (clk),
  .rst_n (rst_n),
  .tdata (s_axis_tdata),
  .tuser (s_axis_tuser),
  .tlast (s_axis_tlast),
  .tvalid(s_axis_tvalid),
  .tready(s_axis_tready)
);
