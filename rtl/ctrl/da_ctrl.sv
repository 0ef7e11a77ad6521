// Frame sequencer, commit tracking per camera, stamps and abort controller.
module da_ctrl
  import da_pkg::*;
#(
    parameter int unsigned UNITS = 11
) (
    input logic clk,
    input logic rst_n,

    // REGISTER FILE
    input  logic                                 regs_ctrl_enable_write,
    input  logic                                 regs_ctrl_enable_data,
    input  logic       [CAMERAS-1:0]             regs_ctrl_commit,
    input  logic       [CAMERAS-1:0][TABLES-1:0] regs_ctrl_written,
    input  logic       [CAMERAS-1:0]             regs_ctrl_history_change,
    input  logic       [CAMERAS-1:0]             regs_ctrl_tnr_enable,       // of the active sets
    input  logic       [CAMERAS-1:0]             regs_ctrl_shadow_ir_plane,
    input  logic       [CAMERAS-1:0]             regs_ctrl_active_ir_plane,
    input  logic                                 regs_ctrl_fatal,
    input  logic       [       31:0]             regs_ctrl_watchdog,
    input  logic       [       31:0]             regs_ctrl_abort_limit,
    output logic                                 ctrl_regs_enable,
    output logic       [CAMERAS-1:0]             ctrl_regs_pending,
    output logic       [CAMERAS-1:0]             ctrl_regs_busy,
    output logic       [        1:0]             ctrl_regs_in_flight,
    output logic                                 ctrl_regs_fill,
    output logic                                 ctrl_regs_take,
    output logic                                 ctrl_regs_camera,
    output logic                                 ctrl_regs_ctx,
    output logic       [CAMERAS-1:0][TABLES-1:0] ctrl_regs_bank,
    output logic       [       31:0]             ctrl_regs_accepted,
    output logic                                 ctrl_regs_start_event,
    output logic                                 ctrl_regs_done_event,
    output logic                                 ctrl_regs_oldest_camera,
    output logic       [       31:0]             ctrl_regs_abort_events,
    output logic                                 ctrl_regs_bus_hang,
    output fault_t                               ctrl_regs_watchdog_fault,
    output fault_t                               ctrl_regs_hang_fault,
    output logic       [CAMERAS-1:0]             ctrl_regs_results_valid,
    output logic       [CAMERAS-1:0][      31:0] ctrl_regs_result_frame,
    output plane_crc_t [CAMERAS-1:0]             ctrl_regs_crc,

    // UNITS
    input  logic                         lsc_regs_init_done,
    input  logic                         align_ctrl_frame_start,
    input  logic                         align_ctrl_frame_accept,
    input  logic                         align_ctrl_frame_camera,
    input  logic                         out_ctrl_sof_passed,
    input  logic                         out_ctrl_frame_done,
    input  logic                         ref_ctrl_frame_done,
    input  logic                         stats_ctrl_frame_done,
    input  plane_crc_t                   out_ctrl_crc,
    input  logic       [      UNITS-1:0] all_ctrl_idle,
    output logic                         ctrl_all_abort,
    output logic                         ctrl_align_enable,
    output logic                         ctrl_align_hold_start,
    output stamp_t     [    CAMERAS-1:0] ctrl_align_stamp,
    output logic       [TABLE_BANKS-1:0] ctrl_lsc_bank_in_use,
    output logic                         ctrl_ref_valid,
    output stamp_t                       ctrl_ref_stamp,
    output logic                         ctrl_ref_scrub,
    output logic                         ctrl_ref_scrub_buffer,
    output logic                         ctrl_stats_frame_done
);

  localparam int unsigned ABORT_MIN_CYCLES = 16;
  localparam int unsigned ABORT_TIMER_W = $clog2(ABORT_MIN_CYCLES);
  localparam int unsigned MAX_IN_FLIGHT = 2;

  typedef logic [ABORT_TIMER_W-1:0] abort_timer_t;
  typedef logic [1:0] frame_count_t;
  typedef logic [31:0] age_t;

  typedef struct packed {
    logic        camera;
    table_bank_t lsc_bank;  // physical bank, 2 * camera + bank
    logic [31:0] number;    // frame starts accepted before this one
    age_t        age;       // cycles since the accepted start
  } flight_t;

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
  logic hang_next;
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
      start_gate_q <= !hang_next &&
          (ctrl_align_enable || (abort_q && enable_q && lsc_regs_init_done));
    end
  end

  assign start_seen = align_ctrl_frame_start && start_gate_q;
  assign start_accepted = align_ctrl_frame_start && align_ctrl_frame_accept;
  assign start_dropped = start_seen && !align_ctrl_frame_accept;

  // FRAME DONE
  // The output writer, the reference DMA and the statistics unit each report
  // every frame once, in order, and any may run ahead of the others. Each side
  // keeps a count of the frames in flight it has finished, and the oldest frame
  // ends once all three counts hold it. A pulse beyond the frames in flight or
  // during an abort is ignored, because the abort ends every frame in flight.
  // This is the only place that drops a done pulse for an abort, so a unit's
  // pulse in the first cycle of an abort ends nothing.
  frame_count_t in_flight_q;
  frame_count_t out_done_q;
  frame_count_t ref_done_q;
  frame_count_t stats_done_q;
  frame_count_t out_done_seen;
  frame_count_t ref_done_seen;
  frame_count_t stats_done_seen;
  logic out_done_taken;
  logic frame_done;

  assign out_done_taken = out_ctrl_frame_done && !abort_q && out_done_q != in_flight_q;
  assign out_done_seen = out_done_q + frame_count_t'(out_done_taken);
  assign ref_done_seen = ref_done_q +
      frame_count_t'(ref_ctrl_frame_done && !abort_q && ref_done_q != in_flight_q);
  assign stats_done_seen = stats_done_q +
      frame_count_t'(stats_ctrl_frame_done && !abort_q && stats_done_q != in_flight_q);
  assign frame_done = out_done_seen != '0 && ref_done_seen != '0 && stats_done_seen != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_done_q   <= '0;
      ref_done_q   <= '0;
      stats_done_q <= '0;
    end else if (abort_done) begin
      out_done_q   <= '0;
      ref_done_q   <= '0;
      stats_done_q <= '0;
    end else begin
      out_done_q   <= out_done_seen - frame_count_t'(frame_done);
      ref_done_q   <= ref_done_seen - frame_count_t'(frame_done);
      stats_done_q <= stats_done_seen - frame_count_t'(frame_done);
    end
  end

  // CRC QUEUE
  // Entry i holds the CRCs of the i-th oldest frame that the output writer has
  // finished, so the queue holds out_done_q entries.
  plane_crc_t [MAX_IN_FLIGHT-1:0] crc_q;
  plane_crc_t [MAX_IN_FLIGHT-1:0] crc_seen;

  always_comb begin
    crc_seen = crc_q;
    if (out_done_taken) begin
      crc_seen[out_done_q[0]] = out_ctrl_crc;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= '0;
    end else if (out_done_taken || frame_done) begin
      crc_q[0] <= frame_done ? crc_seen[1] : crc_seen[0];
      crc_q[1] <= crc_seen[1];
    end
  end

  // FRAMES IN FLIGHT
  // Entry 0 is the oldest frame. An entry keeps the frame's LSC bank, its
  // frame number and its age.
  frame_count_t in_flight_next;
  frame_count_t in_flight_kept;
  flight_t [MAX_IN_FLIGHT-1:0] flight_q;
  flight_t [MAX_IN_FLIGHT-1:0] flight_next;
  logic [31:0] accepted_q;
  stamp_t [CAMERAS-1:0] stamps;
  stamp_t stamp;

  assign in_flight_kept = in_flight_q - frame_count_t'(frame_done);

  always_comb begin
    flight_next = flight_q;
    if (frame_done) begin
      flight_next[0] = flight_q[1];
    end
    for (int unsigned entry = 0; entry < MAX_IN_FLIGHT; entry++) begin
      if (frame_count_t'(entry) < in_flight_kept && flight_next[entry].age != '1) begin
        flight_next[entry].age = flight_next[entry].age + 1'b1;
      end
    end
    if (start_accepted) begin
      flight_next[in_flight_kept[0]].camera = stamp.camera;
      flight_next[in_flight_kept[0]].lsc_bank = {stamp.camera, stamp.bank[TBL_LSC]};
      flight_next[in_flight_kept[0]].number = accepted_q;
      flight_next[in_flight_kept[0]].age = age_t'(1);
    end
  end

  assign in_flight_next = abort_done ? '0 : in_flight_kept + frame_count_t'(start_accepted);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
      flight_q    <= '0;
    end else begin
      in_flight_q <= in_flight_next;
      flight_q    <= flight_next;
    end
  end

  // RESULTS OF THE LAST COMPLETED FRAME OF EACH CAMERA
  logic [CAMERAS-1:0] results_valid_q;
  logic [CAMERAS-1:0][31:0] result_frame_q;
  plane_crc_t [CAMERAS-1:0] result_crc_q;

  for (genvar camera = 0; camera < CAMERAS; camera++) begin : g_results
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        results_valid_q[camera] <= 1'b0;
        result_frame_q[camera]  <= '0;
        result_crc_q[camera]    <= '0;
      end else if (frame_done && flight_q[0].camera == camera[0]) begin
        results_valid_q[camera] <= 1'b1;
        result_frame_q[camera]  <= flight_q[0].number;
        result_crc_q[camera]    <= crc_seen[0];
      end
    end
  end

  // WATCHDOG
  // The oldest frame has the largest age, so the second entry matters only
  // when the oldest ends in this cycle. The fault is registered and held off
  // in the cycle of its own pulse, and the abort it starts follows, so it is
  // one pulse.
  logic watchdog_hit;
  logic watchdog_fault_q;

  assign watchdog_hit = regs_ctrl_watchdog != '0 && !abort_q && !watchdog_fault_q &&
      (frame_done ? in_flight_q == frame_count_t'(MAX_IN_FLIGHT) &&
                    flight_q[1].age >= regs_ctrl_watchdog :
                    in_flight_q != '0 && flight_q[0].age >= regs_ctrl_watchdog);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watchdog_fault_q <= 1'b0;
    end else begin
      watchdog_fault_q <= watchdog_hit;
    end
  end

  always_comb begin
    ctrl_regs_watchdog_fault = '0;
    ctrl_regs_watchdog_fault.valid = watchdog_fault_q;
    ctrl_regs_watchdog_fault.cause = CAUSE_WATCHDOG;
  end

  // BUS HANG
  // The abort age is 1 in the first cycle of the abort. Once the hang is set
  // only reset clears it, and the abort is left to complete if it can.
  age_t abort_age_q;
  logic hang_hit;
  logic bus_hang_q;
  logic hang_fault_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_age_q <= '0;
    end else if (abort_start) begin
      abort_age_q <= age_t'(1);
    end else if (abort_q && abort_age_q != '1) begin
      abort_age_q <= abort_age_q + 1'b1;
    end
  end

  assign hang_hit = abort_q && !abort_done && !bus_hang_q && regs_ctrl_abort_limit != '0 &&
      abort_age_q >= regs_ctrl_abort_limit;
  assign hang_next = bus_hang_q || hang_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_hang_q   <= 1'b0;
      hang_fault_q <= 1'b0;
    end else begin
      bus_hang_q   <= hang_next;
      hang_fault_q <= hang_hit;
    end
  end

  always_comb begin
    ctrl_regs_hang_fault = '0;
    ctrl_regs_hang_fault.valid = hang_fault_q;
    ctrl_regs_hang_fault.cause = CAUSE_BUS_HANG;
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
  // Each camera keeps its own request, and only a start of that camera takes it.
  logic [CAMERAS-1:0] pending_q;
  logic [CAMERAS-1:0] take_camera;
  logic take;
  frame_count_t sof_wait_q;
  frame_count_t sof_wait_next;
  frame_count_t [CAMERAS-1:0] commit_wait_q;
  logic sof_passed;

  assign take = start_accepted && pending_q[align_ctrl_frame_camera];
  assign take_camera = CAMERAS'(take) << align_ctrl_frame_camera;
  assign sof_passed = out_ctrl_sof_passed && sof_wait_q != '0;
  assign sof_wait_next = abort_done ? '0 :
      sof_wait_q + frame_count_t'(start_accepted) - frame_count_t'(sof_passed);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sof_wait_q <= '0;
    end else begin
      sof_wait_q <= sof_wait_next;
    end
  end

  // Busy holds until the sof of the taking frame passes, counted over the
  // older frames of either camera whose sof is still on its way.
  for (genvar camera = 0; camera < CAMERAS; camera++) begin : g_commit
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[camera] <= 1'b0;
      end else if (regs_ctrl_commit[camera] || take_camera[camera]) begin
        pending_q[camera] <= regs_ctrl_commit[camera];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        commit_wait_q[camera] <= '0;
      end else if (abort_done) begin
        commit_wait_q[camera] <= '0;
      end else if (take_camera[camera]) begin
        commit_wait_q[camera] <= sof_wait_next;
      end else if (sof_passed && commit_wait_q[camera] != '0) begin
        commit_wait_q[camera] <= commit_wait_q[camera] - 1'b1;
      end
    end
  end

  // CONTEXT AND FRAME NUMBER
  logic ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_q <= 1'b1;
      accepted_q <= '0;
    end else if (start_accepted) begin
      ctx_q <= stamp.ctx;
      accepted_q <= accepted_q + 1'b1;
    end
  end

  // BANKS, BUFFER SELECT AND HISTORY OF EACH CAMERA
  // The buffer select survives an abort, so a camera's next frame still reads
  // the buffer that its last accepted frame wrote.
  logic [CAMERAS-1:0] start_camera;
  logic [CAMERAS-1:0][TABLES-1:0] bank_q;
  logic [CAMERAS-1:0] select_q;
  logic [CAMERAS-1:0] no_history_q;

  assign start_camera = CAMERAS'(start_accepted) << align_ctrl_frame_camera;

  for (genvar camera = 0; camera < CAMERAS; camera++) begin : g_camera
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_q[camera]   <= '0;
        select_q[camera] <= 1'b0;
      end else if (start_camera[camera]) begin
        bank_q[camera]   <= stamps[camera].bank;
        select_q[camera] <= !select_q[camera];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        no_history_q[camera] <= 1'b1;
      end else if (enable_rise || abort_done) begin
        no_history_q[camera] <= 1'b1;
      end else if (start_camera[camera]) begin
        no_history_q[camera] <= 1'b0;
      end
    end

    // STAMP OF THE NEXT ACCEPTED START OF THIS CAMERA
    always_comb begin
      stamps[camera].camera = camera[0];
      stamps[camera].tag = accepted_q[FRAME_TAG_W-1:0];
      stamps[camera].ctx = !ctx_q;
      stamps[camera].bank = bank_q[camera] ^
          ({TABLES{pending_q[camera]}} & regs_ctrl_written[camera]);
      stamps[camera].ref_read = !select_q[camera];
      stamps[camera].ref_write = select_q[camera];
      stamps[camera].no_history = no_history_q[camera] ||
          (pending_q[camera] && regs_ctrl_history_change[camera]);
      stamps[camera].ir_plane = pending_q[camera] ? regs_ctrl_shadow_ir_plane[camera] :
          regs_ctrl_active_ir_plane[camera];
    end
  end

  assign stamp = stamps[align_ctrl_frame_camera];
  assign ctrl_align_stamp = stamps;

  // REFERENCE DMA ANNOUNCEMENT
  // A start accepted as an abort begins is not announced, because that frame
  // is aborted and the reference DMA clears its frame queue anyway.
  logic   ref_valid_q;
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

  // REST SCRUB
  // A start of camera c may sweep the other camera r when the frame before it
  // was also of c. The no-history flags double as "no accepted frame of the
  // camera since reset, enable or the end of an abort". A commit of r written
  // in the cycle of the start beat is already pending here, because the
  // aligner reports the start a cycle after its beat.
  logic last_camera_q;
  logic rest_camera;
  logic sweep_rest;
  logic ref_scrub_q;
  logic ref_scrub_buffer_q;

  assign rest_camera = !align_ctrl_frame_camera;
  assign sweep_rest = last_camera_q == align_ctrl_frame_camera &&
      !no_history_q[align_ctrl_frame_camera] && !no_history_q[rest_camera] &&
      regs_ctrl_tnr_enable[rest_camera] && !pending_q[rest_camera];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_camera_q <= 1'b0;
    end else if (start_accepted) begin
      last_camera_q <= align_ctrl_frame_camera;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_scrub_q <= 1'b0;
    end else begin
      ref_scrub_q <= start_accepted && !abort_next && sweep_rest;
    end
  end

  // Read buffer of the resting camera
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_scrub_buffer_q <= 1'b0;
    end else if (start_accepted) begin
      ref_scrub_buffer_q <= !select_q[rest_camera];
    end
  end

  assign ctrl_ref_scrub = ref_scrub_q;
  assign ctrl_ref_scrub_buffer = ref_scrub_buffer_q;

  // UNIT OUTPUTS
  logic align_enable_q;
  logic hold_start_q;
  logic [TABLE_BANKS-1:0] bank_in_use_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_enable_q <= 1'b0;
      hold_start_q   <= 1'b0;
      bank_in_use_q  <= '0;
    end else begin
      align_enable_q <= enable_next && lsc_regs_init_done && !abort_next && !hang_next;
      hold_start_q   <= in_flight_next == frame_count_t'(MAX_IN_FLIGHT);
      for (int unsigned bank = 0; bank < TABLE_BANKS; bank++) begin
        bank_in_use_q[bank] <=
            (in_flight_next != '0 && flight_next[0].lsc_bank == table_bank_t'(bank)) ||
            (in_flight_next == frame_count_t'(MAX_IN_FLIGHT) &&
             flight_next[1].lsc_bank == table_bank_t'(bank));
      end
    end
  end

  assign ctrl_all_abort = abort_q;
  assign ctrl_align_enable = align_enable_q;
  assign ctrl_align_hold_start = hold_start_q;
  assign ctrl_lsc_bank_in_use = bank_in_use_q;

  // The statistics unit flips its visible bank at the edge that ends the
  // frame-done cycle, together with the result registers, so this pulse
  // leaves without a flop.
  assign ctrl_stats_frame_done = frame_done;

  // REGISTER FILE OUTPUTS
  assign ctrl_regs_enable = enable_q;
  assign ctrl_regs_pending = pending_q;

  for (genvar camera = 0; camera < CAMERAS; camera++) begin : g_busy
    assign ctrl_regs_busy[camera] = pending_q[camera] || commit_wait_q[camera] != '0;
  end

  assign ctrl_regs_in_flight = in_flight_q;
  assign ctrl_regs_fill = start_accepted;
  assign ctrl_regs_take = take;
  assign ctrl_regs_camera = align_ctrl_frame_camera;
  assign ctrl_regs_ctx = ctx_q;
  assign ctrl_regs_bank = bank_q;
  assign ctrl_regs_accepted = accepted_q;
  assign ctrl_regs_oldest_camera = in_flight_q != '0 && flight_q[0].camera;
  assign ctrl_regs_bus_hang = bus_hang_q;
  assign ctrl_regs_results_valid = results_valid_q;
  assign ctrl_regs_result_frame = result_frame_q;
  assign ctrl_regs_crc = result_crc_q;

endmodule
