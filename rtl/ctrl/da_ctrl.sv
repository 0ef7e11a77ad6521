// Frame sequencer, commit tracking, stamps and abort controller.
module da_ctrl
  import da_pkg::*;
#(
    parameter int unsigned UNITS = 10
) (
    input logic clk,
    input logic rst_n,

    // REGISTER FILE
    input  logic              regs_ctrl_enable_write,
    input  logic              regs_ctrl_enable_data,
    input  logic              regs_ctrl_commit,
    input  logic [TABLES-1:0] regs_ctrl_written,
    input  logic              regs_ctrl_history_change,
    input  logic              regs_ctrl_fatal,
    output logic              ctrl_regs_enable,
    output logic              ctrl_regs_pending,
    output logic              ctrl_regs_busy,
    output logic [       1:0] ctrl_regs_in_flight,
    output logic              ctrl_regs_fill,
    output logic              ctrl_regs_take,
    output logic              ctrl_regs_ctx,
    output logic [TABLES-1:0] ctrl_regs_bank,
    output logic [      31:0] ctrl_regs_accepted,
    output logic              ctrl_regs_start_event,
    output logic              ctrl_regs_done_event,
    output logic [      31:0] ctrl_regs_abort_events,

    // UNITS
    input  logic               lsc_regs_init_done,
    input  logic               align_ctrl_frame_start,
    input  logic               align_ctrl_frame_accept,
    input  logic               out_ctrl_sof_passed,
    input  logic               out_ctrl_frame_done,
    input  logic               ref_ctrl_frame_done,
    input  logic   [UNITS-1:0] all_ctrl_idle,
    output logic               ctrl_all_abort,
    output logic               ctrl_align_enable,
    output logic               ctrl_align_hold_start,
    output stamp_t             ctrl_align_stamp,
    output logic   [      1:0] ctrl_lsc_bank_in_use,
    output logic               ctrl_ref_valid,
    output stamp_t             ctrl_ref_stamp
);

  localparam int unsigned ABORT_MIN_CYCLES = 16;
  localparam int unsigned ABORT_TIMER_W = $clog2(ABORT_MIN_CYCLES);
  localparam int unsigned MAX_IN_FLIGHT = 2;

  typedef logic [ABORT_TIMER_W-1:0] abort_timer_t;
  typedef logic [1:0] frame_count_t;

  // ENABLE
  logic enable_q;
  logic enable_next;
  logic enable_rise;
  logic enable_fall;

  assign enable_next = regs_ctrl_enable_write ? regs_ctrl_enable_data : enable_q;
  assign enable_rise = regs_ctrl_enable_write && regs_ctrl_enable_data && !enable_q;
  assign enable_fall = regs_ctrl_enable_write && !regs_ctrl_enable_data && enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else if (regs_ctrl_enable_write) begin
      enable_q <= regs_ctrl_enable_data;
    end
  end

  // ABORT
  logic abort_q;
  logic abort_start;
  logic abort_done;
  logic abort_next;
  abort_timer_t abort_timer_q;

  assign abort_start = !abort_q && (regs_ctrl_fatal || enable_fall);
  assign abort_done = abort_q && abort_timer_q == abort_timer_t'(ABORT_MIN_CYCLES - 1) &&
      &all_ctrl_idle;
  assign abort_next = abort_start || (abort_q && !abort_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= abort_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_timer_q <= '0;
    end else if (abort_start) begin
      abort_timer_q <= '0;
    end else if (abort_q && abort_timer_q != abort_timer_t'(ABORT_MIN_CYCLES - 1)) begin
      abort_timer_q <= abort_timer_q + 1'b1;
    end
  end

  // FRAME STARTS
  // A start during an abort is counted only while CTRL.enable is set, so
  // starts seen after a stop are neither counted nor aborted. The aligner
  // reports a start one cycle after its beat, so the gate is taken from that
  // cycle; a stop landing in between must not lose the start's count.
  logic start_seen;
  logic start_accepted;
  logic start_dropped;
  logic start_gate_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_gate_q <= 1'b0;
    end else begin
      start_gate_q <= ctrl_align_enable || (abort_q && enable_q && lsc_regs_init_done);
    end
  end

  assign start_seen = align_ctrl_frame_start && start_gate_q;
  assign start_accepted = align_ctrl_frame_start && align_ctrl_frame_accept;
  assign start_dropped = start_seen && !align_ctrl_frame_accept;

  // FRAME DONE
  // The output writer and the reference DMA each report every frame once, in
  // order, and either may run ahead of the other. Each side keeps a count of
  // the frames in flight it has finished, and the oldest frame ends once both
  // counts hold it. A pulse beyond the frames in flight is ignored.
  frame_count_t in_flight_q;
  frame_count_t out_done_q;
  frame_count_t ref_done_q;
  frame_count_t out_done_seen;
  frame_count_t ref_done_seen;
  logic frame_done;

  assign out_done_seen = out_done_q +
      frame_count_t'(out_ctrl_frame_done && out_done_q != in_flight_q);
  assign ref_done_seen = ref_done_q +
      frame_count_t'(ref_ctrl_frame_done && ref_done_q != in_flight_q);
  assign frame_done = out_done_seen != '0 && ref_done_seen != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_done_q <= '0;
      ref_done_q <= '0;
    end else if (abort_done) begin
      out_done_q <= '0;
      ref_done_q <= '0;
    end else begin
      out_done_q <= out_done_seen - frame_count_t'(frame_done);
      ref_done_q <= ref_done_seen - frame_count_t'(frame_done);
    end
  end

  // FRAMES IN FLIGHT
  // Entry 0 is the oldest frame, and an entry keeps only the frame's LSC bank.
  frame_count_t in_flight_next;
  frame_count_t in_flight_kept;
  logic [MAX_IN_FLIGHT-1:0] flight_bank_q;
  logic [MAX_IN_FLIGHT-1:0] flight_bank_next;
  stamp_t stamp;

  assign in_flight_kept = in_flight_q - frame_count_t'(frame_done);

  always_comb begin
    flight_bank_next = flight_bank_q;
    if (frame_done) begin
      flight_bank_next[0] = flight_bank_q[1];
    end
    if (start_accepted) begin
      flight_bank_next[in_flight_kept[0]] = stamp.bank[TBL_LSC];
    end
  end

  assign in_flight_next = abort_done ? '0 : in_flight_kept + frame_count_t'(start_accepted);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q   <= '0;
      flight_bank_q <= '0;
    end else begin
      in_flight_q   <= in_flight_next;
      flight_bank_q <= flight_bank_next;
    end
  end

  // DROPPED STARTS
  // Dropped starts end after the frames in flight, so they wait for the end
  // of the abort. The aligner reports a start beat of the abort's last cycle
  // one cycle later, so the abort events go out in the cycle after the abort
  // ends. The count wraps like the counter it feeds.
  logic [31:0] dropped_q;
  logic abort_ended_q;
  frame_count_t abort_in_flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q <= '0;
    end else if (abort_ended_q) begin
      dropped_q <= '0;
    end else if (start_dropped) begin
      dropped_q <= dropped_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_ended_q <= 1'b0;
      abort_in_flight_q <= '0;
    end else begin
      abort_ended_q <= abort_done;
      if (abort_done) begin
        abort_in_flight_q <= in_flight_kept;
      end
    end
  end

  // FRAME EVENTS
  assign ctrl_regs_start_event = start_seen;
  assign ctrl_regs_done_event = frame_done;
  assign ctrl_regs_abort_events = abort_ended_q ?
      32'(abort_in_flight_q) + dropped_q + 32'(start_dropped) : '0;

  // COMMIT
  logic pending_q;
  logic take;
  frame_count_t sof_wait_q;
  frame_count_t sof_wait_next;
  frame_count_t commit_wait_q;
  logic sof_passed;

  assign take = start_accepted && pending_q;
  assign sof_passed = out_ctrl_sof_passed && sof_wait_q != '0;
  assign sof_wait_next = abort_done ? '0 :
      sof_wait_q + frame_count_t'(start_accepted) - frame_count_t'(sof_passed);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (regs_ctrl_commit || take) begin
      pending_q <= regs_ctrl_commit;
    end
  end

  // Busy holds until the sof of the taking frame passes, counted over the
  // older frames whose sof is still on its way.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sof_wait_q <= '0;
      commit_wait_q <= '0;
    end else begin
      sof_wait_q <= sof_wait_next;
      if (abort_done) begin
        commit_wait_q <= '0;
      end else if (take) begin
        commit_wait_q <= sof_wait_next;
      end else if (sof_passed && commit_wait_q != '0) begin
        commit_wait_q <= commit_wait_q - 1'b1;
      end
    end
  end

  // CONTEXT, BANKS AND HISTORY
  logic ctx_q;
  logic [TABLES-1:0] bank_q;
  logic no_history_q;
  logic [31:0] accepted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_q <= 1'b1;
      bank_q <= '0;
      accepted_q <= '0;
    end else if (start_accepted) begin
      ctx_q <= stamp.ctx;
      bank_q <= stamp.bank;
      accepted_q <= accepted_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      no_history_q <= 1'b1;
    end else if (enable_rise || abort_done) begin
      no_history_q <= 1'b1;
    end else if (start_accepted) begin
      no_history_q <= 1'b0;
    end
  end

  // STAMP OF THE NEXT ACCEPTED START
  assign stamp.tag = accepted_q[FRAME_TAG_W-1:0];
  assign stamp.ctx = !ctx_q;
  assign stamp.bank = bank_q ^ ({TABLES{pending_q}} & regs_ctrl_written);
  assign stamp.no_history = no_history_q || (pending_q && regs_ctrl_history_change);
  assign ctrl_align_stamp = stamp;

  // REFERENCE DMA ANNOUNCEMENT
  // A start accepted as an abort begins is not announced, because that frame
  // is aborted and the reference DMA clears its frame queue anyway.
  logic ref_valid_q;
  stamp_t ref_stamp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_valid_q <= 1'b0;
    end else begin
      ref_valid_q <= start_accepted && !abort_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_stamp_q <= '0;
    end else if (start_accepted) begin
      ref_stamp_q <= stamp;
    end
  end

  assign ctrl_ref_valid = ref_valid_q;
  assign ctrl_ref_stamp = ref_stamp_q;

  // UNIT OUTPUTS
  logic align_enable_q;
  logic hold_start_q;
  logic [1:0] bank_in_use_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_enable_q <= 1'b0;
      hold_start_q   <= 1'b0;
      bank_in_use_q  <= '0;
    end else begin
      align_enable_q <= enable_next && lsc_regs_init_done && !abort_next;
      hold_start_q   <= in_flight_next == frame_count_t'(MAX_IN_FLIGHT);
      for (int unsigned bank = 0; bank < 2; bank++) begin
        bank_in_use_q[bank] <=
            (in_flight_next != '0 && flight_bank_next[0] == bank[0]) ||
            (in_flight_next == frame_count_t'(MAX_IN_FLIGHT) && flight_bank_next[1] == bank[0]);
      end
    end
  end

  assign ctrl_all_abort = abort_q;
  assign ctrl_align_enable = align_enable_q;
  assign ctrl_align_hold_start = hold_start_q;
  assign ctrl_lsc_bank_in_use = bank_in_use_q;

  // REGISTER FILE OUTPUTS
  assign ctrl_regs_enable = enable_q;
  assign ctrl_regs_pending = pending_q;
  assign ctrl_regs_busy = pending_q || commit_wait_q != '0;
  assign ctrl_regs_in_flight = in_flight_q;
  assign ctrl_regs_fill = start_accepted;
  assign ctrl_regs_take = take;
  assign ctrl_regs_ctx = ctx_q;
  assign ctrl_regs_bank = bank_q;
  assign ctrl_regs_accepted = accepted_q;

endmodule
