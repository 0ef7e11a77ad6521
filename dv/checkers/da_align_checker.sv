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
  input logic                        align_ctrl_frame_camera,
  input logic                        align_ctrl_frame_accept,
  input fault_t                      align_ctrl_fault,
  input logic                        align_fe_valid,
  input raw_beat_t                  align_fe_beat,
  input logic                        fe_align_ready,
  input slot_mask_t                  pool_slot_read,
  input slot_mask_t                  pool_slot_write,
  input slot_mask_t                  pool_free_mask,
  input logic                        pool_reserve_valid,
  input slot_count_t [EXPOSURES-1:0] pool_queue_count,
  input logic                        pool_read_held,
  input logic                        read_pool_four
);

  int unsigned free_count;
  int unsigned held_count;

  assign free_count = $countones(pool_free_mask) + 32'(pool_reserve_valid);
  // A readout holds one slot per exposure of its frame, whose mode stays put until the last read.
  always_comb begin
    held_count = pool_read_held ? (read_pool_four ? 4 : 3) : 0;
    for (int unsigned e = 0; e < EXPOSURES; e++) held_count += 32'(pool_queue_count[e]);
  end

  // NO SLOT READ AND WRITTEN IN ONE CYCLE
  assert property (@(posedge clk) disable iff (!rst_n) (pool_slot_read & pool_slot_write) == '0)
  else
    $error("da_align: slot read and written in one cycle (%h)", pool_slot_read & pool_slot_write);

  // OUTPUT HELD UNTIL READY
  // An abort empties the skid buffer, so a beat waiting in that cycle may go.
  logic       out_waiting;
  raw_beat_t out_before;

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

  assert property (@(posedge clk) disable iff (!rst_n)
    align_ctrl_frame_camera |-> align_ctrl_frame_start)
  else $error("da_align: frame camera without a frame start");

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
  .USER_W(da_pkg::TUSER_W)
) u_axis_checker (
  .clk   (clk),
  .rst_n (rst_n),
  .tdata (s_axis_tdata),
  .tuser (s_axis_tuser),
  .tlast (s_axis_tlast),
  .tvalid(s_axis_tvalid),
  .tready(s_axis_tready)
);

// Slot ownership in the aligner's pool against a model of reservation, queues and readout.
module da_align_pool_checker
  import da_pkg::*;
  import da_align_pkg::*;
(
  input logic        clk,
  input logic        rst_n,
  input logic        ctrl_all_abort,
  input logic        refill,
  input slot_t       first_free,
  input logic        take_start,
  input pool_write_t check_pool_write,
  input logic        read_pool_four,
  input logic        read_pool_start,
  input logic        read_pool_release,
  input slot_mask_t  head_mask,
  input slot_mask_t  free_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || ctrl_all_abort);

  // OWNERS
  // A slot is free, the reservation, queued behind the earlier lines of its
  // exposure, or being read, and it moves on only by the pool's own events.
  // A readout of a three-exposure line leaves the exposure 3 queue alone.
  logic        reserved_valid;
  slot_t       reserved;
  slot_t       queued[EXPOSURES][$];
  slot_mask_t  reading;
  slot_mask_t  owned;
  slot_mask_t  heads;

  logic [EXPOSURES-1:0] needed;

  assign needed = {read_pool_four, {(EXPOSURES - 1) {1'b1}}};

  always_comb begin
    owned = reading;
    heads = '0;
    if (reserved_valid) owned |= slot_onehot(reserved);
    for (int unsigned e = 0; e < EXPOSURES; e++) begin
      foreach (queued[e][index]) owned |= slot_onehot(queued[e][index]);
      if (queued[e].size() != 0 && needed[e]) heads |= slot_onehot(queued[e][0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || ctrl_all_abort) begin
      reserved_valid <= 1'b1;
      reserved       <= '0;
      reading        <= '0;
      for (int unsigned e = 0; e < EXPOSURES; e++) queued[e].delete();
    end else begin
      if (read_pool_start) begin
        reading <= heads;
        for (int unsigned e = 0; e < EXPOSURES; e++) begin
          if (queued[e].size() != 0 && needed[e]) void'(queued[e].pop_front());
        end
      end else if (read_pool_release) begin
        reading <= '0;
      end
      if (take_start) queued[check_pool_write.exposure].push_back(reserved);
      if (refill) begin
        reserved_valid <= 1'b1;
        reserved       <= first_free;
      end else if (take_start) begin
        reserved_valid <= 1'b0;
      end
    end
  end

  a_handed_out_once :
  assert property (refill |-> !owned[first_free])
  else $error("da_align: slot %0d handed out while still owned", first_free);

  a_free_is_unowned :
  assert property (free_q == ~owned)
  else $error("da_align: free mask %h, owned slots %h", free_q, owned);

  a_start_on_reservation :
  assert property (take_start |-> reserved_valid)
  else $error("da_align: line started with no slot reserved");

  a_read_oldest_lines :
  assert property (read_pool_start |-> head_mask == heads)
  else $error("da_align: readout of slots %h, oldest lines in %h", head_mask, heads);

  a_read_whole_line :
  assert property (read_pool_start |-> $countones(heads) == (read_pool_four ? 4 : 3))
  else $error("da_align: readout started on %0d exposures", $countones(heads));

endmodule

bind da_align_pool da_align_pool_checker u_pool_checker (
  .clk              (clk),
  .rst_n            (rst_n),
  .ctrl_all_abort   (ctrl_all_abort),
  .refill           (refill),
  .first_free       (first_free),
  .take_start       (take_start),
  .check_pool_write (check_pool_write),
  .read_pool_four   (read_pool_four),
  .read_pool_start  (read_pool_start),
  .read_pool_release(read_pool_release),
  .head_mask        (head_mask),
  .free_q           (free_q)
);
