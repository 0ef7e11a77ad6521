// The frame sequencer with two cameras, a short watchdog, free unit pulses and units that go idle in an abort.
module ctrl_proof
  import da_pkg::*;
#(
    parameter int unsigned UNITS    = 11,
    parameter int unsigned WATCHDOG = 4,
    parameter int unsigned IDLE_BY  = 20   // abort cycles after which every unit is idle
) (
    input logic              clk,
    input logic              rst_n,
    input logic                             regs_ctrl_enable_write,
    input logic                             regs_ctrl_enable_data,
    input logic [CAMERAS-1:0]               regs_ctrl_commit,
    input logic [CAMERAS-1:0][TABLES-1:0]   regs_ctrl_written,
    input logic [CAMERAS-1:0]               regs_ctrl_history_change,
    input logic [CAMERAS-1:0]               regs_ctrl_tnr_enable,
    input logic              regs_ctrl_fatal,
    input logic              lsc_regs_init_done,
    input logic              align_ctrl_frame_start,
    input logic              align_ctrl_frame_accept,
    input logic              align_ctrl_frame_camera,
    input logic              out_ctrl_sof_passed,
    input logic              out_ctrl_frame_done,
    input logic              ref_ctrl_frame_done,
    input logic              stats_ctrl_frame_done,
    input logic [UNITS-1:0]  all_ctrl_idle,
    input logic              track          // the start accepted now is tracked
);

  localparam int unsigned OPEN_W = 6;
  localparam int unsigned AGE_W = 6;
  localparam int unsigned END_BOUND = WATCHDOG + IDLE_BY + 4;  // accepted start to its event

  typedef logic [OPEN_W-1:0] open_t;
  typedef logic [AGE_W-1:0] age_t;

  logic                           ctrl_regs_enable;
  logic [CAMERAS-1:0]             ctrl_regs_pending;
  logic [CAMERAS-1:0]             ctrl_regs_busy;
  logic [       1:0]              ctrl_regs_in_flight;
  logic                           ctrl_regs_fill;
  logic                           ctrl_regs_take;
  logic                           ctrl_regs_camera;
  logic                           ctrl_regs_ctx;
  logic [CAMERAS-1:0][TABLES-1:0] ctrl_regs_bank;
  logic [      31:0]              ctrl_regs_accepted;
  logic                           ctrl_regs_start_event;
  logic                           ctrl_regs_done_event;
  logic                           ctrl_regs_oldest_camera;
  logic [      31:0]              ctrl_regs_abort_events;
  logic                           ctrl_regs_bus_hang;
  fault_t                         ctrl_regs_watchdog_fault;
  fault_t                         ctrl_regs_hang_fault;
  logic [CAMERAS-1:0]             ctrl_regs_results_valid;
  logic [CAMERAS-1:0][31:0]       ctrl_regs_result_frame;
  plane_crc_t [CAMERAS-1:0]       ctrl_regs_crc;
  logic                           ctrl_all_abort;
  logic                           ctrl_align_enable;
  logic                           ctrl_align_hold_start;
  stamp_t [CAMERAS-1:0]           ctrl_align_stamp;
  logic [TABLE_BANKS-1:0]         ctrl_lsc_bank_in_use;
  logic              ctrl_ref_valid;
  stamp_t            ctrl_ref_stamp;
  logic              ctrl_ref_scrub;
  logic              ctrl_ref_scrub_buffer;
  logic              ctrl_stats_frame_done;

  da_ctrl #(
      .UNITS(UNITS)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_ctrl_enable_write  (regs_ctrl_enable_write),
      .regs_ctrl_enable_data   (regs_ctrl_enable_data),
      .regs_ctrl_commit        (regs_ctrl_commit),
      .regs_ctrl_written       (regs_ctrl_written),
      .regs_ctrl_history_change(regs_ctrl_history_change),
      .regs_ctrl_tnr_enable    (regs_ctrl_tnr_enable),
      .regs_ctrl_fatal         (regs_ctrl_fatal),
      .regs_ctrl_watchdog      (32'(WATCHDOG)),
      .regs_ctrl_abort_limit   ('0),
      .ctrl_regs_enable        (ctrl_regs_enable),
      .ctrl_regs_pending       (ctrl_regs_pending),
      .ctrl_regs_busy          (ctrl_regs_busy),
      .ctrl_regs_in_flight     (ctrl_regs_in_flight),
      .ctrl_regs_fill          (ctrl_regs_fill),
      .ctrl_regs_take          (ctrl_regs_take),
      .ctrl_regs_camera        (ctrl_regs_camera),
      .ctrl_regs_ctx           (ctrl_regs_ctx),
      .ctrl_regs_bank          (ctrl_regs_bank),
      .ctrl_regs_accepted      (ctrl_regs_accepted),
      .ctrl_regs_start_event   (ctrl_regs_start_event),
      .ctrl_regs_done_event    (ctrl_regs_done_event),
      .ctrl_regs_oldest_camera (ctrl_regs_oldest_camera),
      .ctrl_regs_abort_events  (ctrl_regs_abort_events),
      .ctrl_regs_bus_hang      (ctrl_regs_bus_hang),
      .ctrl_regs_watchdog_fault(ctrl_regs_watchdog_fault),
      .ctrl_regs_hang_fault    (ctrl_regs_hang_fault),
      .ctrl_regs_results_valid (ctrl_regs_results_valid),
      .ctrl_regs_result_frame  (ctrl_regs_result_frame),
      .ctrl_regs_crc           (ctrl_regs_crc),
      .lsc_regs_init_done      (lsc_regs_init_done),
      .align_ctrl_frame_start  (align_ctrl_frame_start),
      .align_ctrl_frame_accept (align_ctrl_frame_accept),
      .align_ctrl_frame_camera (align_ctrl_frame_camera),
      .out_ctrl_sof_passed     (out_ctrl_sof_passed),
      .out_ctrl_frame_done     (out_ctrl_frame_done),
      .ref_ctrl_frame_done     (ref_ctrl_frame_done),
      .stats_ctrl_frame_done   (stats_ctrl_frame_done),
      .out_ctrl_crc            ('0),
      .all_ctrl_idle           (all_ctrl_idle),
      .ctrl_all_abort          (ctrl_all_abort),
      .ctrl_align_enable       (ctrl_align_enable),
      .ctrl_align_hold_start   (ctrl_align_hold_start),
      .ctrl_align_stamp        (ctrl_align_stamp),
      .ctrl_lsc_bank_in_use    (ctrl_lsc_bank_in_use),
      .ctrl_ref_valid          (ctrl_ref_valid),
      .ctrl_ref_stamp          (ctrl_ref_stamp),
      .ctrl_ref_scrub          (ctrl_ref_scrub),
      .ctrl_ref_scrub_buffer   (ctrl_ref_scrub_buffer),
      .ctrl_stats_frame_done   (ctrl_stats_frame_done)
  );

`ifdef FORMAL
  // RESET AT THE START
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // UNITS AND REGISTER FILE
  // The aligner accepts a start only with its pulse, and only when it was
  // enabled and not held in the cycle of the beat. A frame is at least 16
  // lines long, so start pulses are taken at least three cycles apart. The register file turns
  // a watchdog fault into a fatal fault in the same cycle. Every unit is
  // idle once an abort has run for IDLE_BY cycles. A start dropped outside
  // an abort brings its stream fault in the next cycle.
  logic enable_before;
  logic hold_before;
  logic [1:0] start_before;
  logic dropped_before;
  logic abort_before;
  age_t abort_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_before <= 1'b0;
      hold_before   <= 1'b0;
      start_before  <= '0;
      dropped_before <= 1'b0;
      abort_before  <= 1'b0;
      abort_age     <= '0;
    end else begin
      enable_before <= ctrl_align_enable;
      hold_before   <= ctrl_align_hold_start;
      start_before  <= {start_before[0], align_ctrl_frame_start};
      dropped_before <= ctrl_regs_start_event && !align_ctrl_frame_accept && !ctrl_all_abort;
      abort_before  <= ctrl_all_abort;
      if (!ctrl_all_abort) abort_age <= '0;
      else if (abort_age != '1) abort_age <= abort_age + 1'b1;
    end
  end

  always_comb begin
    if (align_ctrl_frame_accept) assume (align_ctrl_frame_start && enable_before && !hold_before);
    if (align_ctrl_frame_start) assume (start_before == '0);
    if (dropped_before) assume (regs_ctrl_fatal);
    if (ctrl_regs_watchdog_fault.valid) assume (regs_ctrl_fatal);
    if (32'(abort_age) >= IDLE_BY) assume (&all_ctrl_idle);
  end

  // OPEN STARTS
  // Counted starts that have not yet ended in a frame-done or frame-abort
  // event. Neither event may end a start that is not open, and the events
  // after an abort end every open start. A start dropped in the cycle after
  // the abort is counted with it.
  open_t open;
  logic  abort_fell;

  assign abort_fell = abort_before && !ctrl_all_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open <= '0;
    end else begin
      open <= open + open_t'(ctrl_regs_start_event) - open_t'(ctrl_regs_done_event)
          - open_t'(ctrl_regs_abort_events);
    end
  end

  // TRACKED START
  // It ends after the accepted starts ahead of it, either in a frame-done
  // event or in the frame-abort events of the abort that ends it, within
  // END_BOUND cycles. Done events end accepted starts only, oldest first.
  logic  tracking;
  open_t ahead;
  age_t  age;
  open_t accepted_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_open <= '0;
    end else if (ctrl_regs_abort_events != '0) begin
      accepted_open <= open_t'(align_ctrl_frame_accept);
    end else begin
      accepted_open <= accepted_open + open_t'(align_ctrl_frame_accept)
          - open_t'(ctrl_regs_done_event);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      ahead    <= '0;
      age      <= '0;
    end else if (!tracking) begin
      if (ctrl_regs_start_event && align_ctrl_frame_accept && track) begin
        tracking <= 1'b1;
        ahead    <= accepted_open - open_t'(ctrl_regs_done_event);
        age      <= '0;
      end
    end else begin
      if (age != '1) age <= age + 1'b1;
      if (ctrl_regs_abort_events != '0) begin
        tracking <= 1'b0;
      end else if (ctrl_regs_done_event) begin
        if (ahead == '0) tracking <= 1'b0;
        else ahead <= ahead - 1'b1;
      end
    end
  end

  // CAMERAS OF THE ACCEPTED FRAMES
  // Oldest first, kept beside accepted_open. The tracked start keeps its own.
  logic [1:0]         camera_queue;
  logic [1:0]         camera_queue_next;
  open_t              accepted_kept;
  logic               tracked_camera;
  logic               tracked_ends_done;
  logic [CAMERAS-1:0] start_camera;
  logic [CAMERAS-1:0] start_camera_before;
  logic [CAMERAS-1:0] write_before;
  logic [CAMERAS-1:0] pending_before;
  logic               take_before;
  logic               take_camera_before;

  assign start_camera = CAMERAS'(align_ctrl_frame_accept) << align_ctrl_frame_camera;
  assign accepted_kept = ctrl_regs_abort_events != '0 ? '0 :
      accepted_open - open_t'(ctrl_regs_done_event);
  assign tracked_ends_done = tracking && ctrl_regs_abort_events == '0 && ctrl_regs_done_event &&
      ahead == '0;

  always_comb begin
    camera_queue_next = camera_queue;
    if (ctrl_regs_done_event && ctrl_regs_abort_events == '0) camera_queue_next[0] = camera_queue[1];
    if (align_ctrl_frame_accept) camera_queue_next[accepted_kept[0]] = align_ctrl_frame_camera;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      camera_queue        <= '0;
      start_camera_before <= '0;
      write_before        <= '0;
      pending_before      <= '0;
      take_before         <= 1'b0;
      take_camera_before  <= 1'b0;
    end else begin
      camera_queue        <= camera_queue_next;
      start_camera_before <= start_camera;
      for (int unsigned camera = 0; camera < CAMERAS; camera++) begin
        write_before[camera] <= ctrl_align_stamp[camera].ref_write;
      end
      pending_before      <= ctrl_regs_pending;
      take_before         <= ctrl_regs_take;
      take_camera_before  <= align_ctrl_frame_camera;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_camera <= 1'b0;
    end else if (!tracking && ctrl_regs_start_event && align_ctrl_frame_accept && track) begin
      tracked_camera <= align_ctrl_frame_camera;
    end
  end

  // PROPERTIES
  always_comb begin
    if (started && rst_n) begin
      if (ctrl_regs_done_event) assert (ctrl_regs_oldest_camera == camera_queue[0]);
      if (tracked_ends_done) assert (ctrl_regs_oldest_camera == tracked_camera);
      for (int unsigned camera = 0; camera < CAMERAS; camera++) begin
        assert ((ctrl_align_stamp[camera].ref_write != write_before[camera])
                == start_camera_before[camera]);
        assert (ctrl_align_stamp[camera].ref_read != ctrl_align_stamp[camera].ref_write);
        assert (ctrl_align_stamp[camera].camera == camera[0]);
        if (pending_before[camera] && !ctrl_regs_pending[camera]) begin
          assert (take_before && take_camera_before == camera[0]);
        end
        if (start_camera[camera] && ctrl_regs_pending[camera]) assert (ctrl_regs_take);
      end
    end
  end

  always_comb begin
    if (started && rst_n) begin
      if (ctrl_regs_done_event) assert (open != '0);
      if (ctrl_regs_abort_events != '0) begin
        assert (ctrl_regs_abort_events
                == 32'(open) + 32'(ctrl_regs_start_event && !align_ctrl_frame_accept));
        assert (!ctrl_all_abort);
      end
      if (ctrl_regs_done_event) assert (!ctrl_all_abort);
      if (tracking && ctrl_regs_abort_events != '0) assert (32'(ahead) < ctrl_regs_abort_events);
      if (tracking) assert (32'(age) < END_BOUND);
      assert (ctrl_regs_in_flight <= 2'd2);
    end
  end

  // REST SCRUB
  // Frames of each camera since reset, the last setting of CTRL.enable or the
  // end of the last abort, and the camera of the last accepted frame in that
  // time. The active TNR enable of a camera can change only at its own start,
  // so it is free here, and it is held while its camera has no start.
  logic [CAMERAS-1:0] seen_model;
  logic               last_model;
  logic               restart_model;
  logic               sweep_model;
  logic               sweep_before;
  logic               rest_model;
  logic [CAMERAS-1:0] tnr_before;
  logic [CAMERAS-1:0] read_select_before;

  assign restart_model = (regs_ctrl_enable_write && regs_ctrl_enable_data && !ctrl_regs_enable) ||
      abort_fell;
  assign rest_model = !align_ctrl_frame_camera;
  assign sweep_model = align_ctrl_frame_accept && seen_model[align_ctrl_frame_camera] &&
      seen_model[rest_model] && last_model == align_ctrl_frame_camera &&
      regs_ctrl_tnr_enable[rest_model] && !ctrl_regs_pending[rest_model];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_model         <= '0;
      last_model         <= 1'b0;
      sweep_before       <= 1'b0;
      tnr_before         <= '0;
      read_select_before <= '0;
    end else begin
      if (restart_model) seen_model <= '0;
      else if (align_ctrl_frame_accept) seen_model[align_ctrl_frame_camera] <= 1'b1;
      if (align_ctrl_frame_accept) last_model <= align_ctrl_frame_camera;
      sweep_before <= sweep_model;
      tnr_before   <= regs_ctrl_tnr_enable;
      for (int unsigned camera = 0; camera < CAMERAS; camera++) begin
        read_select_before[camera] <= ctrl_align_stamp[camera].ref_read;
      end
    end
  end

  always_comb begin
    for (int unsigned camera = 0; camera < CAMERAS; camera++) begin
      if (started && rst_n && !start_camera_before[camera]) begin
        assume (regs_ctrl_tnr_enable[camera] == tnr_before[camera]);
      end
    end
  end

  always_comb begin
    if (started && rst_n) begin
      if (ctrl_ref_scrub) assert (ctrl_ref_valid);
      if (ctrl_ref_valid) assert (ctrl_ref_scrub == sweep_before);
      if (ctrl_ref_valid && ctrl_ref_scrub) begin
        assert (ctrl_ref_scrub_buffer == read_select_before[!ctrl_ref_stamp.camera]);
      end
    end
  end

  // An abort ends only with every unit idle, so every AXI transaction of the
  // aborted frames has retired before a new start can be accepted.
  logic idle_before;

  always_ff @(posedge clk) idle_before <= &all_ctrl_idle;

  always_comb begin
    if (started && rst_n && abort_fell) assert (idle_before);
  end
`endif

endmodule
