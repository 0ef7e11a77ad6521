// Error log, interrupt and event counters of the register file.
module da_regs_log
  import da_pkg::*;
  import da_regs_pkg::*;
#(
    parameter int unsigned SOURCES = 7
) (
    input logic clk,
    input logic rst_n,

    // FAULTS AND EVENTS
    input fault_t         [       SOURCES-1:0] regs_log_fault,   // highest priority first
    input events_t                             all_regs_events,
    input buffer_events_t [BUFFER_SOURCES-1:0] all_regs_buffer,

    // REGISTER ACCESS
    input logic [CAUSES-1:0] regs_log_cause_clear,
    input logic [CAUSES-1:0] regs_log_irq_enable,  // value after this cycle's write
    input logic [COUNTERS-1:0] regs_log_counter_clear,
    input logic [CAMERAS-1:0][SCRUB_COUNTERS-1:0] regs_log_scrub_clear,
    output logic [CAUSES-1:0] log_regs_err_status,
    output logic [31:0] log_regs_err_cause,
    output logic [31:0] log_regs_err_frame,
    output row_t log_regs_err_line,
    output counter_t [COUNTERS-1:0] log_regs_counter,
    output counter_t [CAMERAS-1:0][SCRUB_COUNTERS-1:0] log_regs_scrub_counter,
    output logic log_regs_fatal,

    // FRAME EVENTS
    input logic [31:0] ctrl_regs_accepted,
    input logic        ctrl_regs_oldest_camera,  // 0 with no frame in flight
    input logic        ctrl_regs_start_event,
    input logic        ctrl_regs_done_event,
    input logic [31:0] ctrl_regs_abort_events,

    output logic irq
);

  localparam int unsigned BUFFER_SUM_W = $clog2(BUFFER_SOURCES * ((1 << EVENT_W) - 1) + 1);

  // PROTECTED BUFFERS
  // A statistics word feeds no pixel, so its report never raises a buffer fault.
  logic buffer_corrected_any;
  logic buffer_uncorrectable_any;
  logic [BUFFER_SUM_W-1:0] buffer_corrected_sum;

  always_comb begin
    buffer_corrected_any = 1'b0;
    buffer_uncorrectable_any = 1'b0;
    buffer_corrected_sum = '0;
    for (int unsigned source = 0; source < BUFFER_SOURCES; source++) begin
      buffer_corrected_any |= all_regs_buffer[source].corrected != '0;
      if (source != BUF_STATS) begin
        buffer_uncorrectable_any |= all_regs_buffer[source].uncorrectable;
      end
      buffer_corrected_sum += BUFFER_SUM_W'(all_regs_buffer[source].corrected);
    end
  end

  // ERROR LOG
  fault_t [SOURCES:0] fault;
  logic [SOURCES:0] fault_fatal;
  logic [CAUSES-1:0] cause_set;
  logic [CAUSES-1:0] err_status_q;
  logic [CAUSES-1:0] err_status_next;
  logic log_armed;
  logic log_fault;
  fault_t first_fault;
  fault_t buffer_fault;
  logic err_valid_q;
  logic [3:0] err_cause_q;  // fatal causes only
  logic [EXP_IDX_W-1:0] err_exposure_q;
  logic err_camera_q;
  logic fault_camera;
  logic [31:0] err_frame_q;
  row_t err_line_q;
  logic pixel_corrected;
  logic pixel_lost;

  // A buffer word carries no line, so the fault logs line and exposure zero.
  always_comb begin
    buffer_fault = '0;
    buffer_fault.valid = buffer_uncorrectable_any;
    buffer_fault.cause = CAUSE_BUFFER_UNCORRECTABLE;
  end

  // The buffer fault ranks after the first three sources (aligner, front end,
  // output writer) and ahead of the others.
  always_comb begin
    fault = '0;
    for (int unsigned source = 0; source < 3; source++) begin
      fault[source] = regs_log_fault[source];
    end
    fault[3] = buffer_fault;
    for (int unsigned source = 3; source < SOURCES; source++) begin
      fault[source+1] = regs_log_fault[source];
    end
  end

  assign pixel_corrected = |{all_regs_events.align_corrected, all_regs_events.fe_corrected,
                             all_regs_events.sdn_store.corrected,
                             all_regs_events.dms_store.corrected,
                             all_regs_events.chroma_corrected, all_regs_events.tnr_store.corrected,
                             all_regs_events.tnr_ref.corrected, buffer_corrected_any};
  assign pixel_lost = |{all_regs_events.align_uncorrectable, all_regs_events.fe_uncorrectable,
                        all_regs_events.sdn_store.concealed, all_regs_events.sdn_store.invalid,
                        all_regs_events.dms_store.concealed, all_regs_events.dms_store.invalid,
                        all_regs_events.chroma_uncorrectable, all_regs_events.tnr_store.concealed,
                        all_regs_events.tnr_store.invalid, all_regs_events.tnr_ref.flagged,
                        all_regs_events.ref_dma.cache_flagged};

  always_comb begin
    cause_set = '0;
    cause_set[CAUSE_PIXEL_CORRECTED] = pixel_corrected;
    cause_set[CAUSE_PIXEL_LOST] = pixel_lost;
    cause_set[CAUSE_TABLE_CORRECTED] = all_regs_events.table_corrected != '0;
    cause_set[CAUSE_REF_READ] = all_regs_events.ref_dma.read_error;
    cause_set[CAUSE_REF_WRITE] = all_regs_events.ref_dma.write_error;
    cause_set[CAUSE_SCRUB_READ_BIT] = all_regs_events.ref_dma.scrub.read_error;
    cause_set[CAUSE_SCRUB_WRITE_BIT] = all_regs_events.ref_dma.scrub.write_error;
    for (int unsigned source = 0; source <= SOURCES; source++) begin
      fault_fatal[source] = fault[source].valid && FATAL_CAUSES[fault[source].cause];
      if (fault[source].valid) cause_set[fault[source].cause] = 1'b1;
    end
    cause_set &= CAUSE_MASK;
  end

  always_comb begin
    first_fault = '0;
    for (int source = SOURCES; source >= 0; source--) begin
      if (fault_fatal[source]) first_fault = fault[source];
    end
  end

  // Stream and table faults name their own camera, and every other fault
  // takes the camera of the oldest frame in flight.
  assign fault_camera = first_fault.cause inside {CAUSE_LINE_LENGTH, CAUSE_LINE_ORDER,
                                                  CAUSE_EXPOSURE_INDEX, CAUSE_CAMERA_INDEX,
                                                  CAUSE_FRAME_START, CAUSE_BEAT_GAP,
                                                  CAUSE_POOL_OVERFLOW, CAUSE_TABLE_FATAL,
                                                  CAUSE_TABLE_UNUSED_BANK} ?
      first_fault.camera : ctrl_regs_oldest_camera;

  assign err_status_next = (err_status_q & ~regs_log_cause_clear) | cause_set;

  // A clear and a new fault in one cycle count as the clear first, so the
  // new fault is logged when the clear empties the fatal bits.
  assign log_armed = (err_status_q & ~regs_log_cause_clear & FATAL_CAUSES) == '0;
  assign log_fault = log_armed && first_fault.valid;
  assign log_regs_fatal = first_fault.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_status_q <= '0;
      err_valid_q  <= 1'b0;
    end else begin
      err_status_q <= err_status_next;
      err_valid_q  <= log_fault || (err_valid_q && (err_status_next & FATAL_CAUSES) != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_cause_q <= '0;
      err_exposure_q <= '0;
      err_camera_q <= 1'b0;
      err_frame_q <= '0;
      err_line_q <= '0;
    end else if (log_fault) begin
      err_cause_q <= first_fault.cause[3:0];
      err_exposure_q <= first_fault.exposure;
      err_camera_q <= fault_camera;
      err_frame_q <= ctrl_regs_accepted;
      err_line_q <= first_fault.line;
    end
  end

  assign log_regs_err_status = err_status_q;
  assign log_regs_err_cause = {
    err_valid_q, 14'd0, err_camera_q, 6'd0, err_exposure_q, 4'd0, err_cause_q
  };
  assign log_regs_err_frame = err_frame_q;
  assign log_regs_err_line = err_line_q;

  // INTERRUPT
  logic irq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= (err_status_next & regs_log_irq_enable) != '0;
    end
  end

  assign irq = irq_q;

  // EVENT COUNTERS
  counter_t [COUNTERS-1:0] increment;

  always_comb begin
    increment = '0;
    increment[CNT_FRAME_START] = counter_t'(ctrl_regs_start_event);
    increment[CNT_FRAME_DONE] = counter_t'(ctrl_regs_done_event);
    increment[CNT_FRAME_ABORT] = ctrl_regs_abort_events;
    increment[CNT_ALIGN_CORRECTED] = counter_t'(all_regs_events.align_corrected);
    increment[CNT_ALIGN_UNCORRECTABLE] = counter_t'(all_regs_events.align_uncorrectable);
    increment[CNT_FE_CORRECTED] = counter_t'(all_regs_events.fe_corrected);
    increment[CNT_FE_UNCORRECTABLE] = counter_t'(all_regs_events.fe_uncorrectable);
    increment[CNT_DPC_REPLACED] = counter_t'(all_regs_events.dpc_replaced);
    increment[CNT_TABLE_CORRECTED] = counter_t'(all_regs_events.table_corrected);
    increment[CNT_GHOST] = counter_t'(all_regs_events.ghost);
    increment[CNT_SDN_CORRECTED] = counter_t'(all_regs_events.sdn_store.corrected);
    increment[CNT_SDN_CONCEALED] = counter_t'(all_regs_events.sdn_store.concealed);
    increment[CNT_SDN_INVALID] = counter_t'(all_regs_events.sdn_store.invalid);
    increment[CNT_DMS_CORRECTED] = counter_t'(all_regs_events.dms_store.corrected);
    increment[CNT_DMS_CONCEALED] = counter_t'(all_regs_events.dms_store.concealed);
    increment[CNT_DMS_INVALID] = counter_t'(all_regs_events.dms_store.invalid);
    increment[CNT_CHROMA_CORRECTED] = counter_t'(all_regs_events.chroma_corrected);
    increment[CNT_CHROMA_UNCORRECTABLE] = counter_t'(all_regs_events.chroma_uncorrectable);
    increment[CNT_BUFFER_CORRECTED] = counter_t'(buffer_corrected_sum);
    increment[CNT_TNR_CORRECTED] = counter_t'(all_regs_events.tnr_store.corrected);
    increment[CNT_TNR_CONCEALED] = counter_t'(all_regs_events.tnr_store.concealed);
    increment[CNT_TNR_INVALID] = counter_t'(all_regs_events.tnr_store.invalid);
    increment[CNT_REF_CORRECTED] = counter_t'(all_regs_events.tnr_ref.corrected);
    increment[CNT_REF_FLAGGED] = counter_t'(all_regs_events.tnr_ref.flagged)
        + counter_t'(all_regs_events.ref_dma.cache_flagged);
    increment[CNT_REF_FALLBACK] = counter_t'(all_regs_events.ref_dma.fallback);
    increment[CNT_REF_READ_ERROR] = counter_t'(all_regs_events.ref_dma.read_error);
    increment[CNT_REF_WRITE_ERROR] = counter_t'(all_regs_events.ref_dma.write_error);
  end

  da_regs_counters #(
      .COUNT(COUNTERS)
  ) u_counters (
      .clk      (clk),
      .rst_n    (rst_n),
      .increment(increment),
      .clear    (regs_log_counter_clear),
      .count    (log_regs_counter)
  );

  // REST SCRUB COUNTERS
  // Every event names the swept camera, whose window holds the counts.
  scrub_events_t scrub;
  counter_t [SCRUB_COUNTERS-1:0] scrub_increment;

  assign scrub = all_regs_events.ref_dma.scrub;

  always_comb begin
    scrub_increment = '0;
    scrub_increment[CNT_SCRUB_CORRECTED] = counter_t'(scrub.corrected);
    scrub_increment[CNT_SCRUB_SWEEPS] = counter_t'(scrub.sweep_done);
    scrub_increment[CNT_SCRUB_READ_ERROR] = counter_t'(scrub.read_error);
    scrub_increment[CNT_SCRUB_WRITE_ERROR] = counter_t'(scrub.write_error);
  end

  for (genvar camera = 0; camera < CAMERAS; camera++) begin : g_scrub_camera
    counter_t [SCRUB_COUNTERS-1:0] increment_here;

    assign increment_here = scrub.camera == camera[0] ? scrub_increment : '0;

    da_regs_counters #(
        .COUNT(SCRUB_COUNTERS)
    ) u_scrub_counters (
        .clk      (clk),
        .rst_n    (rst_n),
        .increment(increment_here),
        .clear    (regs_log_scrub_clear[camera]),
        .count    (log_regs_scrub_counter[camera])
    );
  end

endmodule
