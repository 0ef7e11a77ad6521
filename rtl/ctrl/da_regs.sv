// APB register file: camera windows, shadow and active sets, contexts, tables and error log.
module da_regs
  import da_pkg::*;
  import da_regs_pkg::*;
#(
    parameter int unsigned UNITS = 11
) (
    input logic clk,
    input logic rst_n,

    // APB
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [          31:0] apb_pwdata,
    // Address bits [1:0], the strobes and the protection type are ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [          31:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    // SETTINGS AND TABLES
    output cfg_t        [            1:0] regs_all_cfg,
    output ghost_lut_t  [TABLE_BANKS-1:0] regs_merge_ghost,
    output sdn_lut_t    [TABLE_BANKS-1:0] regs_sdn_lut,
    output tone_lut_t   [TABLE_BANKS-1:0] regs_tone_lut,
    output noise_lut_t  [TABLE_BANKS-1:0] regs_tnr_noise,
    output tone_lut_t   [TABLE_BANKS-1:0] regs_tone_ir_lut,
    output timeout_t                      regs_all_timeout,
    output table_req_t                    regs_lsc_req,
    input  table_rsp_t                    lsc_regs_rsp,
    input  logic                          lsc_regs_init_done,
    output table_req_t                    regs_stats_req,
    input  result_rsp_t                   stats_regs_rsp,
    input  events_t                       all_regs_events,

    // FRAME CONTROL
    output logic                         ctrl_all_abort,
    output logic                         ctrl_align_enable,
    output logic                         ctrl_align_hold_start,
    output stamp_t     [    CAMERAS-1:0] ctrl_align_stamp,
    output logic       [TABLE_BANKS-1:0] ctrl_lsc_bank_in_use,
    output logic                         ctrl_ref_valid,
    output stamp_t                       ctrl_ref_stamp,
    output logic                         ctrl_stats_frame_done,
    output logic                         ctrl_ref_scrub,
    output logic                         ctrl_ref_scrub_buffer,
    output frame_cfg_t [    CAMERAS-1:0] regs_ref_active_frame,
    output tnr_cfg_t   [    CAMERAS-1:0] regs_ref_active_tnr,
    input  logic       [    CAMERAS-1:0] ref_regs_scrubbing,
    input  logic                         align_ctrl_frame_start,
    input  logic                         align_ctrl_frame_accept,
    input  logic                         align_ctrl_frame_camera,
    input  logic                         out_ctrl_sof_passed,
    input  logic                         out_ctrl_frame_done,
    input  logic                         ref_ctrl_frame_done,
    input  logic                         stats_ctrl_frame_done,
    input  plane_crc_t                   out_ctrl_crc,
    input  fault_t                       align_ctrl_fault,
    input  fault_t                       fe_ctrl_fault,
    input  fault_t                       out_ctrl_fault,
    input  fault_t                       out_ctrl_timeout_fault,
    input  fault_t                       ref_ctrl_timeout_fault,
    input  logic       [      UNITS-1:0] all_ctrl_idle,

    // PROTECTED BUFFERS
    input buffer_events_t [BUFFER_SOURCES-1:0] all_regs_buffer,

    output logic irq
);

  localparam int unsigned LOG_SOURCES = 7;  // fault inputs besides the buffers
  localparam int unsigned CONTROL_WORDS = 16;
  localparam int unsigned CFG_INDEX_W = $clog2(CFG_WORDS);
  localparam int unsigned COUNTER_INDEX_W = $clog2(COUNTERS);
  localparam int unsigned ZONE_ENTRIES = ZONES * ZONE_WORDS;
  localparam int unsigned SCRUB_INDEX = (32'(ADDR_SCRUB_COUNTER_BASE) - 32'(ADDR_COUNTER_BASE)) / 4;

  typedef enum logic [3:0] {
    TARGET_NONE,
    TARGET_CONTROL,
    TARGET_COUNTER,
    TARGET_SHADOW,
    TARGET_LSC,
    TARGET_GHOST,
    TARGET_SDN,
    TARGET_TONE,
    TARGET_NOISE,
    TARGET_IR,
    TARGET_HIST,
    TARGET_ZONES
  } target_e;

  function automatic logic in_window(input window_addr_t addr, input window_addr_t base,
                                     input int unsigned entries);
    return addr >= base && 32'(addr) < 32'(base) + 4 * entries;
  endfunction

  // SEQUENCER INTERFACE
  logic ctrl_regs_enable;
  logic [CAMERAS-1:0] ctrl_regs_pending;
  logic [CAMERAS-1:0] ctrl_regs_busy;
  logic [1:0] ctrl_regs_in_flight;
  logic ctrl_regs_fill;
  logic ctrl_regs_take;
  logic ctrl_regs_camera;
  logic ctrl_regs_ctx;
  logic [CAMERAS-1:0][TABLES-1:0] ctrl_regs_bank;
  logic [31:0] ctrl_regs_accepted;
  logic ctrl_regs_start_event;
  logic ctrl_regs_done_event;
  logic ctrl_regs_oldest_camera;
  logic [31:0] ctrl_regs_abort_events;
  logic ctrl_regs_bus_hang;
  fault_t ctrl_regs_watchdog_fault;
  fault_t ctrl_regs_hang_fault;
  logic [CAMERAS-1:0] ctrl_regs_results_valid;
  logic [CAMERAS-1:0][31:0] ctrl_regs_result_frame;
  plane_crc_t [CAMERAS-1:0] ctrl_regs_crc;
  logic regs_ctrl_enable_write;
  logic [CAMERAS-1:0] regs_ctrl_commit;
  logic [CAMERAS-1:0][TABLES-1:0] regs_ctrl_written;
  logic [CAMERAS-1:0] regs_ctrl_history_change;
  logic [CAMERAS-1:0] regs_ctrl_tnr_enable;
  logic [CAMERAS-1:0] regs_ctrl_shadow_ir_plane;
  logic [CAMERAS-1:0] regs_ctrl_active_ir_plane;
  logic regs_ctrl_fatal;
  logic [CAMERAS-1:0][TABLES-1:0] shadow_bank;
  logic [CAMERAS-1:0] take_camera;

  // ADDRESS DECODE
  target_e target;
  logic [COUNTER_INDEX_W-1:0] counter_index;
  logic [CFG_INDEX_W-1:0] cfg_index;
  logic [TABLE_ADDR_W-1:0] lsc_index;
  logic [TABLE_ADDR_W-1:0] result_index;
  window_addr_t word_addr;
  logic window_camera;
  logic global_window;

  // Targets are decoded from the offset within the window. Global registers
  // are masked at the data in camera 1's window, not in the target decode,
  // because the read data path has little slack.
  assign word_addr = {apb_paddr[WINDOW_ADDR_W-1:2], 2'b00};
  assign window_camera = apb_paddr[APB_ADDR_W-1];
  assign global_window = !window_camera;

  always_comb begin
    target = TARGET_NONE;
    if (in_window(word_addr, ADDR_ID, CONTROL_WORDS)) target = TARGET_CONTROL;
    if (in_window(word_addr, ADDR_COUNTER_BASE, COUNTER_WORDS)) target = TARGET_COUNTER;
    if (in_window(word_addr, CFG_BASE, CFG_WORDS)) target = TARGET_SHADOW;
    if (in_window(word_addr, ADDR_LSC_BASE, LSC_ENTRIES)) target = TARGET_LSC;
    if (in_window(word_addr, ADDR_GHOST_BASE, GHOST_ENTRIES)) target = TARGET_GHOST;
    if (in_window(word_addr, ADDR_SDN_BASE, SDN_ENTRIES)) target = TARGET_SDN;
    if (in_window(word_addr, ADDR_TONE_BASE, TONE_ENTRIES)) target = TARGET_TONE;
    if (in_window(word_addr, ADDR_NOISE_BASE, NOISE_ENTRIES)) target = TARGET_NOISE;
    if (in_window(word_addr, ADDR_IR_BASE, IR_CURVE_ENTRIES)) target = TARGET_IR;
    if (in_window(word_addr, ADDR_HIST_BASE, HIST_BINS)) target = TARGET_HIST;
    if (in_window(word_addr, ADDR_ZONES_BASE, ZONE_ENTRIES)) target = TARGET_ZONES;
  end

  // The counter window is 32 words from word 16, so five address bits
  // taken modulo 32 give the index directly.
  assign counter_index = apb_paddr[2+:COUNTER_INDEX_W] - ADDR_COUNTER_BASE[2+:COUNTER_INDEX_W];
  assign cfg_index = apb_paddr[2+:CFG_INDEX_W];
  assign lsc_index = apb_paddr[2+:TABLE_ADDR_W];

  // Histogram bins take indices 0 to 255 and zone words follow from 256. The
  // zone window starts at a multiple of its own size, so its offset is the
  // low eleven word-address bits.
  assign result_index = target == TARGET_ZONES ?
      TABLE_ADDR_W'(HIST_BINS) + TABLE_ADDR_W'(apb_paddr[2+:$clog2(
      ZONE_ENTRIES
  )]) : TABLE_ADDR_W'(apb_paddr[2+:$clog2(
      HIST_BINS
  )]);

  // APB RESPONSE
  // The response is decided in the setup or wait cycle and registered, so
  // PREADY rises one cycle later. Writes take effect at the edge that ends
  // the transfer, never earlier. Reads of the flop tables take one wait state
  // to give the 256-way entry select a cycle of its own.
  logic table_target;
  logic stats_target;
  logic stats_issue;
  logic stats_return;
  logic flop_table_read;
  logic table_read_q;
  logic [CAMERAS-1:0][GHOST_W-1:0] table_data_q;
  logic [CAMERAS-1:0][GHOST_W-1:0] table_data;
  logic window_busy;
  logic refuse;
  logic held;
  logic apb_open;
  logic respond_now;
  logic lsc_issue;
  logic lsc_return;
  logic apb_write;
  logic apb_pready_q;
  logic apb_pslverr_q;
  logic [31:0] apb_prdata_q;
  logic [31:0] read_data;
  table_req_t lsc_req_q;
  table_req_t stats_req_q;

  assign table_target = target inside {TARGET_LSC, TARGET_GHOST, TARGET_SDN, TARGET_TONE,
                                       TARGET_NOISE, TARGET_IR};
  assign window_busy = ctrl_regs_busy[window_camera];
  assign refuse = apb_pwrite && window_busy && (table_target || target == TARGET_SHADOW);
  assign flop_table_read = !apb_pwrite &&
      target inside {TARGET_GHOST, TARGET_SDN, TARGET_TONE, TARGET_NOISE, TARGET_IR};
  assign stats_target = target inside {TARGET_HIST, TARGET_ZONES};
  assign held = table_target && !lsc_regs_init_done;
  assign apb_open = apb_psel && !apb_pready_q && !lsc_req_q.valid && !stats_req_q.valid && !held;
  assign respond_now = apb_open && (target != TARGET_LSC || refuse) &&
      !(stats_target && !apb_pwrite) && (!flop_table_read || table_read_q);
  assign lsc_issue = apb_open && target == TARGET_LSC && !refuse;
  assign lsc_return = lsc_req_q.valid && lsc_regs_rsp.ready;
  assign stats_issue = apb_open && stats_target && !apb_pwrite;
  assign stats_return = stats_req_q.valid && stats_regs_rsp.ready;
  assign apb_write = apb_psel && apb_penable && apb_pready_q && apb_pwrite && !apb_pslverr_q;

  // WRITE SELECTS
  // A write completes one cycle after its response was decided, with the same address, so the
  // selects of the counters and the shadow words are decoded a cycle ahead. This keeps the
  // address decode off the path from the APB inputs into those registers.
  logic [COUNTERS-1:0] counter_select_q;
  logic [CAMERAS-1:0][SCRUB_COUNTERS-1:0] scrub_select_q;
  logic [CAMERAS-1:0][CFG_WORDS-1:0] shadow_select_q;
  logic scrub_target;
  logic [$clog2(SCRUB_COUNTERS)-1:0] scrub_index;

  assign scrub_target = target == TARGET_COUNTER && counter_index >= COUNTER_INDEX_W'(SCRUB_INDEX);
  assign scrub_index  = counter_index[$clog2(SCRUB_COUNTERS)-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_select_q <= '0;
      scrub_select_q   <= '0;
      shadow_select_q  <= '0;
    end else if (apb_psel) begin
      counter_select_q <= COUNTERS'(target == TARGET_COUNTER && global_window) << counter_index;
      for (int unsigned camera = 0; camera < CAMERAS; camera++) begin
        scrub_select_q[camera] <=
            SCRUB_COUNTERS'(scrub_target && window_camera == camera[0]) << scrub_index;
        shadow_select_q[camera] <=
            CFG_WORDS'(target == TARGET_SHADOW && window_camera == camera[0]) << cfg_index;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_pready_q  <= 1'b0;
      apb_pslverr_q <= 1'b0;
    end else begin
      apb_pready_q  <= respond_now || lsc_return || stats_return;
      apb_pslverr_q <= (respond_now && refuse) || (stats_return && stats_regs_rsp.error);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_prdata_q <= '0;
    end else if (respond_now || lsc_return || stats_return) begin
      if (lsc_return) begin
        apb_prdata_q <= lsc_req_q.write ? '0 : lsc_regs_rsp.rdata & LSC_ENTRY_MASK;
      end else if (stats_return) begin
        apb_prdata_q <= stats_regs_rsp.rdata;
      end else begin
        apb_prdata_q <= apb_pwrite ? '0 : read_data;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_read_q <= 1'b0;
      table_data_q <= '0;
    end else if (respond_now) begin
      table_read_q <= 1'b0;
    end else if (apb_open && flop_table_read) begin
      table_read_q <= 1'b1;
      table_data_q <= table_data;  // both cameras, picked in the response cycle
    end
  end

  assign apb_pready  = apb_pready_q;
  assign apb_pslverr = apb_pslverr_q;
  assign apb_prdata  = apb_prdata_q;

  // LSC WINDOW
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lsc_req_q <= '0;
    end else if (lsc_issue) begin
      lsc_req_q.valid  <= 1'b1;
      lsc_req_q.write  <= apb_pwrite;
      lsc_req_q.camera <= window_camera;
      lsc_req_q.bank   <= shadow_bank[window_camera][TBL_LSC];
      lsc_req_q.index  <= lsc_index;
      lsc_req_q.wdata  <= apb_pwdata & LSC_ENTRY_MASK;
    end else if (lsc_return) begin
      lsc_req_q.valid <= 1'b0;
    end
  end

  assign regs_lsc_req = lsc_req_q;

  // STATISTICS WINDOWS
  // The request names the result bank of the window's camera that was visible
  // in the setup cycle, so a frame-done event during the wait does not change
  // the frame read. Bank 0 of each camera is visible after reset, and the
  // frame-done event of a frame flips that of its own camera.
  logic [CAMERAS-1:0] stats_visible_q;

  for (genvar camera = 0; camera < CAMERAS; camera++) begin : g_stats_visible
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stats_visible_q[camera] <= 1'b0;
      end else if (ctrl_stats_frame_done && ctrl_regs_oldest_camera == camera[0]) begin
        stats_visible_q[camera] <= !stats_visible_q[camera];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats_req_q <= '0;
    end else if (stats_issue) begin
      stats_req_q.valid  <= 1'b1;
      stats_req_q.write  <= 1'b0;
      stats_req_q.camera <= window_camera;
      stats_req_q.bank   <= stats_visible_q[window_camera];
      stats_req_q.index  <= result_index;
      stats_req_q.wdata  <= '0;
    end else if (stats_return) begin
      stats_req_q.valid <= 1'b0;
    end
  end

  assign regs_stats_req = stats_req_q;

  // CONTROL REGISTERS
  logic control_write;
  logic global_write;
  logic [CAUSES-1:0] irq_enable_q;
  logic [CAUSES-1:0] irq_enable_next;
  logic [31:0] watchdog_q;
  logic [31:0] abort_limit_q;
  timeout_t bus_timeout_q;

  assign control_write = apb_write && target == TARGET_CONTROL;
  assign global_write = control_write && global_window;
  assign regs_ctrl_enable_write = global_write && word_addr == ADDR_CTRL;
  assign regs_ctrl_commit = CAMERAS'(control_write && word_addr == ADDR_CTRL &&
                                     apb_pwdata[CTRL_COMMIT_BIT]) << window_camera;
  assign irq_enable_next = global_write && word_addr == ADDR_IRQ_ENABLE ?
      apb_pwdata[CAUSES-1:0] & CAUSE_MASK : irq_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= IRQ_ENABLE_RESET;
    end else begin
      irq_enable_q <= irq_enable_next;
    end
  end

  // Limits are not shadowed and act from the cycle after the write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watchdog_q <= WATCHDOG_RESET;
    end else if (global_write && word_addr == ADDR_WATCHDOG) begin
      watchdog_q <= apb_pwdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_limit_q <= ABORT_LIMIT_RESET;
    end else if (global_write && word_addr == ADDR_ABORT_LIMIT) begin
      abort_limit_q <= apb_pwdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_timeout_q <= BUS_TIMEOUT_RESET;
    end else if (global_write && word_addr == ADDR_BUS_TIMEOUT) begin
      bus_timeout_q <= apb_pwdata[TIMEOUT_W-1:0];
    end
  end

  assign regs_all_timeout = bus_timeout_q;

  // SHADOW AND ACTIVE SETS, CONTEXTS
  cfg_words_t [CAMERAS-1:0] sets_regs_shadow;
  logic [CAMERAS-1:0][CFG_WORDS-1:0] shadow_write;

  assign take_camera = CAMERAS'(ctrl_regs_take) << ctrl_regs_camera;

  for (genvar camera = 0; camera < CAMERAS; camera++) begin : g_shadow_write
    assign shadow_write[camera] = apb_write ? shadow_select_q[camera] : '0;
  end

  da_regs_sets u_sets (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_sets_write          (shadow_write),
      .regs_sets_data           (apb_pwdata),
      .sets_regs_shadow         (sets_regs_shadow),
      .regs_sets_take           (take_camera),
      .ctrl_regs_fill           (ctrl_regs_fill),
      .ctrl_regs_take           (ctrl_regs_take),
      .ctrl_regs_camera         (ctrl_regs_camera),
      .ctrl_regs_ctx            (ctrl_regs_ctx),
      .regs_ctrl_history_change (regs_ctrl_history_change),
      .regs_ctrl_tnr_enable     (regs_ctrl_tnr_enable),
      .regs_ctrl_shadow_ir_plane(regs_ctrl_shadow_ir_plane),
      .regs_ctrl_active_ir_plane(regs_ctrl_active_ir_plane),
      .regs_all_cfg             (regs_all_cfg),
      .regs_ref_active_frame    (regs_ref_active_frame),
      .regs_ref_active_tnr      (regs_ref_active_tnr)
  );

  // FLOP TABLES
  logic [CAMERAS-1:0][TABLES-1:0] table_write;
  table_e read_table;

  for (genvar camera = 0; camera < CAMERAS; camera++) begin : g_table_write
    logic write_here;

    assign shadow_bank[camera] = ~ctrl_regs_bank[camera];
    assign write_here = apb_write && window_camera == camera[0];

    always_comb begin
      table_write[camera] = '0;
      table_write[camera][TBL_LSC] = write_here && target == TARGET_LSC;
      table_write[camera][TBL_GHOST] = write_here && target == TARGET_GHOST;
      table_write[camera][TBL_SDN] = write_here && target == TARGET_SDN;
      table_write[camera][TBL_TONE] = write_here && target == TARGET_TONE;
      table_write[camera][TBL_NOISE] = write_here && target == TARGET_NOISE;
      table_write[camera][TBL_IR] = write_here && target == TARGET_IR;
    end
  end

  always_comb begin
    read_table = TBL_TONE;
    if (target == TARGET_GHOST) read_table = TBL_GHOST;
    if (target == TARGET_SDN) read_table = TBL_SDN;
    if (target == TARGET_NOISE) read_table = TBL_NOISE;
    if (target == TARGET_IR) read_table = TBL_IR;
  end

  da_regs_tables u_tables (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_tables_write      (table_write),
      .regs_tables_shadow_bank(shadow_bank),
      .regs_tables_take       (take_camera),
      .regs_tables_index      (apb_paddr[2+:$clog2(TONE_ENTRIES)]),
      .regs_tables_data       (apb_pwdata[GHOST_W-1:0]),
      .regs_tables_read_table (read_table),
      .tables_regs_read_data  (table_data),
      .regs_ctrl_written      (regs_ctrl_written),
      .regs_merge_ghost       (regs_merge_ghost),
      .regs_sdn_lut           (regs_sdn_lut),
      .regs_tone_lut          (regs_tone_lut),
      .regs_tnr_noise         (regs_tnr_noise),
      .regs_tone_ir_lut       (regs_tone_ir_lut)
  );

  // ERROR LOG AND COUNTERS
  fault_t [LOG_SOURCES-1:0] regs_log_fault;
  logic [CAUSES-1:0] regs_log_cause_clear;
  logic [COUNTERS-1:0] regs_log_counter_clear;
  logic [CAMERAS-1:0][SCRUB_COUNTERS-1:0] regs_log_scrub_clear;
  logic [CAUSES-1:0] log_regs_err_status;
  logic [31:0] log_regs_err_cause;
  logic [31:0] log_regs_err_frame;
  row_t log_regs_err_line;
  counter_t [COUNTERS-1:0] log_regs_counter;
  counter_t [CAMERAS-1:0][SCRUB_COUNTERS-1:0] log_regs_scrub_counter;

  // The log inserts the buffer fault after the output writer's.
  assign regs_log_fault = {
    ctrl_regs_hang_fault,
    ref_ctrl_timeout_fault,
    out_ctrl_timeout_fault,
    ctrl_regs_watchdog_fault,
    out_ctrl_fault,
    fe_ctrl_fault,
    align_ctrl_fault
  };
  assign regs_log_cause_clear = global_write && word_addr == ADDR_ERR_STATUS ?
      apb_pwdata[CAUSES-1:0] : '0;
  assign regs_log_counter_clear = apb_write ? counter_select_q : '0;
  assign regs_log_scrub_clear = apb_write ? scrub_select_q : '0;

  da_regs_log #(
      .SOURCES(LOG_SOURCES)
  ) u_log (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_log_fault         (regs_log_fault),
      .all_regs_events        (all_regs_events),
      .all_regs_buffer        (all_regs_buffer),
      .regs_log_cause_clear   (regs_log_cause_clear),
      .regs_log_irq_enable    (irq_enable_next),
      .regs_log_counter_clear (regs_log_counter_clear),
      .regs_log_scrub_clear   (regs_log_scrub_clear),
      .log_regs_err_status    (log_regs_err_status),
      .log_regs_err_cause     (log_regs_err_cause),
      .log_regs_err_frame     (log_regs_err_frame),
      .log_regs_err_line      (log_regs_err_line),
      .log_regs_counter       (log_regs_counter),
      .log_regs_scrub_counter (log_regs_scrub_counter),
      .log_regs_fatal         (regs_ctrl_fatal),
      .ctrl_regs_accepted     (ctrl_regs_accepted),
      .ctrl_regs_oldest_camera(ctrl_regs_oldest_camera),
      .ctrl_regs_start_event  (ctrl_regs_start_event),
      .ctrl_regs_done_event   (ctrl_regs_done_event),
      .ctrl_regs_abort_events (ctrl_regs_abort_events),
      .irq                    (irq)
  );

  // READ DATA
  // Per-camera values are picked by the window's camera, and global values
  // masked by it, before the offset selects among them. The camera bit thus
  // acts beside the offset decode rather than after it.
  status_reg_t status;
  logic [31:0] ctrl_view;
  logic [31:0] result_frame_view;
  plane_crc_t crc_view;
  logic [31:0] id_view;
  logic [CAUSES-1:0] irq_enable_view;
  logic [CAUSES-1:0] err_status_view;
  logic [31:0] err_cause_view;
  logic [31:0] err_frame_view;
  row_t err_line_view;
  logic [31:0] watchdog_view;
  logic [31:0] abort_limit_view;
  timeout_t bus_timeout_view;
  counter_t [COUNTERS-1:0] counter_view;
  counter_t [SCRUB_COUNTERS-1:0] scrub_view;
  logic [CAMERAS-1:0] scrubbing;
  cfg_words_t shadow_view;
  logic [GHOST_W-1:0] table_view;

  // The reference DMA raises its scrubbing bit in the cycle after the
  // announcement, so the announcement itself covers that cycle. A commit
  // written in the cycle after the start beat then never reads scrubbing 0
  // ahead of a sweep that the start still runs.
  for (genvar camera = 0; camera < CAMERAS; camera++) begin : g_scrubbing
    assign scrubbing[camera] = ref_regs_scrubbing[camera] ||
        (ctrl_ref_valid && ctrl_ref_scrub && ctrl_ref_stamp.camera != camera[0]);
  end

  always_comb begin
    status = '0;
    status.idle = global_window && ctrl_regs_in_flight == '0 && !ctrl_all_abort;
    status.busy = window_busy;
    status.init_done = global_window && lsc_regs_init_done;
    status.aborting = global_window && ctrl_all_abort;
    status.in_flight = global_window ? ctrl_regs_in_flight : '0;
    status.bus_hang = global_window && ctrl_regs_bus_hang;
    status.results_valid = ctrl_regs_results_valid[window_camera];
    status.scrubbing = scrubbing[window_camera];
  end

  assign ctrl_view = 32'({ctrl_regs_pending[window_camera], global_window && ctrl_regs_enable});
  assign result_frame_view = ctrl_regs_result_frame[window_camera];
  assign crc_view = ctrl_regs_crc[window_camera];
  assign id_view = global_window ? ID_VALUE : '0;
  assign irq_enable_view = global_window ? irq_enable_q : '0;
  assign err_status_view = global_window ? log_regs_err_status : '0;
  assign err_cause_view = global_window ? log_regs_err_cause : '0;
  assign err_frame_view = global_window ? log_regs_err_frame : '0;
  assign err_line_view = global_window ? log_regs_err_line : '0;
  assign watchdog_view = global_window ? watchdog_q : '0;
  assign abort_limit_view = global_window ? abort_limit_q : '0;
  assign bus_timeout_view = global_window ? bus_timeout_q : '0;
  assign counter_view = global_window ? log_regs_counter : '0;
  assign scrub_view = log_regs_scrub_counter[window_camera];
  assign shadow_view = sets_regs_shadow[window_camera];
  assign table_view = table_data_q[window_camera];

  always_comb begin
    read_data = '0;
    case (target)
      TARGET_NONE, TARGET_LSC, TARGET_HIST, TARGET_ZONES: read_data = '0;
      TARGET_CONTROL: begin
        case (word_addr)
          ADDR_ID: read_data = id_view;
          ADDR_CTRL: read_data = ctrl_view;
          ADDR_STATUS: read_data = status;
          ADDR_IRQ_ENABLE: read_data = 32'(irq_enable_view);
          ADDR_ERR_STATUS: read_data = 32'(err_status_view);
          ADDR_ERR_CAUSE: read_data = err_cause_view;
          ADDR_ERR_FRAME: read_data = err_frame_view;
          ADDR_ERR_LINE: read_data = 32'(err_line_view);
          ADDR_WATCHDOG: read_data = watchdog_view;
          ADDR_ABORT_LIMIT: read_data = abort_limit_view;
          ADDR_BUS_TIMEOUT: read_data = 32'(bus_timeout_view);
          ADDR_RESULT_FRAME: read_data = result_frame_view;
          ADDR_CRC_Y: read_data = crc_view.y;
          ADDR_CRC_UV: read_data = crc_view.uv;
          ADDR_CRC_IR: read_data = crc_view.ir;
          default: read_data = '0;
        endcase
      end
      TARGET_COUNTER: begin
        for (int unsigned index = 0; index < COUNTERS; index++) begin
          if (counter_index == COUNTER_INDEX_W'(index)) read_data = counter_view[index];
        end
        if (scrub_target) read_data = scrub_view[scrub_index];
      end
      TARGET_SHADOW: begin
        for (int unsigned word = 0; word < CFG_WORDS; word++) begin
          if (cfg_index == CFG_INDEX_W'(word)) read_data = shadow_view[word];
        end
      end
      TARGET_GHOST, TARGET_SDN, TARGET_TONE, TARGET_NOISE, TARGET_IR: read_data = 32'(table_view);
      default: read_data = '0;
    endcase
  end

  // SEQUENCER
  da_ctrl #(
      .UNITS(UNITS)
  ) u_ctrl (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_ctrl_enable_write   (regs_ctrl_enable_write),
      .regs_ctrl_enable_data    (apb_pwdata[CTRL_ENABLE_BIT]),
      .regs_ctrl_commit         (regs_ctrl_commit),
      .regs_ctrl_written        (regs_ctrl_written),
      .regs_ctrl_history_change (regs_ctrl_history_change),
      .regs_ctrl_tnr_enable     (regs_ctrl_tnr_enable),
      .regs_ctrl_shadow_ir_plane(regs_ctrl_shadow_ir_plane),
      .regs_ctrl_active_ir_plane(regs_ctrl_active_ir_plane),
      .regs_ctrl_fatal          (regs_ctrl_fatal),
      .regs_ctrl_watchdog       (watchdog_q),
      .regs_ctrl_abort_limit    (abort_limit_q),
      .ctrl_regs_enable         (ctrl_regs_enable),
      .ctrl_regs_pending        (ctrl_regs_pending),
      .ctrl_regs_busy           (ctrl_regs_busy),
      .ctrl_regs_in_flight      (ctrl_regs_in_flight),
      .ctrl_regs_fill           (ctrl_regs_fill),
      .ctrl_regs_take           (ctrl_regs_take),
      .ctrl_regs_camera         (ctrl_regs_camera),
      .ctrl_regs_ctx            (ctrl_regs_ctx),
      .ctrl_regs_bank           (ctrl_regs_bank),
      .ctrl_regs_accepted       (ctrl_regs_accepted),
      .ctrl_regs_start_event    (ctrl_regs_start_event),
      .ctrl_regs_done_event     (ctrl_regs_done_event),
      .ctrl_regs_oldest_camera  (ctrl_regs_oldest_camera),
      .ctrl_regs_abort_events   (ctrl_regs_abort_events),
      .ctrl_regs_bus_hang       (ctrl_regs_bus_hang),
      .ctrl_regs_watchdog_fault (ctrl_regs_watchdog_fault),
      .ctrl_regs_hang_fault     (ctrl_regs_hang_fault),
      .ctrl_regs_results_valid  (ctrl_regs_results_valid),
      .ctrl_regs_result_frame   (ctrl_regs_result_frame),
      .ctrl_regs_crc            (ctrl_regs_crc),
      .lsc_regs_init_done       (lsc_regs_init_done),
      .align_ctrl_frame_start   (align_ctrl_frame_start),
      .align_ctrl_frame_accept  (align_ctrl_frame_accept),
      .align_ctrl_frame_camera  (align_ctrl_frame_camera),
      .out_ctrl_sof_passed      (out_ctrl_sof_passed),
      .out_ctrl_frame_done      (out_ctrl_frame_done),
      .ref_ctrl_frame_done      (ref_ctrl_frame_done),
      .stats_ctrl_frame_done    (stats_ctrl_frame_done),
      .out_ctrl_crc             (out_ctrl_crc),
      .all_ctrl_idle            (all_ctrl_idle),
      .ctrl_all_abort           (ctrl_all_abort),
      .ctrl_align_enable        (ctrl_align_enable),
      .ctrl_align_hold_start    (ctrl_align_hold_start),
      .ctrl_align_stamp         (ctrl_align_stamp),
      .ctrl_lsc_bank_in_use     (ctrl_lsc_bank_in_use),
      .ctrl_ref_valid           (ctrl_ref_valid),
      .ctrl_ref_stamp           (ctrl_ref_stamp),
      .ctrl_ref_scrub           (ctrl_ref_scrub),
      .ctrl_ref_scrub_buffer    (ctrl_ref_scrub_buffer),
      .ctrl_stats_frame_done    (ctrl_stats_frame_done)
  );

endmodule
