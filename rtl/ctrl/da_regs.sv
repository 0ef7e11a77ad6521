// APB register file: shadow set, contexts, tables, counters and error log.
module da_regs
  import da_pkg::*;
  import da_regs_pkg::*;
#(
    parameter int unsigned UNITS = 10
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
    output cfg_t       [1:0] regs_all_cfg,
    output ghost_lut_t [1:0] regs_merge_ghost,
    output sdn_lut_t   [1:0] regs_sdn_lut,
    output tone_lut_t  [1:0] regs_tone_lut,
    output noise_lut_t [1:0] regs_tnr_noise,
    output table_req_t       regs_lsc_req,
    input  table_rsp_t       lsc_regs_rsp,
    input  logic             lsc_regs_init_done,
    input  events_t          all_regs_events,

    // FRAME CONTROL
    output logic               ctrl_all_abort,
    output logic               ctrl_align_enable,
    output logic               ctrl_align_hold_start,
    output stamp_t             ctrl_align_stamp,
    output logic   [      1:0] ctrl_lsc_bank_in_use,
    output logic               ctrl_ref_valid,
    output stamp_t             ctrl_ref_stamp,
    input  logic               align_ctrl_frame_start,
    input  logic               align_ctrl_frame_accept,
    input  logic               out_ctrl_sof_passed,
    input  logic               out_ctrl_frame_done,
    input  logic               ref_ctrl_frame_done,
    input  fault_t             align_ctrl_fault,
    input  fault_t             fe_ctrl_fault,
    input  fault_t             out_ctrl_fault,
    input  logic   [UNITS-1:0] all_ctrl_idle,

    // PROTECTED BUFFERS
    input buffer_events_t [BUFFER_SOURCES-1:0] all_regs_buffer,

    output logic irq
);

  localparam int unsigned SOURCES = 4;  // fault inputs, highest priority first
  localparam int unsigned CFG_INDEX_W = $clog2(CFG_WORDS);
  localparam int unsigned COUNTER_INDEX_W = $clog2(COUNTERS);
  localparam int unsigned GHOST_INDEX_W = $clog2(GHOST_ENTRIES);
  localparam int unsigned SDN_INDEX_W = $clog2(SDN_ENTRIES);
  localparam int unsigned TONE_INDEX_W = $clog2(TONE_ENTRIES);
  localparam int unsigned NOISE_INDEX_W = $clog2(NOISE_ENTRIES);
  localparam int unsigned BUFFER_SUM_W = $clog2(BUFFER_SOURCES * ((1 << EVENT_W) - 1) + 1);

  typedef enum logic [3:0] {
    TARGET_NONE,
    TARGET_CONTROL,
    TARGET_COUNTER,
    TARGET_SHADOW,
    TARGET_LSC,
    TARGET_GHOST,
    TARGET_SDN,
    TARGET_TONE,
    TARGET_NOISE
  } target_e;

  function automatic logic in_window(input apb_addr_t addr, input apb_addr_t base,
                                     input int unsigned entries);
    return addr >= base && 32'(addr) < 32'(base) + 4 * entries;
  endfunction

  // SEQUENCER INTERFACE
  logic ctrl_regs_enable;
  logic ctrl_regs_pending;
  logic ctrl_regs_busy;
  logic [1:0] ctrl_regs_in_flight;
  logic ctrl_regs_fill;
  logic ctrl_regs_take;
  logic ctrl_regs_ctx;
  logic [TABLES-1:0] ctrl_regs_bank;
  logic [31:0] ctrl_regs_accepted;
  logic ctrl_regs_start_event;
  logic ctrl_regs_done_event;
  logic [31:0] ctrl_regs_abort_events;
  logic regs_ctrl_enable_write;
  logic regs_ctrl_commit;
  logic [TABLES-1:0] regs_ctrl_written;
  logic regs_ctrl_history_change;
  logic regs_ctrl_fatal;
  logic [TABLES-1:0] shadow_bank;

  // ADDRESS DECODE
  target_e target;
  logic [COUNTER_INDEX_W-1:0] counter_index;
  logic [CFG_INDEX_W-1:0] cfg_index;
  logic [TABLE_ADDR_W-1:0] lsc_index;
  logic [GHOST_INDEX_W-1:0] ghost_index;
  logic [SDN_INDEX_W-1:0] sdn_index;
  logic [TONE_INDEX_W-1:0] tone_index;
  logic [NOISE_INDEX_W-1:0] noise_index;
  apb_addr_t word_addr;

  assign word_addr = {apb_paddr[APB_ADDR_W-1:2], 2'b00};

  always_comb begin
    target = TARGET_NONE;
    if (in_window(word_addr, ADDR_ID, 8)) target = TARGET_CONTROL;
    if (in_window(word_addr, ADDR_COUNTER_BASE, COUNTERS)) target = TARGET_COUNTER;
    if (in_window(word_addr, CFG_BASE, CFG_WORDS)) target = TARGET_SHADOW;
    if (in_window(word_addr, ADDR_LSC_BASE, LSC_ENTRIES)) target = TARGET_LSC;
    if (in_window(word_addr, ADDR_GHOST_BASE, GHOST_ENTRIES)) target = TARGET_GHOST;
    if (in_window(word_addr, ADDR_SDN_BASE, SDN_ENTRIES)) target = TARGET_SDN;
    if (in_window(word_addr, ADDR_TONE_BASE, TONE_ENTRIES)) target = TARGET_TONE;
    if (in_window(word_addr, ADDR_NOISE_BASE, NOISE_ENTRIES)) target = TARGET_NOISE;
  end

  // The counter window is 27 words from word 16, so five address bits
  // taken modulo 32 give the index directly.
  assign counter_index = apb_paddr[2+:COUNTER_INDEX_W] - ADDR_COUNTER_BASE[2+:COUNTER_INDEX_W];
  assign cfg_index = apb_paddr[2+:CFG_INDEX_W];
  assign lsc_index = apb_paddr[2+:TABLE_ADDR_W];
  assign ghost_index = apb_paddr[2+:GHOST_INDEX_W];
  assign sdn_index = apb_paddr[2+:SDN_INDEX_W];
  assign tone_index = apb_paddr[2+:TONE_INDEX_W];
  assign noise_index = apb_paddr[2+:NOISE_INDEX_W];

  // APB RESPONSE
  // The response is decided in the setup or wait cycle and registered, so
  // PREADY rises one cycle later. Writes take effect at the edge that ends
  // the transfer, never earlier. Reads of the flop tables take one wait state
  // to give the 256-way entry select a cycle of its own.
  logic table_target;
  logic flop_table_read;
  logic table_read_q;
  logic [GHOST_W-1:0] table_data_q;
  logic [GHOST_W-1:0] table_data;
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

  assign table_target = target inside {TARGET_LSC, TARGET_GHOST, TARGET_SDN, TARGET_TONE,
                                       TARGET_NOISE};
  assign refuse = apb_pwrite && ctrl_regs_busy && (table_target || target == TARGET_SHADOW);
  assign flop_table_read = !apb_pwrite &&
      target inside {TARGET_GHOST, TARGET_SDN, TARGET_TONE, TARGET_NOISE};
  assign held = table_target && !lsc_regs_init_done;
  assign apb_open = apb_psel && !apb_pready_q && !lsc_req_q.valid && !held;
  assign respond_now = apb_open && (target != TARGET_LSC || refuse) &&
      (!flop_table_read || table_read_q);
  assign lsc_issue = apb_open && target == TARGET_LSC && !refuse;
  assign lsc_return = lsc_req_q.valid && lsc_regs_rsp.ready;
  assign apb_write = apb_psel && apb_penable && apb_pready_q && apb_pwrite && !apb_pslverr_q;

  // WRITE SELECTS
  // A write completes one cycle after its response was decided, with the same address, so the
  // selects of the counters and the shadow words are decoded a cycle ahead. This keeps the
  // address decode off the path from the APB inputs into those registers.
  logic [COUNTERS-1:0] counter_select_q;
  logic [CFG_WORDS-1:0] shadow_select_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_select_q <= '0;
      shadow_select_q  <= '0;
    end else if (apb_psel) begin
      counter_select_q <= COUNTERS'(target == TARGET_COUNTER) << counter_index;
      shadow_select_q  <= CFG_WORDS'(target == TARGET_SHADOW) << cfg_index;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_pready_q  <= 1'b0;
      apb_pslverr_q <= 1'b0;
    end else begin
      apb_pready_q  <= respond_now || lsc_return;
      apb_pslverr_q <= respond_now && refuse;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_prdata_q <= '0;
    end else if (respond_now || lsc_return) begin
      if (lsc_return) begin
        apb_prdata_q <= lsc_req_q.write ? '0 : lsc_regs_rsp.rdata & LSC_ENTRY_MASK;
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
      table_data_q <= table_data;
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
      lsc_req_q.valid <= 1'b1;
      lsc_req_q.write <= apb_pwrite;
      lsc_req_q.bank  <= shadow_bank[TBL_LSC];
      lsc_req_q.index <= lsc_index;
      lsc_req_q.wdata <= apb_pwdata & LSC_ENTRY_MASK;
    end else if (lsc_return) begin
      lsc_req_q.valid <= 1'b0;
    end
  end

  assign regs_lsc_req = lsc_req_q;

  // CONTROL REGISTERS
  logic control_write;
  logic [CAUSES-1:0] irq_enable_q;
  logic [CAUSES-1:0] irq_enable_next;

  assign control_write = apb_write && target == TARGET_CONTROL;
  assign regs_ctrl_enable_write = control_write && word_addr == ADDR_CTRL;
  assign regs_ctrl_commit = regs_ctrl_enable_write && apb_pwdata[CTRL_COMMIT_BIT];
  assign irq_enable_next = control_write && word_addr == ADDR_IRQ_ENABLE ?
      apb_pwdata[CAUSES-1:0] & CAUSE_MASK : irq_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= IRQ_ENABLE_RESET;
    end else begin
      irq_enable_q <= irq_enable_next;
    end
  end

  // SHADOW SET
  cfg_words_t shadow_q;
  logic [CFG_WORDS-1:0] shadow_write;

  assign shadow_write = apb_write ? shadow_select_q : '0;

  for (genvar word = 0; word < CFG_WORDS; word++) begin : g_shadow
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow_q[word] <= CFG_RESET[word];
      end else if (shadow_write[word]) begin
        shadow_q[word] <= apb_pwdata & CFG_MASK[word];
      end
    end
  end

  // CONTEXTS
  cfg_t [1:0] context_q;
  cfg_t newest;

  assign newest = context_q[ctrl_regs_ctx];

  for (genvar ctx = 0; ctx < 2; ctx++) begin : g_context
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        context_q[ctx] <= cfg_from_words(CFG_RESET);
      end else if (ctrl_regs_fill && ctrl_regs_ctx != ctx[0]) begin
        context_q[ctx] <= ctrl_regs_take ? cfg_from_words(shadow_q) : newest;
      end
    end
  end

  assign regs_all_cfg = context_q;

  // HISTORY CHANGE
  // Kept as a flag from the next shadow set and the next newest context, so
  // that the stamp is only a few gates from flops.
  typedef struct packed {
    logic [COL_W-1:0] width;
    logic [ROW_W-1:0] height;
    logic tnr_enable;
    logic [1:0][39:0] ref_base;
    logic [15:0] ref_stride;
  } history_key_t;

  /* verilator lint_off UNUSEDSIGNAL */  // the other settings keep the history
  function automatic history_key_t history_key(input cfg_t cfg);
    history_key_t key;
    key.width = cfg.frame.width;
    key.height = cfg.frame.height;
    key.tnr_enable = cfg.tnr.enable;
    key.ref_base = cfg.tnr.ref_base;
    key.ref_stride = cfg.tnr.ref_stride;
    return key;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  cfg_words_t shadow_next;
  history_key_t shadow_key_next;
  history_key_t newest_key_next;
  logic history_change_q;

  for (genvar word = 0; word < CFG_WORDS; word++) begin : g_shadow_next
    assign shadow_next[word] = shadow_write[word] ? apb_pwdata & CFG_MASK[word] : shadow_q[word];
  end

  assign shadow_key_next = history_key(cfg_from_words(shadow_next));
  assign newest_key_next = ctrl_regs_take ? history_key(cfg_from_words(shadow_q)) :
      history_key(newest);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_change_q <= 1'b0;
    end else begin
      history_change_q <= shadow_key_next != newest_key_next;
    end
  end

  assign regs_ctrl_history_change = history_change_q;

  // TABLES
  logic [ TABLES-1:0] table_write;
  logic [ TABLES-1:0] written_q;
  logic [GHOST_W-1:0] ghost_read;
  logic [  SDN_W-1:0] sdn_read;
  logic [ TONE_W-1:0] tone_read;
  logic [NOISE_W-1:0] noise_read;

  assign shadow_bank = ~ctrl_regs_bank;
  assign table_write[TBL_LSC] = apb_write && target == TARGET_LSC;
  assign table_write[TBL_GHOST] = apb_write && target == TARGET_GHOST;
  assign table_write[TBL_SDN] = apb_write && target == TARGET_SDN;
  assign table_write[TBL_TONE] = apb_write && target == TARGET_TONE;
  assign table_write[TBL_NOISE] = apb_write && target == TARGET_NOISE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (ctrl_regs_take || table_write != '0) begin
      written_q <= (ctrl_regs_take ? '0 : written_q) | table_write;
    end
  end

  assign regs_ctrl_written = written_q;

  da_regs_table #(
      .ENTRIES (GHOST_ENTRIES),
      .WIDTH   (GHOST_W),
      .DEFAULTS(GHOST_DEFAULT)
  ) u_ghost (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_enable(table_write[TBL_GHOST]),
      .write_bank  (shadow_bank[TBL_GHOST]),
      .write_index (ghost_index),
      .write_data  (apb_pwdata[GHOST_W-1:0]),
      .read_bank   (shadow_bank[TBL_GHOST]),
      .read_index  (ghost_index),
      .read_data   (ghost_read),
      .table_banks (regs_merge_ghost)
  );

  da_regs_table #(
      .ENTRIES (SDN_ENTRIES),
      .WIDTH   (SDN_W),
      .DEFAULTS(SDN_DEFAULT)
  ) u_sdn (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_enable(table_write[TBL_SDN]),
      .write_bank  (shadow_bank[TBL_SDN]),
      .write_index (sdn_index),
      .write_data  (apb_pwdata[SDN_W-1:0]),
      .read_bank   (shadow_bank[TBL_SDN]),
      .read_index  (sdn_index),
      .read_data   (sdn_read),
      .table_banks (regs_sdn_lut)
  );

  da_regs_table #(
      .ENTRIES (TONE_ENTRIES),
      .WIDTH   (TONE_W),
      .DEFAULTS(TONE_DEFAULT)
  ) u_tone (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_enable(table_write[TBL_TONE]),
      .write_bank  (shadow_bank[TBL_TONE]),
      .write_index (tone_index),
      .write_data  (apb_pwdata[TONE_W-1:0]),
      .read_bank   (shadow_bank[TBL_TONE]),
      .read_index  (tone_index),
      .read_data   (tone_read),
      .table_banks (regs_tone_lut)
  );

  da_regs_table #(
      .ENTRIES (NOISE_ENTRIES),
      .WIDTH   (NOISE_W),
      .DEFAULTS(NOISE_DEFAULT)
  ) u_noise (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_enable(table_write[TBL_NOISE]),
      .write_bank  (shadow_bank[TBL_NOISE]),
      .write_index (noise_index),
      .write_data  (apb_pwdata[NOISE_W-1:0]),
      .read_bank   (shadow_bank[TBL_NOISE]),
      .read_index  (noise_index),
      .read_data   (noise_read),
      .table_banks (regs_tnr_noise)
  );

  always_comb begin
    table_data = GHOST_W'(tone_read);
    if (target == TARGET_GHOST) table_data = ghost_read;
    if (target == TARGET_SDN) table_data = GHOST_W'(sdn_read);
    if (target == TARGET_NOISE) table_data = noise_read;
  end

  // ERROR LOG
  fault_t [SOURCES-1:0] fault;
  logic [SOURCES-1:0] fault_fatal;
  logic [CAUSES-1:0] cause_set;
  logic [CAUSES-1:0] cause_clear;
  logic [CAUSES-1:0] err_status_q;
  logic [CAUSES-1:0] err_status_next;
  logic log_armed;
  logic log_fault;
  fault_t first_fault;
  logic err_valid_q;
  logic [3:0] err_cause_q;  // fatal causes only
  logic [EXP_IDX_W-1:0] err_exposure_q;
  logic [31:0] err_frame_q;
  row_t err_line_q;
  logic pixel_corrected;
  logic pixel_lost;
  fault_t buffer_fault;

  // PROTECTED BUFFERS
  logic buffer_corrected_any;
  logic buffer_uncorrectable_any;
  logic [BUFFER_SUM_W-1:0] buffer_corrected_sum;

  always_comb begin
    buffer_corrected_any = 1'b0;
    buffer_uncorrectable_any = 1'b0;
    buffer_corrected_sum = '0;
    for (int unsigned source = 0; source < BUFFER_SOURCES; source++) begin
      buffer_corrected_any |= all_regs_buffer[source].corrected != '0;
      buffer_uncorrectable_any |= all_regs_buffer[source].uncorrectable;
      buffer_corrected_sum += BUFFER_SUM_W'(all_regs_buffer[source].corrected);
    end
  end

  // A buffer word carries no line, so the fault logs line and exposure zero.
  always_comb begin
    buffer_fault = '0;
    buffer_fault.valid = buffer_uncorrectable_any;
    buffer_fault.cause = CAUSE_BUFFER_UNCORRECTABLE;
  end

  assign fault = {buffer_fault, out_ctrl_fault, fe_ctrl_fault, align_ctrl_fault};

  assign pixel_corrected = |{all_regs_events.align_corrected, all_regs_events.fe_corrected,
                             all_regs_events.sdn_store.corrected,
                             all_regs_events.dms_store.corrected,
                             all_regs_events.chroma_corrected, all_regs_events.tnr_store.corrected,
                             all_regs_events.tnr_ref.corrected, buffer_corrected_any};
  assign pixel_lost = |{all_regs_events.align_uncorrectable, all_regs_events.fe_uncorrectable,
                        all_regs_events.sdn_store.concealed, all_regs_events.sdn_store.invalid,
                        all_regs_events.dms_store.concealed, all_regs_events.dms_store.invalid,
                        all_regs_events.chroma_uncorrectable, all_regs_events.tnr_store.concealed,
                        all_regs_events.tnr_store.invalid, all_regs_events.tnr_ref.flagged};

  always_comb begin
    cause_set = '0;
    cause_set[CAUSE_PIXEL_CORRECTED] = pixel_corrected;
    cause_set[CAUSE_PIXEL_LOST] = pixel_lost;
    cause_set[CAUSE_TABLE_CORRECTED] = all_regs_events.table_corrected != '0;
    cause_set[CAUSE_REF_READ] = all_regs_events.ref_dma.read_error;
    cause_set[CAUSE_REF_WRITE] = all_regs_events.ref_dma.write_error;
    for (int unsigned source = 0; source < SOURCES; source++) begin
      fault_fatal[source] = fault[source].valid && FATAL_CAUSES[fault[source].cause];
      if (fault[source].valid) cause_set[fault[source].cause] = 1'b1;
    end
    cause_set &= CAUSE_MASK;
  end

  always_comb begin
    first_fault = '0;
    for (int source = SOURCES - 1; source >= 0; source--) begin
      if (fault_fatal[source]) first_fault = fault[source];
    end
  end

  assign cause_clear = control_write && word_addr == ADDR_ERR_STATUS ? apb_pwdata[CAUSES-1:0] : '0;
  assign err_status_next = (err_status_q & ~cause_clear) | cause_set;

  // A clear and a new fault in one cycle count as the clear first, so the
  // new fault is logged when the clear empties the fatal bits.
  assign log_armed = (err_status_q & ~cause_clear & FATAL_CAUSES) == '0;
  assign log_fault = log_armed && first_fault.valid;
  assign regs_ctrl_fatal = first_fault.valid;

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
      err_frame_q <= '0;
      err_line_q <= '0;
    end else if (log_fault) begin
      err_cause_q <= first_fault.cause[3:0];
      err_exposure_q <= first_fault.exposure;
      err_frame_q <= ctrl_regs_accepted;
      err_line_q <= first_fault.line;
    end
  end

  // INTERRUPT
  logic irq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= (err_status_next & irq_enable_next) != '0;
    end
  end

  assign irq = irq_q;

  // EVENT COUNTERS
  counter_t [COUNTERS-1:0] counter_q;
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
    increment[CNT_REF_FLAGGED] = counter_t'(all_regs_events.tnr_ref.flagged);
    increment[CNT_REF_FALLBACK] = counter_t'(all_regs_events.ref_dma.fallback);
    increment[CNT_REF_READ_ERROR] = counter_t'(all_regs_events.ref_dma.read_error);
    increment[CNT_REF_WRITE_ERROR] = counter_t'(all_regs_events.ref_dma.write_error);
  end

  logic [COUNTERS-1:0] counter_clear;

  assign counter_clear = apb_write ? counter_select_q : '0;

  // A clear in the cycle of an increment keeps the increment.
  for (genvar index = 0; index < COUNTERS; index++) begin : g_counter
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter_q[index] <= '0;
      end else if (counter_clear[index] || increment[index] != '0) begin
        counter_q[index] <= (counter_clear[index] ? '0 : counter_q[index]) + increment[index];
      end
    end
  end

  // READ DATA
  status_reg_t status;

  always_comb begin
    status = '0;
    status.idle = ctrl_regs_in_flight == '0 && !ctrl_all_abort;
    status.busy = ctrl_regs_busy;
    status.init_done = lsc_regs_init_done;
    status.aborting = ctrl_all_abort;
    status.in_flight = ctrl_regs_in_flight;
  end

  always_comb begin
    read_data = '0;
    unique case (target)
      TARGET_NONE, TARGET_LSC: read_data = '0;
      TARGET_CONTROL: begin
        case (word_addr)
          ADDR_ID: read_data = ID_VALUE;
          ADDR_CTRL: read_data = 32'({ctrl_regs_pending, ctrl_regs_enable});
          ADDR_STATUS: read_data = status;
          ADDR_IRQ_ENABLE: read_data = 32'(irq_enable_q);
          ADDR_ERR_STATUS: read_data = 32'(err_status_q);
          ADDR_ERR_CAUSE: read_data = {err_valid_q, 21'd0, err_exposure_q, 4'd0, err_cause_q};
          ADDR_ERR_FRAME: read_data = err_frame_q;
          ADDR_ERR_LINE: read_data = 32'(err_line_q);
          default: read_data = '0;
        endcase
      end
      TARGET_COUNTER: begin
        for (int unsigned index = 0; index < COUNTERS; index++) begin
          if (counter_index == COUNTER_INDEX_W'(index)) read_data = counter_q[index];
        end
      end
      TARGET_SHADOW: begin
        for (int unsigned word = 0; word < CFG_WORDS; word++) begin
          if (cfg_index == CFG_INDEX_W'(word)) read_data = shadow_q[word];
        end
      end
      TARGET_GHOST, TARGET_SDN, TARGET_TONE, TARGET_NOISE: read_data = 32'(table_data_q);
    endcase
  end

  // SEQUENCER
  da_ctrl #(
      .UNITS(UNITS)
  ) u_ctrl (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_ctrl_enable_write (regs_ctrl_enable_write),
      .regs_ctrl_enable_data  (apb_pwdata[CTRL_ENABLE_BIT]),
      .regs_ctrl_commit       (regs_ctrl_commit),
      .regs_ctrl_written      (regs_ctrl_written),
      .regs_ctrl_history_change(regs_ctrl_history_change),
      .regs_ctrl_fatal        (regs_ctrl_fatal),
      .ctrl_regs_enable       (ctrl_regs_enable),
      .ctrl_regs_pending      (ctrl_regs_pending),
      .ctrl_regs_busy         (ctrl_regs_busy),
      .ctrl_regs_in_flight    (ctrl_regs_in_flight),
      .ctrl_regs_fill         (ctrl_regs_fill),
      .ctrl_regs_take         (ctrl_regs_take),
      .ctrl_regs_ctx          (ctrl_regs_ctx),
      .ctrl_regs_bank         (ctrl_regs_bank),
      .ctrl_regs_accepted     (ctrl_regs_accepted),
      .ctrl_regs_start_event  (ctrl_regs_start_event),
      .ctrl_regs_done_event   (ctrl_regs_done_event),
      .ctrl_regs_abort_events (ctrl_regs_abort_events),
      .lsc_regs_init_done     (lsc_regs_init_done),
      .align_ctrl_frame_start (align_ctrl_frame_start),
      .align_ctrl_frame_accept(align_ctrl_frame_accept),
      .out_ctrl_sof_passed    (out_ctrl_sof_passed),
      .out_ctrl_frame_done    (out_ctrl_frame_done),
      .ref_ctrl_frame_done    (ref_ctrl_frame_done),
      .all_ctrl_idle          (all_ctrl_idle),
      .ctrl_all_abort         (ctrl_all_abort),
      .ctrl_align_enable      (ctrl_align_enable),
      .ctrl_align_hold_start  (ctrl_align_hold_start),
      .ctrl_align_stamp       (ctrl_align_stamp),
      .ctrl_lsc_bank_in_use   (ctrl_lsc_bank_in_use),
      .ctrl_ref_valid         (ctrl_ref_valid),
      .ctrl_ref_stamp         (ctrl_ref_stamp)
  );

endmodule
