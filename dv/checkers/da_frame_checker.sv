// Frame accounting and abort checks on the frame sequencer.
module da_frame_checker
  import da_pkg::*;
#(
    parameter int unsigned UNITS = 11
) (
    input logic             clk,
    input logic             rst_n,
    input logic             align_ctrl_frame_start,
    input logic             align_ctrl_frame_accept,
    input logic             align_ctrl_frame_camera,
    input logic             out_ctrl_frame_done,
    input logic             ref_ctrl_frame_done,
    input logic             stats_ctrl_frame_done,
    input logic             ctrl_stats_frame_done,
    input logic [UNITS-1:0] all_ctrl_idle,
    input logic             ctrl_all_abort,
    input logic             ctrl_align_enable,
    input logic             ctrl_align_hold_start,
    input logic             ctrl_regs_start_event,
    input logic             ctrl_regs_done_event,
    input logic             ctrl_regs_oldest_camera,
    input logic [     31:0] ctrl_regs_abort_events,
    input logic [      1:0] ctrl_regs_in_flight,
    input logic [CAMERAS-1:0] ctrl_regs_pending,
    input logic             ctrl_regs_take,
    input logic [CAMERAS-1:0] ctrl_regs_busy,
    input stamp_t [CAMERAS-1:0] ctrl_align_stamp,
    input logic             ctrl_regs_bus_hang,
    input fault_t           ctrl_regs_watchdog_fault,
    input fault_t           ctrl_regs_hang_fault,
    input logic             ctrl_ref_valid,
    input logic [     31:0] regs_ctrl_watchdog
);

  localparam int unsigned ABORT_MIN_CYCLES = 16;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // OPEN FRAMES
  // Starts counted but not yet ended, from the event outputs, and the same
  // split into accepted and dropped starts, from the aligner's pulses.
  logic start_accepted;
  logic start_dropped;
  logic abort_before_q;
  logic abort_fell;
  logic [31:0] open_q;
  logic [31:0] accepted_open_q;
  logic [31:0] dropped_open_q;

  assign start_accepted = align_ctrl_frame_start && align_ctrl_frame_accept;
  assign start_dropped = ctrl_regs_start_event && !align_ctrl_frame_accept;
  assign abort_fell = abort_before_q && !ctrl_all_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_before_q <= 1'b0;
      open_q <= '0;
      accepted_open_q <= '0;
      dropped_open_q <= '0;
    end else begin
      abort_before_q <= ctrl_all_abort;
      open_q <= open_q + 32'(ctrl_regs_start_event) - 32'(ctrl_regs_done_event) -
          ctrl_regs_abort_events;
      if (abort_fell) begin
        accepted_open_q <= 32'(start_accepted);
        dropped_open_q  <= '0;
      end else begin
        accepted_open_q <= accepted_open_q + 32'(start_accepted) - 32'(ctrl_regs_done_event);
        dropped_open_q  <= dropped_open_q + 32'(start_dropped);
      end
    end
  end

  // EVERY START ENDS ONCE, IN ORDER
  a_all_ended_after_abort :
  assert property (abort_fell |=> open_q == '0)
  else $error("%0d frame starts still open after the abort", open_q);

  a_open_matches :
  assert property (!ctrl_all_abort && !abort_fell |-> open_q == accepted_open_q + dropped_open_q)
  else $error("frame events out of step with frame starts");

  a_abort_events_at_end :
  assert property (ctrl_regs_abort_events != '0 |-> abort_fell)
  else $error("frame-abort events outside the end of an abort");

  a_done_needs_frame :
  assert property (out_ctrl_frame_done |-> accepted_open_q != '0 && !abort_fell)
  else $error("frame done with no accepted frame open");

  a_ref_done_needs_frame :
  assert property (ref_ctrl_frame_done |-> accepted_open_q != '0 && !abort_fell)
  else $error("reference frame done with no accepted frame open");

  a_stats_done_needs_frame :
  assert property (stats_ctrl_frame_done |-> accepted_open_q != '0 && !abort_fell)
  else $error("statistics frame done with no accepted frame open");

  a_stats_pulse_at_done :
  assert property (ctrl_stats_frame_done == ctrl_regs_done_event)
  else $error("statistics frame-done pulse apart from the frame-done event");

  a_accept_after_drop :
  assert property (start_accepted && !abort_fell |-> dropped_open_q == '0)
  else $error("frame accepted behind a dropped start");

  // A start dropped in the last cycle of an abort is reported as it ends.
  a_drop_aborts :
  assert property (start_dropped && !ctrl_all_abort && !abort_fell |-> ##[1:4] ctrl_all_abort)
  else $error("dropped frame start without an abort");

  // REFERENCE ANNOUNCEMENTS
  a_announce_accepted :
  assert property (ctrl_ref_valid |-> $past(start_accepted) && !ctrl_all_abort)
  else $error("reference announcement without an accepted start");

  a_accepted_announced :
  assert property (start_accepted |=> ctrl_ref_valid || ctrl_all_abort)
  else $error("accepted start not announced to the reference DMA");

  // FRAMES IN FLIGHT
  a_in_flight_limit :
  assert property (ctrl_regs_in_flight <= 2'd2)
  else $error("%0d frames in flight", ctrl_regs_in_flight);

  a_hold_at_limit :
  assert property (ctrl_align_hold_start == (ctrl_regs_in_flight == 2'd2))
  else $error("hold_start does not match the frames in flight");

  // The aligner reports a start in the cycle after its beat.
  a_no_accept_on_hold :
  assert property (start_accepted |-> $past(!ctrl_align_hold_start && ctrl_align_enable))
  else $error("frame accepted while held or disabled");

  // ABORT
  a_abort_minimum :
  assert property ($rose(ctrl_all_abort) |-> ctrl_all_abort [* ABORT_MIN_CYCLES])
  else $error("abort shorter than %0d cycles", ABORT_MIN_CYCLES);

  a_abort_until_idle :
  assert property (abort_fell |-> $past(&all_ctrl_idle))
  else $error("abort dropped before every unit was idle");

  a_no_enable_in_abort :
  assert property (ctrl_all_abort |-> !ctrl_align_enable)
  else $error("aligner enabled during an abort");

  // BUS HANG
  a_hang_sticky :
  assert property (ctrl_regs_bus_hang |=> ctrl_regs_bus_hang)
  else $error("bus hang cleared without reset");

  a_hang_in_abort :
  assert property ($rose(ctrl_regs_bus_hang) |-> $past(ctrl_all_abort))
  else $error("bus hang outside an abort");

  a_no_enable_in_hang :
  assert property (ctrl_regs_bus_hang |-> !ctrl_align_enable)
  else $error("aligner enabled during a bus hang");

  a_no_start_counted_in_hang :
  assert property (ctrl_regs_bus_hang |-> !ctrl_regs_start_event)
  else $error("frame start counted during a bus hang");

  // WATCHDOG AND HANG FAULTS
  a_watchdog_one_pulse :
  assert property (ctrl_regs_watchdog_fault.valid |=> !ctrl_regs_watchdog_fault.valid)
  else $error("watchdog fault longer than one cycle");

  a_watchdog_needs_frame :
  assert property (ctrl_regs_watchdog_fault.valid |-> $past(
      ctrl_regs_in_flight != '0 && !ctrl_all_abort
  ))
  else $error("watchdog fault with no frame in flight or during an abort");

  a_hang_fault_with_flag :
  assert property (ctrl_regs_hang_fault.valid == $rose(ctrl_regs_bus_hang))
  else $error("bus hang fault apart from the rise of the hang flag");

  // EVERY ACCEPTED FRAME ENDS WITHIN A BOUND
  // With the watchdog set, the oldest accepted frame ends, or an abort
  // starts, by the cycle after its age reaches the limit plus the fault and
  // log stages. Frames started before the last change of the limit are left
  // out, because a lowered limit fires from the write instead. The cycle in
  // which a new limit first shows is left out too, because limit_changed only
  // records it at the end of that cycle.
  localparam int unsigned WATCHDOG_STAGES = 3;

  longint unsigned cycle;
  longint unsigned limit_changed;
  longint unsigned accepted_at[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle         <= 0;
      limit_changed <= 0;
      accepted_at.delete();
    end else begin
      cycle <= cycle + 1;
      if (regs_ctrl_watchdog != $past(regs_ctrl_watchdog)) limit_changed <= cycle;
      if (abort_fell) begin
        accepted_at.delete();
      end else if (ctrl_regs_done_event && accepted_at.size() != 0) begin
        void'(accepted_at.pop_front());
      end
      if (start_accepted) accepted_at.push_back(cycle);
    end
  end

  a_frame_ends_in_time :
  assert property (!ctrl_all_abort && !abort_fell && regs_ctrl_watchdog != '0
                   && regs_ctrl_watchdog == $past(regs_ctrl_watchdog)
                   && accepted_at.size() != 0
                   && accepted_at[0] > limit_changed
                   |-> cycle - accepted_at[0] <= 64'(regs_ctrl_watchdog) + WATCHDOG_STAGES)
  else $error("frame accepted in cycle %0d neither done nor aborted by cycle %0d",
              accepted_at[0], cycle);

  // CAMERA OF EVERY OPEN FRAME
  // The cameras of the accepted frames still open, oldest first. Every frame
  // of either camera leaves once, in a frame-done event that the sequencer
  // gives to that camera, or in the abort.
  logic camera_open[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      camera_open.delete();
    end else begin
      if (abort_fell) begin
        camera_open.delete();
      end else if (ctrl_regs_done_event && camera_open.size() != 0) begin
        void'(camera_open.pop_front());
      end
      if (start_accepted) camera_open.push_back(align_ctrl_frame_camera);
    end
  end

  a_camera_count :
  assert property (32'(camera_open.size()) == accepted_open_q)
  else $error("%0d frames of known camera open, %0d accepted", camera_open.size(),
              accepted_open_q);

  a_done_own_camera :
  assert property (ctrl_regs_done_event |-> camera_open.size() != 0 &&
                   ctrl_regs_oldest_camera == camera_open[0])
  else $error("frame-done event given to the other camera");

  // COMMIT, BUFFER SELECT AND STAMP OF EACH CAMERA
  logic [CAMERAS-1:0] start_camera;

  assign start_camera = CAMERAS'(start_accepted) << align_ctrl_frame_camera;

  for (genvar camera = 0; camera < CAMERAS; camera++) begin : g_camera

    a_pending_until_taken :
    assert property (ctrl_regs_pending[camera] && !(ctrl_regs_take && start_camera[camera])
                     |=> ctrl_regs_pending[camera])
    else $error("pending commit of camera %0d lost without its own frame start", camera);

    a_taken_by_own_start :
    assert property ($fell(ctrl_regs_pending[camera]) |-> $past(start_camera[camera] && ctrl_regs_take))
    else $error("commit of camera %0d taken by a start of the other camera", camera);

    a_pending_is_busy :
    assert property (ctrl_regs_pending[camera] |-> ctrl_regs_busy[camera])
    else $error("commit of camera %0d pending while not busy", camera);

    a_select_own_start :
    assert property ($changed(ctrl_align_stamp[camera].ref_write) |-> $past(start_camera[camera]))
    else $error("buffer select of camera %0d toggled without its own frame start", camera);

    a_select_toggles :
    assert property (start_camera[camera] |=> $changed(ctrl_align_stamp[camera].ref_write))
    else $error("buffer select of camera %0d kept at its frame start", camera);

    a_buffers_differ :
    assert property (ctrl_align_stamp[camera].ref_read != ctrl_align_stamp[camera].ref_write)
    else $error("camera %0d reads the buffer it writes", camera);

    a_stamp_camera :
    assert property (ctrl_align_stamp[camera].camera == camera[0])
    else $error("stamp of camera %0d names the other camera", camera);
  end

endmodule

bind da_ctrl da_frame_checker #(
    .UNITS(UNITS)
) u_frame_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .align_ctrl_frame_start (align_ctrl_frame_start),
    .align_ctrl_frame_accept(align_ctrl_frame_accept),
    .align_ctrl_frame_camera(align_ctrl_frame_camera),
    .out_ctrl_frame_done    (out_ctrl_frame_done),
    .ref_ctrl_frame_done    (ref_ctrl_frame_done),
    .stats_ctrl_frame_done  (stats_ctrl_frame_done),
    .ctrl_stats_frame_done  (ctrl_stats_frame_done),
    .all_ctrl_idle          (all_ctrl_idle),
    .ctrl_all_abort         (ctrl_all_abort),
    .ctrl_align_enable      (ctrl_align_enable),
    .ctrl_align_hold_start  (ctrl_align_hold_start),
    .ctrl_regs_start_event  (ctrl_regs_start_event),
    .ctrl_regs_done_event   (ctrl_regs_done_event),
    .ctrl_regs_oldest_camera(ctrl_regs_oldest_camera),
    .ctrl_regs_abort_events (ctrl_regs_abort_events),
    .ctrl_regs_in_flight    (ctrl_regs_in_flight),
    .ctrl_regs_pending      (ctrl_regs_pending),
    .ctrl_regs_take         (ctrl_regs_take),
    .ctrl_regs_busy         (ctrl_regs_busy),
    .ctrl_align_stamp       (ctrl_align_stamp),
    .ctrl_regs_bus_hang     (ctrl_regs_bus_hang),
    .ctrl_regs_watchdog_fault(ctrl_regs_watchdog_fault),
    .ctrl_regs_hang_fault   (ctrl_regs_hang_fault),
    .ctrl_ref_valid         (ctrl_ref_valid),
    .regs_ctrl_watchdog     (regs_ctrl_watchdog)
);
