`timescale 1ns / 1ps

// Unit testbench of the register file and the frame sequencer.
module tb_ctrl;

  import da_pkg::*;

  // REGISTER HEADER
  import "DPI-C" function int tb_header_lookup(
    input string name,
    output int unsigned value
  );
  import "DPI-C" function int unsigned tb_cfg_addr(input int unsigned word);
  import "DPI-C" function int unsigned tb_black_addr(
    input int unsigned exposure,
    input int unsigned phase
  );
  import "DPI-C" function int unsigned tb_black_shift(input int unsigned phase);
  import "DPI-C" function int unsigned tb_ccm_coef_addr(
    input int unsigned row,
    input int unsigned col
  );
  import "DPI-C" function int unsigned tb_yuv_coef_addr(
    input int unsigned row,
    input int unsigned col
  );
  import "DPI-C" function int unsigned tb_coef_shift(
    input int unsigned row,
    input int unsigned col
  );
  import "DPI-C" function int unsigned tb_lsc_index(
    input int unsigned channel,
    input int unsigned j,
    input int unsigned i
  );
  import "DPI-C" function int unsigned tb_table_addr(
    input int unsigned base,
    input int unsigned index
  );
  import "DPI-C" function int unsigned tb_ref_base_addr(input int unsigned buffer);
  import "DPI-C" function int unsigned tb_camera_addr(
    input int unsigned camera,
    input int unsigned offset
  );
  import "DPI-C" function int unsigned tb_zone_addr(
    input int unsigned zy,
    input int unsigned zx,
    input int unsigned value
  );

  localparam int unsigned UNITS = 11;
  localparam int unsigned TIMEOUT = 100_000;

  int errors = 0;
  int checks = 0;

  function automatic int unsigned hdr(input string name);
    int unsigned value;
    if (tb_header_lookup(name, value) == 0) begin
      errors++;
      $display("ERROR: register header lacks %s", name);
    end
    return value;
  endfunction

  function automatic void expect_eq(input string what, input logic [63:0] got,
                                    input logic [63:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      $display("ERROR %0t: %s is 0x%0h, expected 0x%0h", $time, what, got, want);
    end
  endfunction

  function automatic void expect_true(input string what, input bit condition);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR %0t: %s", $time, what);
    end
  endfunction

  // DUT
  logic clk = 1'b0;
  logic rst_n;
  logic [16:0] apb_paddr;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  cfg_t [1:0] regs_all_cfg;
  ghost_lut_t [TABLE_BANKS-1:0] regs_merge_ghost;
  sdn_lut_t [TABLE_BANKS-1:0] regs_sdn_lut;
  tone_lut_t [TABLE_BANKS-1:0] regs_tone_lut;
  noise_lut_t [TABLE_BANKS-1:0] regs_tnr_noise;
  tone_lut_t [TABLE_BANKS-1:0] regs_tone_ir_lut;
  timeout_t regs_all_timeout;
  table_req_t regs_lsc_req;
  table_rsp_t lsc_regs_rsp;
  logic lsc_regs_init_done;
  table_req_t regs_stats_req;
  result_rsp_t stats_regs_rsp;
  events_t all_regs_events;
  logic ctrl_all_abort;
  logic ctrl_align_enable;
  logic ctrl_align_hold_start;
  stamp_t [CAMERAS-1:0] ctrl_align_stamp;
  logic [TABLE_BANKS-1:0] ctrl_lsc_bank_in_use;
  logic ctrl_ref_valid;
  stamp_t ctrl_ref_stamp;
  logic ctrl_stats_frame_done;
  logic ctrl_ref_scrub;
  logic ctrl_ref_scrub_buffer;
  frame_cfg_t [CAMERAS-1:0] regs_ref_active_frame;
  tnr_cfg_t [CAMERAS-1:0] regs_ref_active_tnr;
  logic [CAMERAS-1:0] ref_regs_scrubbing;
  logic align_ctrl_frame_start;
  logic align_ctrl_frame_accept;
  logic align_ctrl_frame_camera;
  logic out_ctrl_sof_passed;
  logic out_ctrl_frame_done;
  logic ref_ctrl_frame_done;
  logic stats_ctrl_frame_done;
  plane_crc_t out_ctrl_crc;
  fault_t align_ctrl_fault;
  fault_t fe_ctrl_fault;
  fault_t out_ctrl_fault;
  fault_t out_ctrl_timeout_fault;
  fault_t ref_ctrl_timeout_fault;
  logic [UNITS-1:0] all_ctrl_idle;
  buffer_events_t [BUFFER_SOURCES-1:0] all_regs_buffer;
  logic irq;

  always #0.5 clk = !clk;

  da_regs #(
      .UNITS(UNITS)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .apb_paddr              (apb_paddr),
      .apb_psel               (apb_psel),
      .apb_penable            (apb_penable),
      .apb_pwrite             (apb_pwrite),
      .apb_pwdata             (apb_pwdata),
      .apb_pstrb              (apb_pstrb),
      .apb_pprot              (apb_pprot),
      .apb_prdata             (apb_prdata),
      .apb_pready             (apb_pready),
      .apb_pslverr            (apb_pslverr),
      .regs_all_cfg           (regs_all_cfg),
      .regs_merge_ghost       (regs_merge_ghost),
      .regs_sdn_lut           (regs_sdn_lut),
      .regs_tone_lut          (regs_tone_lut),
      .regs_tnr_noise         (regs_tnr_noise),
      .regs_tone_ir_lut       (regs_tone_ir_lut),
      .regs_all_timeout       (regs_all_timeout),
      .regs_lsc_req           (regs_lsc_req),
      .lsc_regs_rsp           (lsc_regs_rsp),
      .lsc_regs_init_done     (lsc_regs_init_done),
      .regs_stats_req         (regs_stats_req),
      .stats_regs_rsp         (stats_regs_rsp),
      .all_regs_events        (all_regs_events),
      .ctrl_all_abort         (ctrl_all_abort),
      .ctrl_align_enable      (ctrl_align_enable),
      .ctrl_align_hold_start  (ctrl_align_hold_start),
      .ctrl_align_stamp       (ctrl_align_stamp),
      .ctrl_lsc_bank_in_use   (ctrl_lsc_bank_in_use),
      .ctrl_ref_valid         (ctrl_ref_valid),
      .ctrl_ref_stamp         (ctrl_ref_stamp),
      .ctrl_stats_frame_done  (ctrl_stats_frame_done),
      .ctrl_ref_scrub         (ctrl_ref_scrub),
      .ctrl_ref_scrub_buffer  (ctrl_ref_scrub_buffer),
      .regs_ref_active_frame  (regs_ref_active_frame),
      .regs_ref_active_tnr    (regs_ref_active_tnr),
      .ref_regs_scrubbing     (ref_regs_scrubbing),
      .align_ctrl_frame_start (align_ctrl_frame_start),
      .align_ctrl_frame_accept(align_ctrl_frame_accept),
      .align_ctrl_frame_camera(align_ctrl_frame_camera),
      .out_ctrl_sof_passed    (out_ctrl_sof_passed),
      .out_ctrl_frame_done    (out_ctrl_frame_done),
      .ref_ctrl_frame_done    (ref_ctrl_frame_done),
      .stats_ctrl_frame_done  (stats_ctrl_frame_done),
      .out_ctrl_crc           (out_ctrl_crc),
      .align_ctrl_fault       (align_ctrl_fault),
      .fe_ctrl_fault          (fe_ctrl_fault),
      .out_ctrl_fault         (out_ctrl_fault),
      .out_ctrl_timeout_fault (out_ctrl_timeout_fault),
      .ref_ctrl_timeout_fault (ref_ctrl_timeout_fault),
      .all_ctrl_idle          (all_ctrl_idle),
      .all_regs_buffer        (all_regs_buffer),
      .irq                    (irq)
  );

  // LENS-SHADING TABLE MODEL
  // Answers each request after lsc_delay cycles in place of the front end,
  // and keeps the last request for the checks.
  logic [11:0] lsc_memory[TABLE_BANKS][LSC_ENTRIES];
  int lsc_delay = 3;
  int lsc_count = 0;
  int lsc_writes = 0;
  int lsc_wait = -1;
  table_req_t lsc_last;

  always @(negedge clk) begin
    lsc_regs_rsp <= '0;
    if (!rst_n) begin
      lsc_wait = -1;
    end else if (regs_lsc_req.valid) begin
      if (lsc_wait < 0) lsc_wait = lsc_delay;
      if (lsc_wait == 0) begin
        lsc_last = regs_lsc_req;
        lsc_count++;
        lsc_regs_rsp.ready <= 1'b1;
        if (regs_lsc_req.write) begin
          lsc_writes++;
          lsc_memory[{regs_lsc_req.camera, regs_lsc_req.bank}][regs_lsc_req.index] =
              regs_lsc_req.wdata[11:0];
          lsc_regs_rsp.rdata <= $urandom();
        end else begin
          lsc_regs_rsp.rdata <= {
            $urandom_range(1048575, 0),
            lsc_memory[{regs_lsc_req.camera, regs_lsc_req.bank}][regs_lsc_req.index]
          };
        end
      end
      lsc_wait--;
    end
  end

  // ABORT MONITOR
  int abort_rises = 0;
  int abort_length = 0;
  int abort_length_last = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      abort_length = 0;
    end else if (ctrl_all_abort) begin
      if (abort_length == 0) abort_rises++;
      abort_length++;
    end else if (abort_length != 0) begin
      abort_length_last = abort_length;
      abort_length = 0;
    end
  end

  // REGISTER MAP VALUES
  typedef struct {
    string name;
    logic [31:0] reset;
    logic [31:0] mask;
  } shadow_spec_t;

  shadow_spec_t shadow_spec[CFG_WORDS] = '{
      '{"DA_ISP_FRAME_SIZE", 32'h0870_0F00, 32'h0FFF_0FFF},
      '{"DA_ISP_STAGGER", 32'h0, 32'h1F03_1F1F},
      '{"DA_ISP_GAP_LIMIT", 32'h0, 32'h0000_FFFF},
      '{"DA_ISP_BLACK_0_01", 32'h0, 32'h0FFF_0FFF},
      '{"DA_ISP_BLACK_0_23", 32'h0, 32'h0FFF_0FFF},
      '{"DA_ISP_BLACK_1_01", 32'h0, 32'h0FFF_0FFF},
      '{"DA_ISP_BLACK_1_23", 32'h0, 32'h0FFF_0FFF},
      '{"DA_ISP_BLACK_2_01", 32'h0, 32'h0FFF_0FFF},
      '{"DA_ISP_BLACK_2_23", 32'h0, 32'h0FFF_0FFF},
      '{"DA_ISP_WHITE_01", 32'h0FFF_0FFF, 32'h0FFF_0FFF},
      '{"DA_ISP_WHITE_2", 32'h0000_0FFF, 32'h0000_0FFF},
      '{"DA_ISP_DPC", 32'h0, 32'h8000_0FFF},
      '{"DA_ISP_LSC", 32'h0000_0000, 32'h8000_0707},
      '{"DA_ISP_MERGE_RATIO", 32'h0100_0100, 32'hFFFF_FFFF},
      '{"DA_ISP_MERGE_KNEE0", 32'h0000_0FFF, 32'hFFFF_0FFF},
      '{"DA_ISP_MERGE_KNEE1", 32'h0000_0FFF, 32'hFFFF_0FFF},
      '{"DA_ISP_MERGE_CTRL", 32'h0, 32'h0000_0001},
      '{"DA_ISP_SDN_CTRL", 32'h0, 32'h0000_0001},
      '{"DA_ISP_CCM_0", 32'h0000_1000, 32'hFFFF_FFFF},
      '{"DA_ISP_CCM_1", 32'h0, 32'hFFFF_FFFF},
      '{"DA_ISP_CCM_2", 32'h0000_1000, 32'hFFFF_FFFF},
      '{"DA_ISP_CCM_3", 32'h0, 32'hFFFF_FFFF},
      '{"DA_ISP_CCM_4", 32'h0000_1000, 32'h0000_FFFF},
      '{"DA_ISP_CCM_OFF_0", 32'h0, 32'hFFFF_FFFF},
      '{"DA_ISP_CCM_OFF_1", 32'h0, 32'h0000_FFFF},
      '{"DA_ISP_TONE_CTRL", 32'h0, 32'h0000_0003},
      '{"DA_ISP_YUV_0", 32'h16E3_06CE, 32'hFFFF_FFFF},
      '{"DA_ISP_YUV_1", 32'hFC55_024F, 32'hFFFF_FFFF},
      '{"DA_ISP_YUV_2", 32'h1000_F3AB, 32'hFFFF_FFFF},
      '{"DA_ISP_YUV_3", 32'hF178_1000, 32'hFFFF_FFFF},
      '{"DA_ISP_YUV_4", 32'h0000_FE88, 32'h0000_FFFF},
      '{"DA_ISP_YUV_OFF_0", 32'h0200_0000, 32'h03FF_03FF},
      '{"DA_ISP_YUV_OFF_1", 32'h0000_0200, 32'h0000_03FF},
      '{"DA_ISP_Y_BASE_LO", 32'h0, 32'hFFFF_FFFF},
      '{"DA_ISP_Y_BASE_HI", 32'h0, 32'h0000_00FF},
      '{"DA_ISP_UV_BASE_LO", 32'h0, 32'hFFFF_FFFF},
      '{"DA_ISP_UV_BASE_HI", 32'h0, 32'h0000_00FF},
      '{"DA_ISP_STRIDE", 32'h1E00_1E00, 32'hFFFF_FFFF},
      '{"DA_ISP_TNR_CTRL", 32'h0000_0400, 32'h0000_0701},
      '{"DA_ISP_TNR_RAMP", 32'h0800_0020, 32'hFFFF_FFFF},
      '{"DA_ISP_REF_BASE_0_LO", 32'h0, 32'hFFFF_FF00},
      '{"DA_ISP_REF_BASE_0_HI", 32'h0, 32'h0000_00FF},
      '{"DA_ISP_REF_BASE_1_LO", 32'h0, 32'hFFFF_FF00},
      '{"DA_ISP_REF_BASE_1_HI", 32'h0, 32'h0000_00FF},
      '{"DA_ISP_REF_STRIDE", 32'h0000_3C00, 32'h0000_FF00},
      '{"DA_ISP_TONE_GRID", 32'h0000_0303, 32'h0000_0303},
      '{"DA_ISP_LTM_TARGET", 32'd737, 32'h0000_0FFF},
      '{"DA_ISP_LTM_LIMIT", 32'h0400_0040, 32'h0FFF_0FFF},
      '{"DA_ISP_STATS_AWB", 32'h0000_FFFF, 32'h0000_FFFF},
      '{"DA_ISP_EXPOSURES", 32'h0000_0003, 32'h0000_0007},
      '{"DA_ISP_MERGE_RATIO3", 32'h0000_0100, 32'h0000_FFFF},
      '{"DA_ISP_BLACK_3_01", 32'h0, 32'h0FFF_0FFF},
      '{"DA_ISP_BLACK_3_23", 32'h0, 32'h0FFF_0FFF},
      '{"DA_ISP_WHITE_3", 32'h0000_0FFF, 32'h0000_0FFF},
      '{"DA_ISP_MERGE_KNEE2", 32'h0000_0FFF, 32'hFFFF_0FFF},
      '{"DA_ISP_PATTERN", 32'h0, 32'h0000_0F03},
      '{"DA_ISP_CCM_IR_0", 32'h0, 32'hFFFF_FFFF},
      '{"DA_ISP_CCM_IR_1", 32'h0, 32'h0000_FFFF},
      '{"DA_ISP_IR_BASE_LO", 32'h0, 32'hFFFF_FFFF},
      '{"DA_ISP_IR_BASE_HI", 32'h0, 32'h0000_00FF},
      '{"DA_ISP_IR_PLANE", 32'd3840, 32'h8000_FFFF}
  };

  function automatic cfg_words_t spec_reset_words();
    cfg_words_t words;
    for (int unsigned word = 0; word < CFG_WORDS; word++) words[word] = shadow_spec[word].reset;
    return words;
  endfunction

  // Default curves, computed from the formulas of the unit chapters.
  function automatic logic [TONE_W-1:0] tone_node(input int unsigned s);
    return TONE_W'($rtoi($floor(4095.0 * ((real'(s) / 127.0) ** 0.75) + 0.5)));
  endfunction

  function automatic logic [GHOST_W-1:0] ghost_node(input int unsigned k);
    return GHOST_W'($rtoi($floor(12.0 * $sqrt(16.0 + 2.0 ** (real'(k) - 12.0)) + 0.5)));
  endfunction

  function automatic logic [NOISE_W-1:0] noise_node(input int unsigned k);
    real value;
    value = $floor(16384.0 / $sqrt(16.0 + 2.0 ** (real'(k) - 6.0)) + 0.5);
    if (value > 65535.0) value = 65535.0;
    return NOISE_W'($rtoi(value));
  endfunction

  // SIGNAL DRIVERS
  // The testbench drives and samples at the falling edge.
  task automatic idle_inputs();
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '1;
    apb_pprot = '0;
    all_regs_events = '0;
    align_ctrl_frame_start = 1'b0;
    align_ctrl_frame_accept = 1'b0;
    align_ctrl_frame_camera = 1'b0;
    out_ctrl_sof_passed = 1'b0;
    out_ctrl_frame_done = 1'b0;
    ref_ctrl_frame_done = 1'b0;
    stats_ctrl_frame_done = 1'b0;
    out_ctrl_crc = '0;
    align_ctrl_fault = '0;
    fe_ctrl_fault = '0;
    out_ctrl_fault = '0;
    out_ctrl_timeout_fault = '0;
    ref_ctrl_timeout_fault = '0;
    all_ctrl_idle = '1;
    ref_regs_scrubbing = '0;
    clear_buffers();
  endtask

  task automatic do_reset(input bit init_done);
    rst_n = 1'b0;
    idle_inputs();
    lsc_regs_init_done = 1'b0;
    lsc_delay = 3;
    repeat (3) @(negedge clk);
    lsc_regs_init_done = init_done;
    rst_n = 1'b1;
  endtask

  task automatic cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  // One APB transfer, started at a falling edge. Returns at the falling edge
  // after the completing rising edge, with PSEL low.
  task automatic apb_xfer(input bit write, input logic [16:0] addr, input logic [31:0] wdata,
                          output logic [31:0] rdata, output bit slverr, output int waits);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = wdata;
    @(negedge clk);
    apb_penable = 1'b1;
    waits = 0;
    while (!apb_pready) begin
      @(negedge clk);
      waits++;
      if (waits > TIMEOUT) $fatal(1, "APB transfer to 0x%0h never completed", addr);
    end
    rdata  = apb_prdata;
    slverr = apb_pslverr;
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
  endtask

  task automatic reg_write(input logic [16:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit slverr;
    int waits;
    apb_xfer(1'b1, addr, data, rdata, slverr, waits);
    expect_eq($sformatf("PSLVERR of write to 0x%0h", addr), slverr, 0);
  endtask

  task automatic reg_write_refused(input logic [16:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit slverr;
    int waits;
    apb_xfer(1'b1, addr, data, rdata, slverr, waits);
    expect_eq($sformatf("PSLVERR of refused write to 0x%0h", addr), slverr, 1);
  endtask

  task automatic reg_read(input logic [16:0] addr, output logic [31:0] data);
    bit slverr;
    int waits;
    apb_xfer(1'b0, addr, '0, data, slverr, waits);
    expect_eq($sformatf("PSLVERR of read from 0x%0h", addr), slverr, 0);
  endtask

  task automatic reg_expect(input logic [16:0] addr, input logic [31:0] want, input string what);
    logic [31:0] data;
    reg_read(addr, data);
    expect_eq(what, data, want);
  endtask

  // Waits for the cycle in which an APB transfer completes, and returns a
  // moment after its falling edge, so that a pulse driven now lands in it.
  task automatic wait_completion();
    do begin
      @(negedge clk);
      #0.1;
    end while (!(apb_psel && apb_penable && apb_pready));
  endtask

  // The aligner reports a start one cycle after its beat, so an accepted
  // start needs the aligner enabled and not held in the cycle before.
  logic start_allowed_q;

  always @(posedge clk) start_allowed_q <= ctrl_align_enable && !ctrl_align_hold_start;

  task automatic pulse_start(input bit accept, input bit camera = 1'b0);
    if (accept && !start_allowed_q) @(negedge clk);
    align_ctrl_frame_start  = 1'b1;
    align_ctrl_frame_accept = accept;
    align_ctrl_frame_camera = camera;
    @(negedge clk);
    align_ctrl_frame_start  = 1'b0;
    align_ctrl_frame_accept = 1'b0;
    align_ctrl_frame_camera = 1'b0;
  endtask

  task automatic pulse_sof_passed();
    out_ctrl_sof_passed = 1'b1;
    @(negedge clk);
    out_ctrl_sof_passed = 1'b0;
  endtask

  // Every side finishes the frame in the same cycle.
  task automatic pulse_done();
    out_ctrl_frame_done = 1'b1;
    ref_ctrl_frame_done = 1'b1;
    stats_ctrl_frame_done = 1'b1;
    @(negedge clk);
    out_ctrl_frame_done = 1'b0;
    ref_ctrl_frame_done = 1'b0;
    stats_ctrl_frame_done = 1'b0;
  endtask

  task automatic pulse_stats_done();
    stats_ctrl_frame_done = 1'b1;
    @(negedge clk);
    stats_ctrl_frame_done = 1'b0;
  endtask

  task automatic pulse_out_done();
    out_ctrl_frame_done = 1'b1;
    @(negedge clk);
    out_ctrl_frame_done = 1'b0;
  endtask

  // Tests written for two sides let the statistics unit finish with the
  // reference DMA.
  bit stats_with_ref = 1'b1;

  task automatic pulse_ref_done();
    ref_ctrl_frame_done = 1'b1;
    stats_ctrl_frame_done = stats_with_ref;
    @(negedge clk);
    ref_ctrl_frame_done = 1'b0;
    stats_ctrl_frame_done = 1'b0;
  endtask

  function automatic fault_t make_fault(input cause_e cause, input int unsigned exposure,
                                        input int unsigned line);
    fault_t fault;
    fault.valid = 1'b1;
    fault.cause = cause;
    fault.exposure = EXP_IDX_W'(exposure);
    fault.line = ROW_W'(line);
    return fault;
  endfunction

  function automatic fault_t make_camera_fault(input cause_e cause, input int unsigned exposure,
                                               input bit camera, input int unsigned line);
    fault_t fault;
    fault = make_fault(cause, exposure, line);
    fault.camera = camera;
    return fault;
  endfunction

  function automatic void clear_buffers();
    all_regs_buffer = '0;
  endfunction

  function automatic buffer_events_t buffer_event(input int unsigned corrected,
                                                 input bit uncorrectable);
    buffer_events_t events;
    events.corrected = event_count_t'(corrected);
    events.uncorrectable = uncorrectable;
    return events;
  endfunction

  // Raises one report of buffer source 0 (fe) to 7 (output writer) for one cycle.
  task automatic pulse_buffer(input int unsigned source, input buffer_events_t events);
    all_regs_buffer[source] = events;
    @(negedge clk);
    clear_buffers();
  endtask

  task automatic pulse_fault(input int source, input fault_t fault);
    case (source)
      0: align_ctrl_fault = fault;
      1: fe_ctrl_fault = fault;
      4: out_ctrl_timeout_fault = fault;
      5: ref_ctrl_timeout_fault = fault;
      default: out_ctrl_fault = fault;
    endcase
    @(negedge clk);
    align_ctrl_fault = '0;
    fe_ctrl_fault = '0;
    out_ctrl_fault = '0;
    out_ctrl_timeout_fault = '0;
    ref_ctrl_timeout_fault = '0;
  endtask

  task automatic enable_block();
    reg_write(hdr("DA_ISP_CTRL"), hdr("DA_ISP_CTRL_ENABLE_MASK"));
    cycles(1);
    expect_eq("ctrl_align_enable after CTRL.enable", ctrl_align_enable, 1);
  endtask

  task automatic commit();
    reg_write(hdr("DA_ISP_CTRL"), hdr("DA_ISP_CTRL_ENABLE_MASK") | hdr("DA_ISP_CTRL_COMMIT_MASK"));
  endtask

  // The frame-abort events are counted in the cycle after the abort ends.
  task automatic wait_abort_end(output int length);
    length = 0;
    while (ctrl_all_abort) begin
      @(negedge clk);
      length++;
      if (length > TIMEOUT) $fatal(1, "abort never ended");
    end
    @(negedge clk);
  endtask

  // STATUS.results_valid follows the first frame-done event after reset.
  bit results_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) results_seen <= 1'b0;
    else if (ctrl_stats_frame_done) results_seen <= 1'b1;
  end

  function automatic logic [31:0] status_word(input bit idle, input bit busy, input bit init_done,
                                              input bit aborting, input int in_flight);
    return (results_seen ? hdr("DA_ISP_STATUS_RESULTS_VALID_MASK") : 0) | (idle ? hdr("DA_ISP_STATUS_IDLE_MASK") : 0) | (busy ? hdr("DA_ISP_STATUS_BUSY_MASK") : 0)
        | (init_done ? hdr("DA_ISP_STATUS_INIT_DONE_MASK") : 0) |
        (aborting ? hdr("DA_ISP_STATUS_ABORTING_MASK") : 0) |
        (in_flight << hdr("DA_ISP_STATUS_IN_FLIGHT_SHIFT"));
  endfunction

  task automatic expect_busy(input bit busy, input string what);
    logic [31:0] status;
    reg_read(hdr("DA_ISP_STATUS"), status);
    expect_eq({what, ": STATUS.busy"}, (status & hdr("DA_ISP_STATUS_BUSY_MASK")) != 0, busy);
  endtask

  task automatic expect_counter(input string name, input logic [31:0] want);
    reg_expect(hdr(name), want, name);
  endtask

  // HEADER AGAINST THE RTL
  task automatic test_header();
    expect_eq("header CFG_BASE", hdr("DA_ISP_CFG_BASE"), CFG_BASE);
    expect_eq("header CFG_WORDS", hdr("DA_ISP_CFG_WORDS"), CFG_WORDS);
    expect_eq("header FRAME_SIZE", hdr("DA_ISP_FRAME_SIZE"), tb_cfg_addr(CW_FRAME_SIZE));
    expect_eq("header LSC", hdr("DA_ISP_LSC"), tb_cfg_addr(CW_LSC));
    expect_eq("header CCM_4", hdr("DA_ISP_CCM_4"), tb_cfg_addr(CW_CCM_4));
    expect_eq("header STRIDE", hdr("DA_ISP_STRIDE"), tb_cfg_addr(CW_STRIDE));
    for (int unsigned word = 0; word < CFG_WORDS; word++) begin
      expect_eq({"header address of ", shadow_spec[word].name}, hdr(shadow_spec[word].name),
                32'(CFG_BASE) + 4 * word);
    end
    expect_eq("header BLACK_2_23", tb_black_addr(2, 3), tb_cfg_addr(CW_BLACK_2_23));
    expect_eq("header BLACK_1_01", tb_black_addr(1, 1), tb_cfg_addr(CW_BLACK_1_01));
    expect_eq("header BLACK phase 3 shift", tb_black_shift(3), 16);
    expect_eq("header CCM c[1][1]", tb_ccm_coef_addr(1, 1), tb_cfg_addr(CW_CCM_2));
    expect_eq("header CCM c[1][1] shift", tb_coef_shift(1, 1), 0);
    expect_eq("header YUV c[2][1]", tb_yuv_coef_addr(2, 1), tb_cfg_addr(CW_YUV_3));
    expect_eq("header YUV c[2][1] shift", tb_coef_shift(2, 1), 16);
    expect_eq("header LSC entries", hdr("DA_ISP_TBL_LSC_ENTRIES"), LSC_ENTRIES);
    expect_eq("header LSC last node", tb_lsc_index(3, 16, 16), LSC_ENTRIES - 1);
    expect_eq("header GHOST entries", hdr("DA_ISP_TBL_GHOST_ENTRIES"), GHOST_ENTRIES);
    expect_eq("header SDN entries", hdr("DA_ISP_TBL_SDN_ENTRIES"), SDN_ENTRIES);
    expect_eq("header TONE entries", hdr("DA_ISP_TBL_TONE_ENTRIES"), TONE_ENTRIES);
    expect_eq("header TONE entry mask", hdr("DA_ISP_TBL_TONE_ENTRY_MASK"), (1 << TONE_W) - 1);
    expect_eq("header NOISE entries", hdr("DA_ISP_TBL_NOISE_ENTRIES"), NOISE_ENTRIES);
    expect_eq("header NOISE entry mask", hdr("DA_ISP_TBL_NOISE_ENTRY_MASK"), (1 << NOISE_W) - 1);
    expect_eq("header TNR_CTRL", hdr("DA_ISP_TNR_CTRL"), tb_cfg_addr(CW_TNR_CTRL));
    expect_eq("header REF_STRIDE", hdr("DA_ISP_REF_STRIDE"), tb_cfg_addr(CW_REF_STRIDE));
    expect_eq("header REF_BASE_1", tb_ref_base_addr(1), tb_cfg_addr(CW_REF_BASE_1_LO));
    expect_eq("header TNR_CTRL HMAX", hdr("DA_ISP_TNR_CTRL_HMAX_MASK"), 32'h0000_0700);
    expect_eq("header TNR_RAMP slope shift", hdr("DA_ISP_TNR_RAMP_SLOPE_SHIFT"), 16);
    expect_eq("header cause REF_READ", hdr("DA_ISP_CAUSE_REF_READ"), CAUSE_REF_READ);
    expect_eq("header cause REF_WRITE", hdr("DA_ISP_CAUSE_REF_WRITE"), CAUSE_REF_WRITE);
    expect_eq("header counters", hdr("DA_ISP_CNT_COUNT"), da_regs_pkg::COUNTERS);
    expect_eq("header GHOST entry mask", hdr("DA_ISP_TBL_GHOST_ENTRY_MASK"), (1 << GHOST_W) - 1);
    expect_eq("header LSC entry mask", hdr("DA_ISP_TBL_LSC_ENTRY_MASK"), (1 << LSC_GAIN_W) - 1);
    expect_eq("header cause LINE_ORDER", hdr("DA_ISP_CAUSE_LINE_ORDER"), CAUSE_LINE_ORDER);
    expect_eq("header cause OUT_WRITE", hdr("DA_ISP_CAUSE_OUT_WRITE"), CAUSE_OUT_WRITE);
    expect_eq("header cause TABLE_FATAL", hdr("DA_ISP_CAUSE_TABLE_FATAL"), CAUSE_TABLE_FATAL);
    expect_eq("header cause OUT_BUFFER", hdr("DA_ISP_CAUSE_BUFFER_UNCORRECTABLE"), CAUSE_BUFFER_UNCORRECTABLE);
    expect_eq("header cause TABLE_UNUSED_BANK", hdr("DA_ISP_CAUSE_TABLE_UNUSED_BANK"),
              CAUSE_TABLE_UNUSED_BANK);
    expect_eq("header cause BUFFER_UNCORRECTABLE", hdr("DA_ISP_CAUSE_BUFFER_UNCORRECTABLE"),
              CAUSE_BUFFER_UNCORRECTABLE);
    expect_eq("header fatal mask", hdr("DA_ISP_CAUSE_FATAL_MASK"), FATAL_CAUSES);
    expect_eq("header cause mask", hdr("DA_ISP_CAUSE_ALL_MASK"), da_regs_pkg::CAUSE_MASK);
    // Values of the register map
    expect_eq("header ID value", hdr("DA_ISP_ID_VALUE"), 32'hDA15_0002);
    expect_eq("header CTRL", hdr("DA_ISP_CTRL"), 32'h4);
    expect_eq("header ERR_LINE", hdr("DA_ISP_ERR_LINE"), 32'h1C);
    expect_eq("header CNT_FRAME_ABORT", hdr("DA_ISP_CNT_FRAME_ABORT"), 32'h48);
    expect_eq("header CNT_CHROMA_UNCORRECTABLE", hdr("DA_ISP_CNT_CHROMA_UNCORRECTABLE"), 32'h84);
    expect_eq("header CNT_BUFFER_CORRECTED", hdr("DA_ISP_CNT_BUFFER_CORRECTED"), 32'h88);
    expect_eq("header CNT_TNR_CORRECTED", hdr("DA_ISP_CNT_TNR_CORRECTED"), 32'h8C);
    expect_eq("header CNT_REF_WRITE_ERROR", hdr("DA_ISP_CNT_REF_WRITE_ERROR"), 32'hA8);
    expect_eq("header TONE base", hdr("DA_ISP_TBL_TONE_BASE"), 32'hA200);
    expect_eq("header NOISE base", hdr("DA_ISP_TBL_NOISE_BASE"), 32'hA400);
    expect_eq("header fatal mask value", hdr("DA_ISP_CAUSE_FATAL_MASK"), 32'h0000_1FFF);
    expect_eq("header cause mask value", hdr("DA_ISP_CAUSE_ALL_MASK"), 32'h001F_FFFF);
    test_scrub_header();
    expect_eq("header CFG_WORDS value", hdr("DA_ISP_CFG_WORDS"), 61);
  endtask

  // RESET AND FIRST ACCESS
  task automatic test_reset_values();
    logic [31:0] rdata;
    bit slverr;
    int waits;
    logic [15:0] unlisted[12] = '{
        16'h0038,
        16'h003C,
        16'h00AC,
        16'h00FC,
        16'h01F4,
        16'h01FC,
        16'h9210,
        16'hA080,
        16'hA140,
        16'hA480,
        16'hA500,
        16'hFFFC
    };

    $display("test: reset values and first access");
    do_reset(1'b0);
    apb_xfer(1'b0, hdr("DA_ISP_ID"), '0, rdata, slverr, waits);
    expect_eq("ID in the first cycle after reset", rdata, 32'hDA15_0002);
    expect_eq("PSLVERR of the first access", slverr, 0);
    expect_eq("wait states of a register read", waits, 0);

    reg_expect(hdr("DA_ISP_CTRL"), 0, "CTRL reset");
    reg_expect(hdr("DA_ISP_STATUS"), status_word(1, 0, 0, 0, 0), "STATUS reset");
    reg_expect(hdr("DA_ISP_IRQ_ENABLE"), 32'h1FFF, "IRQ_ENABLE reset");
    reg_expect(hdr("DA_ISP_ERR_STATUS"), 0, "ERR_STATUS reset");
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 0, "ERR_CAUSE reset");
    reg_expect(hdr("DA_ISP_ERR_FRAME"), 0, "ERR_FRAME reset");
    reg_expect(hdr("DA_ISP_ERR_LINE"), 0, "ERR_LINE reset");
    for (int unsigned index = 0; index < hdr("DA_ISP_CNT_COUNT"); index++) begin
      reg_expect(16'(hdr("DA_ISP_CNT_BASE") + 4 * index), 0, $sformatf("counter %0d reset", index));
    end
    for (int unsigned word = 0; word < CFG_WORDS; word++) begin
      reg_expect(16'(hdr(shadow_spec[word].name)), shadow_spec[word].reset, {
                 shadow_spec[word].name, " reset"});
    end

    // Unlisted addresses, even in table windows during init
    foreach (unlisted[index]) begin
      apb_xfer(1'b0, unlisted[index], '0, rdata, slverr, waits);
      expect_eq($sformatf("read of unlisted 0x%0h", unlisted[index]), rdata, 0);
      expect_eq($sformatf("PSLVERR of unlisted 0x%0h", unlisted[index]), slverr, 0);
      expect_eq($sformatf("wait states of unlisted 0x%0h", unlisted[index]), waits, 0);
      reg_write(unlisted[index], '1);
      reg_expect(unlisted[index], 0, $sformatf("unlisted 0x%0h after a write", unlisted[index]));
    end

    // Address bits [1:0] are ignored
    reg_expect(16'h0003, 32'hDA15_0002, "ID at byte address 3");
    reg_write(16'h010A, 32'h0000_1234);
    reg_expect(hdr("DA_ISP_GAP_LIMIT"), 32'h0000_1234, "GAP_LIMIT written at byte address 0x10A");

    // Read-only registers ignore writes
    reg_write(hdr("DA_ISP_ID"), 32'h1234_5678);
    reg_write(hdr("DA_ISP_STATUS"), '1);
    reg_write(hdr("DA_ISP_ERR_CAUSE"), '1);
    reg_write(hdr("DA_ISP_ERR_FRAME"), '1);
    reg_write(hdr("DA_ISP_ERR_LINE"), '1);
    reg_expect(hdr("DA_ISP_ID"), 32'hDA15_0002, "ID after a write");
    reg_expect(hdr("DA_ISP_STATUS"), status_word(1, 0, 0, 0, 0), "STATUS after a write");
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 0, "ERR_CAUSE after a write");
    reg_expect(hdr("DA_ISP_ERR_FRAME"), 0, "ERR_FRAME after a write");
    reg_expect(hdr("DA_ISP_ERR_LINE"), 0, "ERR_LINE after a write");

    // Reserved bits of the shadow set read as zero
    for (int unsigned word = 0; word < CFG_WORDS; word++) begin
      reg_write(16'(hdr(shadow_spec[word].name)), '1);
      reg_expect(16'(hdr(shadow_spec[word].name)), shadow_spec[word].mask, {
                 shadow_spec[word].name, " implemented bits"});
    end
    reg_write(hdr("DA_ISP_IRQ_ENABLE"), '1);
    reg_expect(hdr("DA_ISP_IRQ_ENABLE"), 32'h001F_FFFF, "IRQ_ENABLE implemented bits");

    // Reference bases and stride keep 256-byte alignment
    reg_write(hdr("DA_ISP_REF_BASE_0_LO"), 32'h1234_5678);
    reg_write(hdr("DA_ISP_REF_BASE_1_LO"), 32'h0000_01FF);
    reg_write(hdr("DA_ISP_REF_STRIDE"), 32'h0000_3C80);
    reg_expect(hdr("DA_ISP_REF_BASE_0_LO"), 32'h1234_5600, "REF_BASE_0_LO bits [7:0]");
    reg_expect(hdr("DA_ISP_REF_BASE_1_LO"), 32'h0000_0100, "REF_BASE_1_LO bits [7:0]");
    reg_expect(hdr("DA_ISP_REF_STRIDE"), 32'h0000_3C00, "REF_STRIDE bits [7:0]");

    // Outputs out of reset
    expect_eq("ctrl_all_abort out of reset", ctrl_all_abort, 0);
    expect_eq("ctrl_align_enable out of reset", ctrl_align_enable, 0);
    expect_eq("ctrl_align_hold_start out of reset", ctrl_align_hold_start, 0);
    expect_eq("ctrl_lsc_bank_in_use out of reset", ctrl_lsc_bank_in_use, 0);
    expect_eq("irq out of reset", irq, 0);
    expect_eq("LSC request out of reset", regs_lsc_req.valid, 0);
    expect_eq("stamp tag out of reset", ctrl_align_stamp[0].tag, 0);
    expect_eq("stamp ctx out of reset", ctrl_align_stamp[0].ctx, 0);
    expect_eq("stamp banks out of reset", ctrl_align_stamp[0].bank, 0);
    expect_eq("stamp no_history out of reset", ctrl_align_stamp[0].no_history, 1);
    expect_eq("ctrl_ref_valid out of reset", ctrl_ref_valid, 0);
    for (int ctx = 0; ctx < 2; ctx++) begin
      expect_true($sformatf("context %0d holds the reset values", ctx),
                  regs_all_cfg[ctx] == cfg_from_words(spec_reset_words()));
      expect_eq($sformatf("context %0d TNR enable", ctx), regs_all_cfg[ctx].tnr.enable, 0);
      expect_eq($sformatf("context %0d HMAX", ctx), regs_all_cfg[ctx].tnr.hist_max, 4);
      expect_eq($sformatf("context %0d T0", ctx), regs_all_cfg[ctx].tnr.still, 32);
      expect_eq($sformatf("context %0d slope", ctx), regs_all_cfg[ctx].tnr.slope, 16'h0800);
      expect_eq($sformatf("context %0d reference stride", ctx), regs_all_cfg[ctx].tnr.ref_stride,
                15360);
      expect_eq($sformatf("context %0d reference bases", ctx), regs_all_cfg[ctx].tnr.ref_base, 0);
    end
    for (int bank = 0; bank < TABLE_BANKS; bank++) begin
      for (int unsigned s = 0; s < TONE_ENTRIES; s++) begin
        expect_eq($sformatf("TONE bank %0d node %0d default", bank, s), regs_tone_lut[bank][s],
                  tone_node(s));
      end
      for (int unsigned k = 0; k < GHOST_ENTRIES; k++) begin
        expect_eq($sformatf("GHOST bank %0d entry %0d default", bank, k), regs_merge_ghost[bank][k],
                  ghost_node(k));
      end
      expect_eq($sformatf("SDN bank %0d default", bank), regs_sdn_lut[bank], 0);
      for (int unsigned k = 0; k < NOISE_ENTRIES; k++) begin
        expect_eq($sformatf("NOISE bank %0d entry %0d default", bank, k), regs_tnr_noise[bank][k],
                  noise_node(k));
      end
    end
  endtask

  // TABLE ACCESS DURING INIT
  task automatic test_init_wait();
    logic [31:0] rdata;
    bit slverr;
    int waits;
    int unsigned lsc_before;

    $display("test: table access during init");
    do_reset(1'b0);
    fork
      apb_xfer(1'b0, 16'(tb_table_addr(hdr("DA_ISP_TBL_TONE_BASE"), 5)), '0, rdata, slverr, waits);
      begin
        cycles(30);
        lsc_regs_init_done = 1'b1;
      end
    join
    expect_true($sformatf("TONE read held during init (%0d wait states)", waits), waits >= 29);
    expect_eq("TONE node 5 after init", rdata, 32'(tone_node(5)));
    expect_eq("PSLVERR of the held read", slverr, 0);
    reg_expect(hdr("DA_ISP_STATUS"), status_word(1, 0, 1, 0, 0), "STATUS after init");
    apb_xfer(1'b0, 16'(tb_table_addr(hdr("DA_ISP_TBL_TONE_BASE"), 127)), '0, rdata, slverr, waits);
    expect_eq("TONE node 127", rdata, 32'(tone_node(127)));
    expect_eq("wait states of a table read after init", waits, 1);
    apb_xfer(1'b1, 16'(tb_table_addr(hdr("DA_ISP_TBL_SDN_BASE"), 2)), 32'h5A, rdata, slverr, waits);
    expect_eq("wait states of a table write after init", waits, 0);
    apb_xfer(1'b0, 16'(tb_table_addr(hdr("DA_ISP_TBL_SDN_BASE"), 2)), '0, rdata, slverr, waits);
    expect_eq("SDN entry 2", rdata, 32'h5A);

    // A held write is performed once init completes
    do_reset(1'b0);
    fork
      reg_write(16'(tb_table_addr(hdr("DA_ISP_TBL_GHOST_BASE"), 3)), 32'hABCD_1234);
      begin
        cycles(12);
        expect_eq("GHOST entry 3 untouched during init", regs_merge_ghost[1][3], ghost_node(3));
        lsc_regs_init_done = 1'b1;
      end
    join
    expect_eq("GHOST shadow bank entry 3", regs_merge_ghost[1][3], 16'h1234);
    expect_eq("GHOST active bank entry 3", regs_merge_ghost[0][3], ghost_node(3));
    reg_expect(16'(tb_table_addr(hdr("DA_ISP_TBL_GHOST_BASE"), 3)), 32'h1234, "GHOST entry 3");

    // LSC requests wait for init and then for the table port
    do_reset(1'b0);
    lsc_memory[1][100] = 12'h5A5;
    lsc_delay = 40;
    lsc_before = lsc_count;
    fork
      apb_xfer(1'b0, 16'(tb_table_addr(hdr("DA_ISP_TBL_LSC_BASE"), 100)), '0, rdata, slverr, waits);
      begin
        cycles(20);
        expect_eq("LSC request during init", regs_lsc_req.valid, 0);
        lsc_regs_init_done = 1'b1;
      end
    join
    expect_true($sformatf("LSC read held for init and port (%0d wait states)", waits), waits >= 60);
    expect_eq("LSC requests for one read", lsc_count - lsc_before, 1);
    expect_eq("LSC read bank is the shadow bank", lsc_last.bank, 1);
    expect_eq("LSC read index", lsc_last.index, 100);
    expect_eq("LSC read write flag", lsc_last.write, 0);
    expect_eq("LSC read data", rdata, 32'h5A5);

    lsc_delay = 5;
    reg_write(16'(tb_table_addr(hdr("DA_ISP_TBL_LSC_BASE"), tb_lsc_index(3, 16, 16))),
              32'hFFFF_FABC);
    expect_eq("LSC write index", lsc_last.index, LSC_ENTRIES - 1);
    expect_eq("LSC write data", lsc_last.wdata, 32'h0000_0ABC);
    expect_eq("LSC write bank", lsc_last.bank, 1);
    reg_expect(16'(tb_table_addr(hdr("DA_ISP_TBL_LSC_BASE"), LSC_ENTRIES - 1)), 32'h0ABC,
               "LSC entry read back");
  endtask

  // FRAMES, STAMPS AND FRAMES IN FLIGHT
  task automatic test_frames();
    int done = 0;
    int accepted = 0;

    $display("test: frames, stamps and frames in flight");
    do_reset(1'b1);
    enable_block();
    reg_expect(hdr("DA_ISP_STATUS"), status_word(1, 0, 1, 0, 0), "STATUS enabled and idle");

    for (int frame = 0; frame < 20; frame++) begin
      expect_eq($sformatf("frame %0d stamp tag", frame), ctrl_align_stamp[0].tag, frame % 16);
      expect_eq($sformatf("frame %0d stamp ctx", frame), ctrl_align_stamp[0].ctx, frame % 2);
      expect_eq($sformatf("frame %0d stamp banks", frame), ctrl_align_stamp[0].bank, 0);
      expect_eq($sformatf("frame %0d stamp no_history", frame), ctrl_align_stamp[0].no_history,
                frame == 0);
      pulse_start(1'b1);
      accepted++;
      if (accepted - done == 2) begin
        expect_eq("hold_start with two frames in flight", ctrl_align_hold_start, 1);
        reg_expect(hdr("DA_ISP_STATUS"), status_word(0, 0, 1, 0, 2), "STATUS two in flight");
        expect_eq("LSC bank 0 in use", ctrl_lsc_bank_in_use, 2'b01);
        pulse_sof_passed();
        pulse_done();
        done++;
        expect_eq("hold_start after a frame done", ctrl_align_hold_start, 0);
      end else begin
        expect_eq("hold_start with one frame in flight", ctrl_align_hold_start, 0);
        pulse_sof_passed();
      end
    end
    while (done < accepted) begin
      pulse_done();
      done++;
    end
    expect_eq("no LSC bank in use when idle", ctrl_lsc_bank_in_use, 0);
    reg_expect(hdr("DA_ISP_STATUS"), status_word(1, 0, 1, 0, 0), "STATUS after all frames");
    expect_counter("DA_ISP_CNT_FRAME_START", 20);
    expect_counter("DA_ISP_CNT_FRAME_DONE", 20);
    expect_counter("DA_ISP_CNT_FRAME_ABORT", 0);
  endtask

  // COMMITS ON ALTERNATE FRAMES
  cfg_words_t model_shadow;
  cfg_t model_context[2];
  bit model_newest;

  task automatic model_reset();
    model_shadow = spec_reset_words();
    model_context[0] = cfg_from_words(model_shadow);
    model_context[1] = model_context[0];
    model_newest = 1'b1;
  endtask

  // The spec's no-history rule: a commit that changes the frame size, the
  // CFA order, the pattern or its phase, the temporal enable, a reference
  // base or the reference stride.
  function automatic bit voids_history(input cfg_t shadow, input cfg_t newest);
    return shadow.frame.width != newest.frame.width || shadow.frame.height != newest.frame.height
        || shadow.frame.cfa != newest.frame.cfa || shadow.frame.pattern != newest.frame.pattern
        || shadow.frame.phase != newest.frame.phase || shadow.tnr.enable != newest.tnr.enable
        || shadow.tnr.ref_base != newest.tnr.ref_base
        || shadow.tnr.ref_stride != newest.tnr.ref_stride;
  endfunction

  task automatic shadow_write(input int unsigned word, input logic [31:0] data);
    reg_write(16'(hdr(shadow_spec[word].name)), data);
    model_shadow[word] = data & shadow_spec[word].mask;
  endtask

  // Accepts a frame and checks the context it filled.
  task automatic accept_and_check(input bit takes, input string what);
    bit   ctx;
    cfg_t want;
    ctx  = !model_newest;
    want = takes ? cfg_from_words(model_shadow) : model_context[model_newest];
    expect_eq({what, ": stamp ctx"}, ctrl_align_stamp[0].ctx, ctx);
    pulse_start(1'b1);
    expect_true({what, ": filled context"}, regs_all_cfg[ctx] == want);
    expect_true({what, ": other context kept"},
                regs_all_cfg[model_newest] == model_context[model_newest]);
    model_context[ctx] = want;
    model_newest = ctx;
  endtask

  task automatic test_commit_alternate();
    int unsigned word;
    logic [31:0] ctrl;

    $display("test: commits on alternate frames");
    do_reset(1'b1);
    model_reset();
    enable_block();
    for (int frame = 0; frame < 10; frame++) begin
      if (frame % 2 == 0) begin
        for (int count = 0; count < 6; count++) begin
          word = $urandom_range(CFG_WORDS - 1, 1);
          shadow_write(word, $urandom());
        end
        if (frame == 2) shadow_write(CW_FRAME_SIZE, 32'h0438_0780);
        if (frame == 4) shadow_write(CW_FRAME_SIZE, 32'h0438_0780);
        commit();
        reg_read(hdr("DA_ISP_CTRL"), ctrl);
        expect_eq("CTRL reads the pending commit", ctrl, 32'h3);
        expect_busy(1, "after the commit request");
        expect_eq($sformatf("frame %0d no_history", frame), ctrl_align_stamp[0].no_history,
                  frame == 0 || voids_history(cfg_from_words(model_shadow),
                                              model_context[model_newest]));
        accept_and_check(1'b1, $sformatf("frame %0d with a commit", frame));
        reg_expect(hdr("DA_ISP_CTRL"), 32'h1, "CTRL after the commit was taken");
        expect_busy(1, "before the frame passed");
        reg_write_refused(hdr("DA_ISP_GAP_LIMIT"), 32'h2);
        pulse_sof_passed();
        expect_busy(0, "after the frame passed");
      end else begin
        expect_eq($sformatf("frame %0d no_history", frame), ctrl_align_stamp[0].no_history, 0);
        accept_and_check(1'b0, $sformatf("frame %0d without a commit", frame));
        pulse_sof_passed();
      end
      pulse_done();
    end
  endtask

  // COMMIT IN THE CYCLE OF A FRAME START
  task automatic test_commit_start_cycle();
    logic [31:0] rdata;
    bit slverr;
    int waits;

    $display("test: commit written in the cycle of an accepted start");
    do_reset(1'b1);
    model_reset();
    enable_block();
    accept_and_check(1'b0, "first frame");
    pulse_sof_passed();
    pulse_done();

    shadow_write(CW_GAP_LIMIT, 32'h55);
    fork
      commit();
      begin
        wait_completion();
        pulse_start(1'b1);
      end
    join
    expect_true("start in the commit cycle copies the context",
                regs_all_cfg[1] == model_context[0]);
    model_context[1] = model_context[0];
    model_newest = 1'b1;
    reg_expect(hdr("DA_ISP_CTRL"), 32'h3, "commit still pending");
    pulse_sof_passed();
    expect_busy(1, "commit not yet taken");

    // A shadow write while the start takes the commit
    fork
      apb_xfer(1'b1, hdr("DA_ISP_STAGGER"), 32'h0000_0303, rdata, slverr, waits);
      begin
        wait_completion();
        pulse_start(1'b1);
      end
    join
    expect_eq("shadow write as the commit is taken", slverr, 1);
    reg_expect(hdr("DA_ISP_STAGGER"), 0, "STAGGER after the refused write");
    expect_eq("next start takes the commit", regs_all_cfg[0].align.gap_limit, 16'h55);
    model_context[0] = cfg_from_words(model_shadow);
    model_newest = 1'b0;
    expect_true("context 0 from the shadow set", regs_all_cfg[0] == model_context[0]);
    reg_expect(hdr("DA_ISP_CTRL"), 32'h1, "commit taken");
    pulse_done();
    pulse_sof_passed();
    expect_busy(0, "frame passed");
  endtask

  // PARTIAL TABLE COMMITS
  task automatic test_partial_tables();
    logic [3:0] banks;
    int unsigned lsc_before;

    $display("test: partial table commits");
    do_reset(1'b1);
    enable_block();

    for (int unsigned s = 0; s < TONE_ENTRIES; s++) begin
      reg_write(16'(tb_table_addr(hdr("DA_ISP_TBL_TONE_BASE"), s)), 32'(4095 - 32 * s));
    end
    for (int unsigned s = 0; s < TONE_ENTRIES; s++) begin
      expect_eq($sformatf("TONE shadow bank node %0d", s), regs_tone_lut[1][s], 4095 - 32 * s);
      expect_eq($sformatf("TONE active bank node %0d", s), regs_tone_lut[0][s], tone_node(s));
    end
    reg_expect(16'(tb_table_addr(hdr("DA_ISP_TBL_TONE_BASE"), 7)), 4095 - 32 * 7,
               "TONE node 7 reads the shadow bank");
    expect_eq("stamp banks before the commit", ctrl_align_stamp[0].bank, 0);
    commit();
    banks = 0;
    banks[TBL_TONE] = 1'b1;
    expect_eq("stamp banks with a tone commit pending", ctrl_align_stamp[0].bank, banks);
    pulse_start(1'b1);
    expect_eq("stamp banks after the tone commit", ctrl_align_stamp[0].bank, banks);
    pulse_sof_passed();
    pulse_done();
    reg_expect(16'(tb_table_addr(hdr("DA_ISP_TBL_TONE_BASE"), 7)), 32'(tone_node(7)),
               "TONE node 7 reads the new shadow bank");

    // A frame without a commit keeps the banks
    pulse_start(1'b1);
    expect_eq("stamp banks without a commit", ctrl_align_stamp[0].bank, banks);
    expect_eq("LSC bank 0 in use", ctrl_lsc_bank_in_use, 2'b01);
    pulse_sof_passed();
    pulse_done();

    // Ghost and lens shading together
    lsc_before = lsc_writes;
    for (int unsigned k = 0; k < GHOST_ENTRIES; k++) begin
      reg_write(16'(tb_table_addr(hdr("DA_ISP_TBL_GHOST_BASE"), k)), 32'(100 + k));
    end
    for (int unsigned index = 0; index < 8; index++) begin
      reg_write(16'(tb_table_addr(hdr("DA_ISP_TBL_LSC_BASE"), index)), 32'(16'h400 + index));
      expect_eq("LSC write goes to bank 1", lsc_last.bank, 1);
    end
    expect_eq("LSC writes forwarded", lsc_writes - lsc_before, 8);
    commit();
    banks[TBL_GHOST] = 1'b1;
    banks[TBL_LSC]   = 1'b1;
    expect_eq("stamp banks with ghost and LSC pending", ctrl_align_stamp[0].bank, banks);
    pulse_start(1'b1);
    expect_eq("LSC bank 1 in use", ctrl_lsc_bank_in_use, 2'b10);
    pulse_sof_passed();
    expect_eq("GHOST active bank after the commit", regs_merge_ghost[1][31], 131);
    expect_eq("banks kept after ghost and LSC", ctrl_align_stamp[0].bank, banks);

    // The next LSC write goes to bank 0, the shadow bank now
    reg_write(16'(tb_table_addr(hdr("DA_ISP_TBL_LSC_BASE"), 3)), 32'h123);
    expect_eq("LSC write after the switch goes to bank 0", lsc_last.bank, 0);
    commit();
    banks[TBL_LSC] = 1'b0;
    pulse_start(1'b1);
    expect_eq("both LSC banks in use", ctrl_lsc_bank_in_use, 2'b11);
    pulse_sof_passed();
    pulse_done();
    expect_eq("LSC bank 0 in use by the second frame", ctrl_lsc_bank_in_use, 2'b01);
    pulse_done();

    // Tone back to bank 0, the others stay
    for (int unsigned s = 0; s < TONE_ENTRIES; s++) begin
      reg_write(16'(tb_table_addr(hdr("DA_ISP_TBL_TONE_BASE"), s)), 32'(s));
    end
    commit();
    banks[TBL_TONE] = 1'b0;
    expect_eq("stamp banks with a tone commit pending", ctrl_align_stamp[0].bank, banks);
    pulse_start(1'b1);
    expect_eq("TONE bank 0 now holds the new curve", regs_tone_lut[0][100], 100);
    pulse_sof_passed();
    pulse_done();
  endtask

  // BUSY REFUSAL
  task automatic test_busy();
    int unsigned lsc_before;
    logic [31:0] rdata;

    $display("test: busy refusal");
    do_reset(1'b1);
    enable_block();
    commit();
    commit();
    lsc_before = lsc_count;
    reg_write_refused(hdr("DA_ISP_STAGGER"), 32'h0000_0101);
    reg_write_refused(16'(tb_table_addr(hdr("DA_ISP_TBL_GHOST_BASE"), 0)), 32'h7);
    reg_write_refused(16'(tb_table_addr(hdr("DA_ISP_TBL_SDN_BASE"), 15)), 32'h7);
    reg_write_refused(16'(tb_table_addr(hdr("DA_ISP_TBL_TONE_BASE"), 127)), 32'h7);
    reg_write_refused(16'(tb_table_addr(hdr("DA_ISP_TBL_LSC_BASE"), 0)), 32'h7);
    expect_eq("no LSC request for a refused write", lsc_count, lsc_before);
    reg_expect(hdr("DA_ISP_STAGGER"), 0, "STAGGER unchanged");
    reg_expect(16'(tb_table_addr(hdr("DA_ISP_TBL_GHOST_BASE"), 0)), 32'(ghost_node(0)),
               "GHOST unchanged");
    reg_expect(16'(tb_table_addr(hdr("DA_ISP_TBL_SDN_BASE"), 15)), 0, "SDN unchanged");
    reg_expect(16'(tb_table_addr(hdr("DA_ISP_TBL_TONE_BASE"), 127)), 32'(tone_node(127)),
               "TONE unchanged");
    reg_read(16'(tb_table_addr(hdr("DA_ISP_TBL_LSC_BASE"), 0)), rdata);
    expect_eq("LSC read while busy", lsc_count, lsc_before + 1);
    reg_write(hdr("DA_ISP_IRQ_ENABLE"), 32'h0000_01FF);
    reg_write(16'h01F4, 32'h1);
    expect_eq("refused writes left no table written", ctrl_align_stamp[0].bank, 0);

    pulse_start(1'b1);
    reg_expect(hdr("DA_ISP_CTRL"), 32'h1, "two commit requests taken by one start");
    reg_write_refused(hdr("DA_ISP_STAGGER"), 32'h0000_0101);
    pulse_sof_passed();
    expect_busy(0, "after the frame passed");
    reg_write(hdr("DA_ISP_STAGGER"), 32'h0000_0101);
    reg_write(16'(tb_table_addr(hdr("DA_ISP_TBL_SDN_BASE"), 15)), 32'h1_0077);
    reg_expect(16'(tb_table_addr(hdr("DA_ISP_TBL_SDN_BASE"), 15)), 32'h77, "SDN entry 15");
    reg_expect(hdr("DA_ISP_STAGGER"), 32'h0000_0101, "STAGGER written after busy");
    pulse_done();
  endtask

  // COMMIT MEETING AN ABORT
  task automatic test_commit_abort();
    int length;

    $display("test: commit meeting an abort");

    // Pending request survives the abort
    do_reset(1'b1);
    model_reset();
    enable_block();
    accept_and_check(1'b0, "frame before the abort");
    shadow_write(CW_GAP_LIMIT, 32'h77);
    commit();
    pulse_fault(0, make_fault(CAUSE_LINE_LENGTH, 0, 3));
    expect_eq("abort after a fatal fault", ctrl_all_abort, 1);
    expect_busy(1, "during the abort with a commit pending");
    reg_write_refused(hdr("DA_ISP_GAP_LIMIT"), 32'h99);
    wait_abort_end(length);
    reg_expect(hdr("DA_ISP_CTRL"), 32'h3, "commit still pending after the abort");
    expect_busy(1, "after the abort with a commit pending");
    reg_write_refused(hdr("DA_ISP_GAP_LIMIT"), 32'h99);
    reg_write_refused(16'(tb_table_addr(hdr("DA_ISP_TBL_TONE_BASE"), 0)), 32'h99);
    expect_counter("DA_ISP_CNT_FRAME_ABORT", 1);
    expect_eq("no_history after the abort", ctrl_align_stamp[0].no_history, 1);
    accept_and_check(1'b1, "frame after the abort takes the commit");
    expect_eq("GAP_LIMIT of the new frame", regs_all_cfg[model_newest].align.gap_limit, 16'h77);
    expect_busy(1, "commit taken, frame not passed");
    pulse_sof_passed();
    expect_busy(0, "frame passed");
    pulse_done();

    // Taken request ends with the abort
    commit();
    accept_and_check(1'b1, "frame taking the commit");
    pulse_fault(2, make_fault(CAUSE_OUT_WRITE, 0, 9));
    cycles(5);
    expect_busy(1, "during the abort of the taking frame");
    wait_abort_end(length);
    expect_busy(0, "after the abort of the taking frame");
    shadow_write(CW_GAP_LIMIT, 32'h5);

    // Busy waits for the taking frame, not for an older one
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    accept_and_check(1'b0, "older frame");
    commit();
    accept_and_check(1'b1, "taking frame behind an older one");
    pulse_sof_passed();
    expect_busy(1, "after the older frame passed");
    pulse_done();
    pulse_sof_passed();
    expect_busy(0, "after the taking frame passed");
    pulse_done();

    // A stop does not release a pending request
    commit();
    reg_write(hdr("DA_ISP_CTRL"), 0);
    cycles(1);
    expect_eq("abort after the stop", ctrl_all_abort, 1);
    wait_abort_end(length);
    reg_expect(hdr("DA_ISP_CTRL"), 32'h2, "commit pending after the stop");
    expect_busy(1, "after the stop with a commit pending");
  endtask

  // FAULT DURING AN ABORT
  task automatic test_fault_during_abort();
    int length;
    int rises;
    logic [31:0] status;

    $display("test: fault during an abort");
    do_reset(1'b1);
    enable_block();
    pulse_start(1'b1);
    rises = abort_rises;
    pulse_fault(0, make_fault(CAUSE_LINE_ORDER, 1, 10));
    cycles(4);
    pulse_fault(2, make_fault(CAUSE_OUT_WRITE, 0, 20));
    pulse_fault(1, make_fault(CAUSE_TABLE_CORRECTED, 0, 0));
    all_ctrl_idle[7] = 1'b0;
    cycles(40);
    expect_eq("abort waits for the output writer", ctrl_all_abort, 1);
    all_ctrl_idle[7] = 1'b1;
    wait_abort_end(length);
    expect_true($sformatf("abort ends once idle (%0d cycles)", length), length <= 2);
    cycles(1);
    expect_eq("one abort for two faults", abort_rises - rises, 1);
    reg_read(hdr("DA_ISP_ERR_STATUS"), status);
    expect_eq("ERR_STATUS after a fault during an abort", status,
              (1 << CAUSE_LINE_ORDER) | (1 << CAUSE_OUT_WRITE) | (1 << CAUSE_TABLE_CORRECTED));
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 32'h8000_0101, "first fault kept");
    reg_expect(hdr("DA_ISP_ERR_LINE"), 10, "line of the first fault");
    expect_counter("DA_ISP_CNT_FRAME_ABORT", 1);

    // Minimum length with every unit idle
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    pulse_fault(0, make_fault(CAUSE_BEAT_GAP, 0, 0));
    wait_abort_end(length);
    cycles(1);
    expect_eq("abort length with every unit idle", abort_length_last, 16);

    // A fault during an abort is logged when the log is empty
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    reg_write(hdr("DA_ISP_CTRL"), 0);
    cycles(3);
    expect_eq("abort after the stop", ctrl_all_abort, 1);
    pulse_fault(0, make_fault(CAUSE_POOL_OVERFLOW, 2, 44));
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 32'h8000_0206, "fault during a stop logged");
    wait_abort_end(length);
  endtask

  // FRAME START DURING AN ABORT
  task automatic test_start_during_abort();
    int length;

    $display("test: frame start during an abort");
    do_reset(1'b1);
    enable_block();
    pulse_start(1'b1);
    pulse_start(1'b1);
    pulse_fault(1, make_fault(CAUSE_TABLE_FATAL, 0, 0));
    expect_eq("abort on TABLE_FATAL", ctrl_all_abort, 1);
    all_ctrl_idle[3] = 1'b0;
    for (int count = 0; count < 3; count++) begin
      cycles(3);
      pulse_start(1'b0);
    end
    expect_counter("DA_ISP_CNT_FRAME_START", 5);
    expect_counter("DA_ISP_CNT_FRAME_ABORT", 0);
    expect_eq("hold_start during the abort", ctrl_align_hold_start, 1);
    all_ctrl_idle[3] = 1'b1;
    wait_abort_end(length);
    expect_counter("DA_ISP_CNT_FRAME_ABORT", 5);
    expect_counter("DA_ISP_CNT_FRAME_DONE", 0);
    reg_expect(hdr("DA_ISP_STATUS"), status_word(1, 0, 1, 0, 0), "STATUS after the abort");
    expect_eq("hold_start after the abort", ctrl_align_hold_start, 0);
    expect_eq("LSC banks after the abort", ctrl_lsc_bank_in_use, 0);
    expect_eq("aligner enabled after the abort", ctrl_align_enable, 1);
    expect_eq("no_history after the abort", ctrl_align_stamp[0].no_history, 1);
    expect_eq("tag after the abort", ctrl_align_stamp[0].tag, 2);

    // A faulting start with no abort running starts one through its fault
    pulse_start(1'b1);
    expect_eq("no_history cleared by the frame", ctrl_align_stamp[0].no_history, 0);
    align_ctrl_fault = make_fault(CAUSE_FRAME_START, 0, 0);
    pulse_start(1'b0);
    align_ctrl_fault = '0;
    expect_eq("abort from a faulting start", ctrl_all_abort, 1);
    wait_abort_end(length);
    expect_counter("DA_ISP_CNT_FRAME_START", 7);
    expect_counter("DA_ISP_CNT_FRAME_ABORT", 7);

    // Its fault may follow a cycle later
    pulse_start(1'b1);
    pulse_sof_passed();
    pulse_done();
    pulse_start(1'b0);
    pulse_fault(0, make_fault(CAUSE_FRAME_START, 0, 0));
    wait_abort_end(length);
    expect_counter("DA_ISP_CNT_FRAME_START", 9);
    expect_counter("DA_ISP_CNT_FRAME_DONE", 1);
    expect_counter("DA_ISP_CNT_FRAME_ABORT", 8);
  endtask

  // STOP AND ENABLE
  task automatic test_stop();
    int length;
    int rises;
    logic [31:0] status;

    $display("test: stop with and during an abort");
    do_reset(1'b1);
    enable_block();
    pulse_start(1'b1);
    reg_write(hdr("DA_ISP_CTRL"), 0);
    expect_eq("stop raises an abort", ctrl_all_abort, 1);
    expect_eq("aligner disabled by the stop", ctrl_align_enable, 0);
    wait_abort_end(length);
    reg_expect(hdr("DA_ISP_ERR_STATUS"), 0, "stop logs no cause");
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 0, "stop leaves the log empty");
    expect_eq("irq after a stop", irq, 0);
    expect_counter("DA_ISP_CNT_FRAME_ABORT", 1);
    reg_expect(hdr("DA_ISP_STATUS"), status_word(1, 0, 1, 0, 0), "STATUS after the stop");
    cycles(5);
    expect_eq("block stays disabled", ctrl_align_enable, 0);
    pulse_start(1'b0);
    expect_counter("DA_ISP_CNT_FRAME_START", 1);

    // Stop during a running abort
    enable_block();
    expect_eq("no_history after enable", ctrl_align_stamp[0].no_history, 1);
    pulse_start(1'b1);
    rises = abort_rises;
    pulse_fault(0, make_fault(CAUSE_LINE_LENGTH, 0, 1));
    cycles(3);
    reg_write(hdr("DA_ISP_CTRL"), 0);
    cycles(1);
    pulse_start(1'b0);
    wait_abort_end(length);
    cycles(1);
    expect_eq("stop does not lengthen a running abort", abort_length_last, 16);
    expect_eq("stop during an abort starts no other", abort_rises - rises, 1);
    expect_counter("DA_ISP_CNT_FRAME_START", 2);
    expect_counter("DA_ISP_CNT_FRAME_ABORT", 2);
    cycles(3);
    expect_eq("disabled after the abort", ctrl_align_enable, 0);
    reg_read(hdr("DA_ISP_STATUS"), status);
    expect_eq("STATUS after stop during abort", status, status_word(1, 0, 1, 0, 0));

    // Enable during an abort takes effect at its end
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    enable_block();
    pulse_fault(2, make_fault(CAUSE_OUT_WRITE, 0, 1));
    reg_write(hdr("DA_ISP_CTRL"), 0);
    reg_write(hdr("DA_ISP_CTRL"), 1);
    expect_eq("enable waits for the abort", ctrl_align_enable, 0);
    cycles(1);
    pulse_start(1'b0);
    expect_counter("DA_ISP_CNT_FRAME_START", 3);
    wait_abort_end(length);
    expect_eq("enabled when the abort ends", ctrl_align_enable, 1);
    expect_counter("DA_ISP_CNT_FRAME_ABORT", 3);

    // A start beat taken in the cycle of the stop is counted and aborted
    cycles(3);
    reg_write(hdr("DA_ISP_CTRL"), 0);
    pulse_start(1'b1);
    wait_abort_end(length);
    expect_counter("DA_ISP_CNT_FRAME_START", 4);
    expect_counter("DA_ISP_CNT_FRAME_ABORT", 4);

    // Enable before init
    do_reset(1'b0);
    reg_write(hdr("DA_ISP_CTRL"), 1);
    cycles(20);
    expect_eq("enable before init", ctrl_align_enable, 0);
    lsc_regs_init_done = 1'b1;
    cycles(2);
    expect_eq("enable once init is done", ctrl_align_enable, 1);
    expect_eq("no_history of the first frame", ctrl_align_stamp[0].no_history, 1);
  endtask

  // ERROR LOG
  task automatic test_error_log();
    int length;
    logic [31:0] rdata;
    bit slverr;
    int waits;

    $display("test: first-fault log and rearm");
    do_reset(1'b1);
    enable_block();
    for (int frame = 0; frame < 3; frame++) begin
      pulse_start(1'b1);
      pulse_sof_passed();
      pulse_done();
    end
    pulse_fault(0, make_fault(CAUSE_LINE_ORDER, 2, 37));
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 32'h8000_0201, "ERR_CAUSE of the first fault");
    reg_expect(hdr("DA_ISP_ERR_LINE"), 37, "ERR_LINE of the first fault");
    reg_expect(hdr("DA_ISP_ERR_FRAME"), 3, "ERR_FRAME of the first fault");
    wait_abort_end(length);

    pulse_fault(2, make_fault(CAUSE_OUT_WRITE, 0, 99));
    reg_expect(hdr("DA_ISP_ERR_STATUS"), 32'h82, "two fatal causes");
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 32'h8000_0201, "log keeps the first fault");
    wait_abort_end(length);

    reg_write(hdr("DA_ISP_ERR_STATUS"), 32'h2);
    reg_expect(hdr("DA_ISP_ERR_STATUS"), 32'h80, "W1C of one cause");
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 32'h8000_0201, "log kept while a fatal bit remains");
    reg_write(hdr("DA_ISP_ERR_STATUS"), 32'h80);
    reg_expect(hdr("DA_ISP_ERR_STATUS"), 0, "W1C of the last cause");
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 32'h0000_0201, "valid cleared by the last clear");

    pulse_fault(1, make_fault(CAUSE_TABLE_FATAL, 1, 5));
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 32'h8000_0108, "rearmed log");
    reg_expect(hdr("DA_ISP_ERR_LINE"), 5, "rearmed log line");
    wait_abort_end(length);

    // A clear in the cycle a cause is raised leaves the cause set
    fork
      apb_xfer(1'b1, hdr("DA_ISP_ERR_STATUS"), 32'h100, rdata, slverr, waits);
      begin
        wait_completion();
        pulse_fault(1, make_fault(CAUSE_TABLE_FATAL, 0, 6));
      end
    join
    reg_expect(hdr("DA_ISP_ERR_STATUS"), 32'h100, "cause raised during its clear");
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 32'h8000_0008, "fault raised during the clear logged");
    reg_expect(hdr("DA_ISP_ERR_LINE"), 6, "line of the fault raised during the clear");
    wait_abort_end(length);

    // Two sources in one cycle log the aligner's fault
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    align_ctrl_fault = make_fault(CAUSE_BEAT_GAP, 1, 12);
    out_ctrl_fault   = make_fault(CAUSE_OUT_WRITE, 0, 13);
    cycles(1);
    align_ctrl_fault = '0;
    out_ctrl_fault   = '0;
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 32'h8000_0105, "aligner first in one cycle");
    wait_abort_end(length);

    // Both output faults in one cycle log the write error
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    out_ctrl_fault = make_fault(CAUSE_OUT_WRITE, 0, 13);
    all_regs_buffer[BUF_OUT] = buffer_event(0, 1'b1);
    cycles(1);
    out_ctrl_fault = '0;
    clear_buffers();
    reg_expect(hdr("DA_ISP_ERR_STATUS"), (1 << CAUSE_OUT_WRITE) | (1 << CAUSE_BUFFER_UNCORRECTABLE),
               "both output causes set");
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 32'h8000_0007, "write error first in one cycle");
    reg_expect(hdr("DA_ISP_ERR_LINE"), 13, "line of the write error");
    wait_abort_end(length);

    // A burst-buffer fault alone is logged without a line
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    pulse_buffer(BUF_OUT, buffer_event(0, 1'b1));
    expect_eq("abort after a burst-buffer fault", ctrl_all_abort, 1);
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 32'h8000_0009, "burst-buffer fault logged");
    reg_expect(hdr("DA_ISP_ERR_LINE"), 0, "line of the burst-buffer fault");
    wait_abort_end(length);

    // Non-fatal causes neither log nor abort
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    pulse_fault(1, make_fault(CAUSE_TABLE_UNUSED_BANK, 0, 0));
    all_regs_events.sdn_store.concealed = 3'd1;
    cycles(1);
    all_regs_events = '0;
    all_regs_events.chroma_corrected = 3'd2;
    cycles(1);
    all_regs_events = '0;
    all_regs_events.table_corrected = 3'd1;
    cycles(1);
    all_regs_events = '0;
    expect_eq("no abort for non-fatal causes", ctrl_all_abort, 0);
    reg_expect(hdr("DA_ISP_ERR_STATUS"),
               (1 << CAUSE_TABLE_UNUSED_BANK) | (1 << CAUSE_PIXEL_LOST) |
               (1 << CAUSE_PIXEL_CORRECTED) | (1 << CAUSE_TABLE_CORRECTED),
               "non-fatal causes");
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 32'h0000_0009, "non-fatal causes not logged");
    expect_eq("irq for non-fatal causes with the reset enables", irq, 0);
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);

    // Pixel events from the pool and the demosaic store
    all_regs_events.align_uncorrectable = 3'd1;
    cycles(1);
    all_regs_events = '0;
    reg_expect(hdr("DA_ISP_ERR_STATUS"), 1 << CAUSE_PIXEL_LOST, "PIXEL_LOST from the pool");
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    all_regs_events.dms_store.corrected = 3'd7;
    cycles(1);
    all_regs_events = '0;
    reg_expect(hdr("DA_ISP_ERR_STATUS"), 1 << CAUSE_PIXEL_CORRECTED,
               "PIXEL_CORRECTED from the demosaic store");
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);

    // Protected buffer words: corrected from any source, then uncorrectable
    for (int unit = 0; unit < BUFFER_SOURCES; unit++) begin
      pulse_buffer(unit, buffer_event(unit % 2 + 1, 1'b0));
      expect_eq($sformatf("no abort for a corrected buffer word of unit %0d", unit), ctrl_all_abort,
                0);
      reg_expect(hdr("DA_ISP_ERR_STATUS"), 1 << CAUSE_PIXEL_CORRECTED, $sformatf(
                 "PIXEL_CORRECTED from the buffer of unit %0d", unit));
      reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    end
    // The statistics report never aborts, which the statistics window test covers.
    for (int unit = 0; unit < BUF_STATS; unit++) begin
      pulse_buffer(unit, buffer_event(0, 1'b1));
      expect_eq($sformatf("abort after an uncorrectable buffer word of unit %0d", unit),
                ctrl_all_abort, 1);
      reg_expect(hdr("DA_ISP_ERR_STATUS"), 1 << CAUSE_BUFFER_UNCORRECTABLE, $sformatf(
                 "BUFFER_UNCORRECTABLE from unit %0d", unit));
      reg_expect(hdr("DA_ISP_ERR_CAUSE"), 32'h8000_0000 | CAUSE_BUFFER_UNCORRECTABLE, $sformatf(
                 "ERR_CAUSE of the buffer fault of unit %0d", unit));
      reg_expect(hdr("DA_ISP_ERR_LINE"), 0, "ERR_LINE of a buffer fault");
      wait_abort_end(length);
      reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
      reg_expect(hdr("DA_ISP_ERR_CAUSE"), CAUSE_BUFFER_UNCORRECTABLE,
                 "valid cleared by the clear of the buffer cause");
    end

    // A buffer fault in the cycle of an output writer fault is logged second
    out_ctrl_fault = make_fault(CAUSE_OUT_WRITE, 0, 21);
    all_regs_buffer[BUF_TONE].uncorrectable = 1'b1;
    cycles(1);
    out_ctrl_fault = '0;
    clear_buffers();
    reg_expect(hdr("DA_ISP_ERR_STATUS"), (1 << CAUSE_OUT_WRITE) | (1 << CAUSE_BUFFER_UNCORRECTABLE),
               "writer and buffer faults in one cycle");
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 32'h8000_0007, "writer first in one cycle");
    wait_abort_end(length);
    reg_write(hdr("DA_ISP_ERR_STATUS"), 1 << CAUSE_OUT_WRITE);
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 32'h8000_0007, "log kept while the buffer bit remains");

    // Corrected burst-buffer words
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    pulse_buffer(BUF_OUT, buffer_event(2, 1'b0));
    reg_expect(hdr("DA_ISP_ERR_STATUS"), 1 << CAUSE_PIXEL_CORRECTED,
               "PIXEL_CORRECTED from the burst buffers");
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
  endtask

  // EVENT COUNTERS
  task automatic test_counters();
    string names[27] = '{
        "DA_ISP_CNT_FRAME_START",
        "DA_ISP_CNT_FRAME_DONE",
        "DA_ISP_CNT_FRAME_ABORT",
        "DA_ISP_CNT_ALIGN_CORRECTED",
        "DA_ISP_CNT_ALIGN_UNCORRECTABLE",
        "DA_ISP_CNT_FE_CORRECTED",
        "DA_ISP_CNT_FE_UNCORRECTABLE",
        "DA_ISP_CNT_DPC_REPLACED",
        "DA_ISP_CNT_TABLE_CORRECTED",
        "DA_ISP_CNT_GHOST",
        "DA_ISP_CNT_SDN_CORRECTED",
        "DA_ISP_CNT_SDN_CONCEALED",
        "DA_ISP_CNT_SDN_INVALID",
        "DA_ISP_CNT_DMS_CORRECTED",
        "DA_ISP_CNT_DMS_CONCEALED",
        "DA_ISP_CNT_DMS_INVALID",
        "DA_ISP_CNT_CHROMA_CORRECTED",
        "DA_ISP_CNT_CHROMA_UNCORRECTABLE",
        "DA_ISP_CNT_BUFFER_CORRECTED",
        "DA_ISP_CNT_TNR_CORRECTED",
        "DA_ISP_CNT_TNR_CONCEALED",
        "DA_ISP_CNT_TNR_INVALID",
        "DA_ISP_CNT_REF_CORRECTED",
        "DA_ISP_CNT_REF_FLAGGED",
        "DA_ISP_CNT_REF_FALLBACK",
        "DA_ISP_CNT_REF_READ_ERROR",
        "DA_ISP_CNT_REF_WRITE_ERROR"
    };
    logic [31:0] want[27];
    logic [31:0] rdata;
    event_count_t amount;

    $display("test: event counters");
    do_reset(1'b1);
    foreach (want[index]) want[index] = 0;
    for (int index = 3; index < 27; index++) begin
      amount = index >= 24 ? 3'd1 : event_count_t'(index % 7 + 1);
      all_regs_events = '0;
      clear_buffers();
      case (index)
        3: all_regs_events.align_corrected = amount;
        4: all_regs_events.align_uncorrectable = amount;
        5: all_regs_events.fe_corrected = amount;
        6: all_regs_events.fe_uncorrectable = amount;
        7: all_regs_events.dpc_replaced = amount;
        8: all_regs_events.table_corrected = amount;
        9: all_regs_events.ghost = amount;
        10: all_regs_events.sdn_store.corrected = amount;
        11: all_regs_events.sdn_store.concealed = amount;
        12: all_regs_events.sdn_store.invalid = amount;
        13: all_regs_events.dms_store.corrected = amount;
        14: all_regs_events.dms_store.concealed = amount;
        15: all_regs_events.dms_store.invalid = amount;
        16: all_regs_events.chroma_corrected = amount;
        17: all_regs_events.chroma_uncorrectable = amount;
        18: all_regs_buffer[index % BUFFER_SOURCES].corrected = amount;
        19: all_regs_events.tnr_store.corrected = amount;
        20: all_regs_events.tnr_store.concealed = amount;
        21: all_regs_events.tnr_store.invalid = amount;
        22: all_regs_events.tnr_ref.corrected = amount;
        23: all_regs_events.tnr_ref.flagged = amount;
        24: all_regs_events.ref_dma.fallback = 1'b1;
        25: all_regs_events.ref_dma.read_error = 1'b1;
        default: all_regs_events.ref_dma.write_error = 1'b1;
      endcase
      cycles(2);
      all_regs_events = '0;
      clear_buffers();
      want[index] += 2 * amount;
      foreach (names[check_index]) begin
        expect_counter(names[check_index], want[check_index]);
      end
    end

    // Tile-cache failures add to the denoiser's flagged words
    all_regs_events.ref_dma.cache_flagged = 4'd4;
    cycles(1);
    all_regs_events.tnr_ref.flagged = 4'd3;
    cycles(2);
    all_regs_events = '0;
    want[23] += 4 + 2 * (4 + 3);
    foreach (names[check_index]) begin
      expect_counter(names[check_index], want[check_index]);
    end

    // Clear in the cycle of an increment
    all_regs_events.ghost = 3'd5;
    cycles(10);
    all_regs_events = '0;
    expect_counter("DA_ISP_CNT_GHOST", want[9] + 50);
    fork
      reg_write(hdr("DA_ISP_CNT_GHOST"), 32'hDEAD);
      begin
        wait_completion();
        all_regs_events.ghost = 3'd3;
        @(negedge clk);
        all_regs_events = '0;
      end
    join
    expect_counter("DA_ISP_CNT_GHOST", 3);
    reg_write(hdr("DA_ISP_CNT_GHOST"), 0);
    expect_counter("DA_ISP_CNT_GHOST", 0);
    reg_read(hdr("DA_ISP_CNT_DPC_REPLACED"), rdata);
    expect_eq("clear touches one counter", rdata, want[7]);

    // Frame counters clear like the others
    enable_block();
    fork
      reg_write(hdr("DA_ISP_CNT_FRAME_START"), 0);
      begin
        wait_completion();
        pulse_start(1'b1);
      end
    join
    expect_counter("DA_ISP_CNT_FRAME_START", 1);
  endtask

  // INTERRUPT LATENCY
  int irq_latency_max = 0;

  task automatic measure_irq(input int source, input fault_t fault, input string what);
    int latency;
    case (source)
      0: align_ctrl_fault = fault;
      1: fe_ctrl_fault = fault;
      2: out_ctrl_fault = fault;
      3: all_regs_buffer[BUF_OUT].uncorrectable = fault.valid;
      4: all_regs_events.ref_dma.read_error = fault.valid;
      5: all_regs_events.ref_dma.write_error = fault.valid;
      8: out_ctrl_timeout_fault = fault;
      9: ref_ctrl_timeout_fault = fault;
      default: all_regs_buffer[BUF_MERGE].uncorrectable = fault.valid;
    endcase
    latency = 0;
    @(negedge clk);
    align_ctrl_fault = '0;
    fe_ctrl_fault = '0;
    out_ctrl_fault = '0;
    out_ctrl_timeout_fault = '0;
    ref_ctrl_timeout_fault = '0;
    all_regs_events = '0;
    clear_buffers();
    latency = 1;
    while (!irq && latency < 20) begin
      @(negedge clk);
      latency++;
    end
    if (latency > irq_latency_max) irq_latency_max = latency;
    expect_true($sformatf("%s: irq after %0d cycles", what, latency), irq && latency <= 8);
  endtask

  task automatic test_irq();
    int length;

    $display("test: interrupt latency");
    do_reset(1'b1);
    enable_block();
    for (int cause = 0; cause < 10; cause++) begin
      measure_irq(cause == 9 ? 3 : cause == 7 ? 2 : cause == 8 ? 1 : 0, make_fault(
                  cause_e'(cause), 0, 0), $sformatf("cause %0d", cause));
      wait_abort_end(length);
      reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
      cycles(1);
      expect_eq("irq cleared with ERR_STATUS", irq, 0);
    end
    for (int master = 0; master < 2; master++) begin
      measure_irq(8 + master, make_fault(CAUSE_BUS_TIMEOUT, master, 0),
                  $sformatf("BUS_TIMEOUT of master %0d", master));
      wait_abort_end(length);
      reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    end

    // Non-fatal cause, enabled later
    all_regs_events.fe_uncorrectable = 3'd1;
    cycles(1);
    all_regs_events = '0;
    cycles(10);
    expect_eq("irq for a disabled cause", irq, 0);
    reg_write(hdr("DA_ISP_IRQ_ENABLE"), 1 << CAUSE_PIXEL_LOST);
    cycles(1);
    expect_eq("irq once the cause is enabled", irq, 1);
    reg_write(hdr("DA_ISP_IRQ_ENABLE"), 0);
    cycles(1);
    expect_eq("irq once the cause is disabled", irq, 0);
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    reg_write(hdr("DA_ISP_IRQ_ENABLE"), 32'h0007_FFFF);
    cycles(1);
    expect_eq("irq with every cause clear", irq, 0);
    measure_irq(1, make_fault(CAUSE_TABLE_UNUSED_BANK, 0, 0), "TABLE_UNUSED_BANK");
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    measure_irq(4, make_fault(CAUSE_REF_READ, 0, 0), "REF_READ");
    reg_write(hdr("DA_ISP_ERR_STATUS"), 1 << CAUSE_REF_READ);
    cycles(1);
    expect_eq("irq cleared with REF_READ", irq, 0);
    measure_irq(5, make_fault(CAUSE_REF_WRITE, 0, 0), "REF_WRITE");
    expect_eq("no abort for REF_WRITE", ctrl_all_abort, 0);
    reg_write(hdr("DA_ISP_ERR_STATUS"), 1 << CAUSE_REF_WRITE);
    cycles(1);
    expect_eq("irq cleared with REF_WRITE", irq, 0);
  endtask

  // RESET IN MID-TRAFFIC
  task automatic test_reset_mid_traffic();
    logic [31:0] rdata;
    bit slverr;
    int waits;

    $display("test: reset in mid-traffic");
    do_reset(1'b1);
    enable_block();
    pulse_start(1'b1);
    pulse_start(1'b1);
    commit();
    all_ctrl_idle = '0;
    pulse_fault(0, make_fault(CAUSE_LINE_LENGTH, 0, 0));
    all_regs_events.ghost = 3'd7;
    lsc_delay = 1000;
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = 16'(tb_table_addr(hdr("DA_ISP_TBL_LSC_BASE"), 1));
    @(negedge clk);
    apb_penable = 1'b1;
    cycles(5);
    expect_eq("LSC request outstanding", regs_lsc_req.valid, 1);
    expect_eq("abort running", ctrl_all_abort, 1);

    rst_n = 1'b0;
    idle_inputs();
    lsc_delay = 3;
    #0.1;
    expect_eq("PREADY in reset", apb_pready, 0);
    expect_eq("irq in reset", irq, 0);
    expect_eq("abort in reset", ctrl_all_abort, 0);
    expect_eq("LSC request in reset", regs_lsc_req.valid, 0);
    cycles(2);
    rst_n = 1'b1;
    apb_xfer(1'b0, hdr("DA_ISP_STATUS"), '0, rdata, slverr, waits);
    expect_eq("STATUS in the first cycle after reset", rdata, status_word(1, 0, 1, 0, 0));
    expect_eq("wait states after reset", waits, 0);
    reg_expect(hdr("DA_ISP_CTRL"), 0, "CTRL after reset");
    reg_expect(hdr("DA_ISP_ERR_STATUS"), 0, "ERR_STATUS after reset");
    expect_counter("DA_ISP_CNT_GHOST", 0);
    expect_counter("DA_ISP_CNT_FRAME_START", 0);
    expect_eq("stamp tag after reset", ctrl_align_stamp[0].tag, 0);
    reg_expect(16'(tb_table_addr(hdr("DA_ISP_TBL_LSC_BASE"), 1)), 32'(lsc_memory[1][1]),
               "LSC read after reset");
  endtask

  // REFERENCE DMA ANNOUNCEMENTS
  // Every accepted start is announced in the next cycle with the stamp that
  // the start carried, unless an abort begins with it.
  logic announce_due_q = 1'b0;
  stamp_t announce_stamp_q;
  int announcements = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      announce_due_q <= 1'b0;
    end else begin
      if (announce_due_q && ctrl_ref_valid) begin
        announcements++;
        expect_eq("stamp announced to the reference DMA", ctrl_ref_stamp, announce_stamp_q);
      end else if (announce_due_q) begin
        expect_eq("accepted start unannounced outside an abort", ctrl_all_abort, 1);
      end else begin
        expect_eq("announcement without an accepted start", ctrl_ref_valid, 0);
      end
      announce_due_q   <= align_ctrl_frame_start && align_ctrl_frame_accept;
      announce_stamp_q <= ctrl_align_stamp[align_ctrl_frame_camera];
    end
  end

  task automatic test_ref_announce();
    int length;
    int announced_before;
    logic [TABLES-1:0] banks;

    $display("test: reference DMA announcements");
    do_reset(1'b1);
    enable_block();
    announced_before = announcements;
    for (int frame = 0; frame < 5; frame++) begin
      if (frame == 2) begin
        for (int unsigned k = 0; k < NOISE_ENTRIES; k++) begin
          reg_write(16'(tb_table_addr(hdr("DA_ISP_TBL_NOISE_BASE"), k)), 32'(k));
        end
        commit();
      end
      pulse_start(1'b1);
      cycles(1);
      expect_eq($sformatf("frame %0d tag announced", frame), ctrl_ref_stamp.tag, frame);
      expect_eq($sformatf("frame %0d ctx announced", frame), ctrl_ref_stamp.ctx, frame % 2);
      expect_eq($sformatf("frame %0d no_history announced", frame), ctrl_ref_stamp.no_history,
                frame == 0);
      banks = '0;
      banks[TBL_NOISE] = frame >= 2;
      expect_eq($sformatf("frame %0d banks announced", frame), ctrl_ref_stamp.bank, banks);
      pulse_sof_passed();
      pulse_done();
    end
    expect_eq("one announcement per accepted start", announcements - announced_before, 5);

    // Dropped starts are never announced
    announced_before = announcements;
    pulse_start(1'b0);
    pulse_fault(0, make_fault(CAUSE_FRAME_START, 0, 0));
    wait_abort_end(length);
    expect_eq("no announcement for a dropped start", announcements - announced_before, 0);

    // A start accepted as an abort begins
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    announced_before = announcements;
    align_ctrl_fault = make_fault(CAUSE_LINE_ORDER, 0, 0);
    pulse_start(1'b1);
    align_ctrl_fault = '0;
    expect_eq("abort with the accepted start", ctrl_all_abort, 1);
    wait_abort_end(length);
    expect_eq("start accepted into an abort is not announced", announcements - announced_before, 0);
    expect_counter("DA_ISP_CNT_FRAME_ABORT", 2);
  endtask

  // FRAME DONE FROM BOTH WRITERS
  function automatic int frames_in_flight();
    return int'(dut.u_ctrl.ctrl_regs_in_flight);
  endfunction

  task automatic test_done_both();
    int length;

    $display("test: frame done waits for both writers");
    do_reset(1'b1);
    enable_block();

    // Output writer first, then the reference DMA
    pulse_start(1'b1);
    pulse_start(1'b1);
    pulse_out_done();
    expect_eq("frame open with the output done alone", frames_in_flight(), 2);
    expect_counter("DA_ISP_CNT_FRAME_DONE", 0);
    pulse_out_done();
    expect_eq("second output done ends nothing", frames_in_flight(), 2);
    pulse_ref_done();
    expect_eq("oldest frame ends with both", frames_in_flight(), 1);
    expect_counter("DA_ISP_CNT_FRAME_DONE", 1);
    pulse_ref_done();
    expect_eq("second frame ends with its reference done", frames_in_flight(), 0);
    expect_counter("DA_ISP_CNT_FRAME_DONE", 2);

    // Reference DMA ahead by a frame
    pulse_start(1'b1);
    pulse_ref_done();
    pulse_start(1'b1);
    pulse_ref_done();
    expect_eq("reference done alone ends nothing", frames_in_flight(), 2);
    expect_eq("hold with two frames waiting for the writer", ctrl_align_hold_start, 1);
    pulse_out_done();
    expect_eq("first frame ends with its output done", frames_in_flight(), 1);
    pulse_out_done();
    expect_eq("second frame ends with its output done", frames_in_flight(), 0);
    expect_counter("DA_ISP_CNT_FRAME_DONE", 4);

    // Both in one cycle for one frame, then for two different frames
    pulse_start(1'b1);
    pulse_start(1'b1);
    pulse_done();
    expect_eq("both in one cycle", frames_in_flight(), 1);
    pulse_start(1'b1);
    pulse_ref_done();
    pulse_done();
    expect_eq("output done of one frame with the reference done of the next", frames_in_flight(), 1);
    expect_eq("hold released", ctrl_align_hold_start, 0);
    pulse_out_done();
    expect_eq("last frame ends with its output done", frames_in_flight(), 0);
    expect_counter("DA_ISP_CNT_FRAME_DONE", 7);

    // An abort forgets one-sided pulses
    pulse_start(1'b1);
    pulse_out_done();
    pulse_fault(0, make_fault(CAUSE_LINE_LENGTH, 0, 0));
    wait_abort_end(length);
    expect_counter("DA_ISP_CNT_FRAME_ABORT", 1);
    pulse_start(1'b1);
    pulse_ref_done();
    expect_eq("output done from before the abort is gone", frames_in_flight(), 1);
    pulse_out_done();
    expect_eq("frame after the abort ends normally", frames_in_flight(), 0);
    expect_counter("DA_ISP_CNT_FRAME_DONE", 8);

    // Done pulses during an abort are ignored, so both frames end aborted
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    pulse_start(1'b1);
    pulse_start(1'b1);
    all_ctrl_idle[9] = 1'b0;
    pulse_fault(0, make_fault(CAUSE_BEAT_GAP, 0, 0));
    pulse_ref_done();
    cycles(2);
    pulse_out_done();
    all_ctrl_idle[9] = 1'b1;
    wait_abort_end(length);
    expect_counter("DA_ISP_CNT_FRAME_DONE", 8);
    expect_counter("DA_ISP_CNT_FRAME_ABORT", 3);
    expect_eq("nothing in flight after the abort", frames_in_flight(), 0);

    // The units do not gate their pulses, so all three can land in the
    // first cycle of an abort, and the frame still ends aborted
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    pulse_start(1'b1);
    pulse_fault(0, make_fault(CAUSE_BEAT_GAP, 0, 0));
    while (!ctrl_all_abort) @(negedge clk);
    pulse_done();
    wait_abort_end(length);
    cycles(1);
    expect_counter("DA_ISP_CNT_FRAME_DONE", 8);
    expect_counter("DA_ISP_CNT_FRAME_ABORT", 4);
    expect_eq("nothing in flight after the second abort", frames_in_flight(), 0);
  endtask

  // NO-HISTORY RULES
  // Each word below voids the history when a commit changes it.
  task automatic history_case(input int unsigned word, input logic [31:0] data, input bit voids,
                              input string what);
    reg_write(16'(hdr(shadow_spec[word].name)), data);
    commit();
    expect_eq({what, ": no_history with the commit pending"}, ctrl_align_stamp[0].no_history, voids);
    pulse_start(1'b1);
    cycles(1);
    expect_eq({what, ": no_history announced"}, ctrl_ref_stamp.no_history, voids);
    expect_eq({what, ": no_history of the next frame"}, ctrl_align_stamp[0].no_history, 0);
    pulse_sof_passed();
    pulse_done();
  endtask

  task automatic test_history();
    int length;

    $display("test: no-history rules");
    do_reset(1'b1);
    enable_block();
    pulse_start(1'b1);
    pulse_sof_passed();
    pulse_done();
    expect_eq("history usable from the second frame", ctrl_align_stamp[0].no_history, 0);

    history_case(CW_FRAME_SIZE, 32'h0438_0780, 1'b1, "FRAME_SIZE");
    history_case(CW_FRAME_SIZE, 32'h0438_0780, 1'b0, "FRAME_SIZE unchanged");
    history_case(CW_TNR_CTRL, 32'h0000_0401, 1'b1, "TNR_CTRL.enable set");
    history_case(CW_TNR_CTRL, 32'h0000_0701, 1'b0, "TNR_CTRL.hmax");
    history_case(CW_TNR_RAMP, 32'h0100_0040, 1'b0, "TNR_RAMP");
    history_case(CW_REF_BASE_0_LO, 32'h0001_0000, 1'b1, "REF_BASE_0_LO");
    history_case(CW_REF_BASE_0_HI, 32'h0000_0001, 1'b1, "REF_BASE_0_HI");
    history_case(CW_REF_BASE_1_LO, 32'h0100_0000, 1'b1, "REF_BASE_1_LO");
    history_case(CW_REF_BASE_1_HI, 32'h0000_00FF, 1'b1, "REF_BASE_1_HI");
    history_case(CW_REF_STRIDE, 32'h0000_4000, 1'b1, "REF_STRIDE");
    history_case(CW_STRIDE, 32'h2000_2000, 1'b0, "output STRIDE");
    history_case(CW_STAGGER, 32'h0003_0000, 1'b1, "CFA order");
    history_case(CW_EXPOSURES, 32'h0000_0004, 1'b0, "EXPOSURES to four");
    history_case(CW_STAGGER, 32'h1003_0000, 1'b0, "D3");
    history_case(CW_EXPOSURES, 32'h0000_0003, 1'b0, "EXPOSURES to three");
    history_case(CW_TNR_CTRL, 32'h0000_0700, 1'b1, "TNR_CTRL.enable cleared");

    // Pattern, phase and CFA order move the channels
    history_case(CW_PATTERN, 32'h0000_0001, 1'b1, "PATTERN to 2x2 RGB-IR");
    history_case(CW_PATTERN, 32'h0000_0001, 1'b0, "PATTERN unchanged");
    history_case(CW_PATTERN, 32'h0000_0301, 1'b1, "2x2 phase");
    history_case(CW_PATTERN, 32'h0000_0B01, 1'b0, "2x2 phase bit 3, ignored");
    history_case(CW_PATTERN, 32'h0000_0B02, 1'b1, "PATTERN to 4x4 RGB-IR");
    history_case(CW_PATTERN, 32'h0000_0702, 1'b1, "4x4 phase");
    history_case(CW_STAGGER, 32'h0002_0000, 1'b1, "CFA order in an RGB-IR frame");
    history_case(CW_STAGGER, 32'h0002_0101, 1'b0, "D1 and D2");
    history_case(CW_PATTERN, 32'h0000_0700, 1'b1, "PATTERN to Bayer");
    history_case(CW_PATTERN, 32'h0000_0703, 1'b0, "PATTERN code 3 after Bayer");
    history_case(CW_IR_PLANE, 32'h8000_1000, 1'b0, "IR_PLANE");
    history_case(CW_CCM_IR_0, 32'h1234_5678, 1'b0, "CCM_IR_0");

    // A word written and restored before the commit changes nothing
    reg_write(hdr("DA_ISP_REF_STRIDE"), 32'h0000_8000);
    expect_eq("no_history without a commit", ctrl_align_stamp[0].no_history, 0);
    history_case(CW_REF_STRIDE, 32'h0000_4000, 1'b0, "REF_STRIDE restored");

    // A commit without a change, then a change written before the commit
    commit();
    cycles(2);
    expect_eq("commit pending without a change", ctrl_align_stamp[0].no_history, 0);
    pulse_start(1'b1);
    pulse_sof_passed();
    pulse_done();
    reg_write(hdr("DA_ISP_REF_BASE_0_LO"), 32'h0002_0000);
    commit();
    cycles(1);
    expect_eq("change written before the commit", ctrl_align_stamp[0].no_history, 1);
    pulse_start(1'b1);
    pulse_sof_passed();
    pulse_done();

    // A frame without a commit copies the context and keeps the history
    pulse_start(1'b1);
    cycles(1);
    expect_eq("copied context keeps the history", ctrl_ref_stamp.no_history, 0);
    pulse_sof_passed();
    pulse_done();

    // The older rules still hold
    pulse_fault(0, make_fault(CAUSE_LINE_LENGTH, 0, 0));
    wait_abort_end(length);
    expect_eq("no_history after an abort", ctrl_align_stamp[0].no_history, 1);
    pulse_start(1'b1);
    pulse_sof_passed();
    pulse_done();
    reg_write(hdr("DA_ISP_CTRL"), 0);
    wait_abort_end(length);
    enable_block();
    expect_eq("no_history after enable", ctrl_align_stamp[0].no_history, 1);
  endtask

  // NOISE TABLE
  task automatic test_noise_table();
    logic [31:0] rdata;
    bit slverr;
    int waits;
    logic [TABLES-1:0] banks;

    $display("test: noise table window");
    do_reset(1'b0);
    fork
      apb_xfer(1'b0, 16'(tb_table_addr(hdr("DA_ISP_TBL_NOISE_BASE"), 18)), '0, rdata, slverr, waits);
      begin
        cycles(25);
        lsc_regs_init_done = 1'b1;
      end
    join
    expect_true($sformatf("NOISE read held during init (%0d wait states)", waits), waits >= 24);
    expect_eq("NOISE entry 18 default", rdata, 32'(noise_node(18)));
    for (int unsigned k = 0; k < NOISE_ENTRIES; k++) begin
      apb_xfer(1'b0, 16'(tb_table_addr(hdr("DA_ISP_TBL_NOISE_BASE"), k)), '0, rdata, slverr, waits);
      expect_eq($sformatf("NOISE entry %0d read", k), rdata, 32'(noise_node(k)));
      expect_eq("wait states of a NOISE read", waits, 1);
    end

    // Writes reach the shadow bank, masked to 16 bits
    enable_block();
    for (int unsigned k = 0; k < NOISE_ENTRIES; k++) begin
      apb_xfer(1'b1, 16'(tb_table_addr(hdr("DA_ISP_TBL_NOISE_BASE"), k)), 32'hABCD_0000 | (k * 977),
               rdata, slverr, waits);
      expect_eq("wait states of a NOISE write", waits, 0);
    end
    for (int unsigned k = 0; k < NOISE_ENTRIES; k++) begin
      expect_eq($sformatf("NOISE shadow bank entry %0d", k), regs_tnr_noise[1][k], 16'(k * 977));
      expect_eq($sformatf("NOISE active bank entry %0d", k), regs_tnr_noise[0][k], noise_node(k));
    end
    reg_expect(16'(tb_table_addr(hdr("DA_ISP_TBL_NOISE_BASE"), 31)), 31 * 977,
               "NOISE entry 31 reads the shadow bank");

    // The commit switches the noise bank alone
    commit();
    banks = '0;
    banks[TBL_NOISE] = 1'b1;
    expect_eq("stamp banks with a noise commit pending", ctrl_align_stamp[0].bank, banks);
    reg_write_refused(16'(tb_table_addr(hdr("DA_ISP_TBL_NOISE_BASE"), 0)), 32'h1);
    pulse_start(1'b1);
    expect_eq("stamp banks after the noise commit", ctrl_align_stamp[0].bank, banks);
    reg_write_refused(16'(tb_table_addr(hdr("DA_ISP_TBL_NOISE_BASE"), 0)), 32'h1);
    pulse_sof_passed();
    pulse_done();
    expect_eq("refused write left bank 1", regs_tnr_noise[1][0], 0);
    expect_eq("refused write left bank 0", regs_tnr_noise[0][0], noise_node(0));
    reg_expect(16'(tb_table_addr(hdr("DA_ISP_TBL_NOISE_BASE"), 5)), 32'(noise_node(5)),
               "NOISE reads the new shadow bank");

    // A frame without a commit keeps the bank
    pulse_start(1'b1);
    expect_eq("noise bank kept without a commit", ctrl_align_stamp[0].bank, banks);
    pulse_sof_passed();
    pulse_done();
  endtask

  // REFERENCE CAUSES AND TEMPORAL PIXEL EVENTS
  task automatic test_ref_causes();
    int length;
    logic [31:0] status;

    $display("test: reference causes and temporal pixel events");
    do_reset(1'b1);
    enable_block();
    pulse_start(1'b1);

    all_regs_events.ref_dma.read_error = 1'b1;
    cycles(1);
    all_regs_events = '0;
    expect_eq("no abort for REF_READ", ctrl_all_abort, 0);
    reg_expect(hdr("DA_ISP_ERR_STATUS"), 32'h0002_0000, "REF_READ sets bit 17");
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 0, "REF_READ not logged");
    expect_eq("irq for REF_READ with the reset enables", irq, 0);
    all_regs_events.ref_dma.write_error = 1'b1;
    cycles(1);
    all_regs_events = '0;
    reg_expect(hdr("DA_ISP_ERR_STATUS"), 32'h0006_0000, "REF_WRITE sets bit 18");
    expect_eq("no abort for REF_WRITE", ctrl_all_abort, 0);
    reg_write(hdr("DA_ISP_ERR_STATUS"), 32'h0002_0000);
    reg_expect(hdr("DA_ISP_ERR_STATUS"), 32'h0004_0000, "W1C of bit 17 alone");
    reg_write(hdr("DA_ISP_ERR_STATUS"), 32'hFFF8_0000);
    reg_expect(hdr("DA_ISP_ERR_STATUS"), 32'h0004_0000, "reserved bits clear nothing");
    reg_write(hdr("DA_ISP_ERR_STATUS"), 32'h0004_0000);
    reg_expect(hdr("DA_ISP_ERR_STATUS"), 0, "W1C of bit 18");
    expect_counter("DA_ISP_CNT_REF_READ_ERROR", 1);
    expect_counter("DA_ISP_CNT_REF_WRITE_ERROR", 1);

    // Temporal denoiser events set the pixel causes
    all_regs_events.tnr_store.corrected = 3'd1;
    cycles(1);
    all_regs_events = '0;
    reg_expect(hdr("DA_ISP_ERR_STATUS"), 1 << CAUSE_PIXEL_CORRECTED, "PIXEL_CORRECTED from tnr store");
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    all_regs_events.tnr_ref.corrected = 3'd2;
    cycles(1);
    all_regs_events = '0;
    reg_expect(hdr("DA_ISP_ERR_STATUS"), 1 << CAUSE_PIXEL_CORRECTED,
               "PIXEL_CORRECTED from reference words");
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    for (int event_index = 0; event_index < 4; event_index++) begin
      case (event_index)
        0: all_regs_events.tnr_store.concealed = 3'd1;
        1: all_regs_events.tnr_store.invalid = 3'd1;
        2: all_regs_events.tnr_ref.flagged = 3'd3;
        default: all_regs_events.ref_dma.cache_flagged = 4'd2;
      endcase
      cycles(1);
      all_regs_events = '0;
      reg_expect(hdr("DA_ISP_ERR_STATUS"), 1 << CAUSE_PIXEL_LOST, $sformatf(
                 "PIXEL_LOST from temporal event %0d", event_index));
      reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    end
    all_regs_events.ref_dma.fallback = 1'b1;
    cycles(1);
    all_regs_events = '0;
    reg_expect(hdr("DA_ISP_ERR_STATUS"), 0, "a fallback tile alone sets no cause");
    expect_counter("DA_ISP_CNT_REF_FALLBACK", 1);
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);

    // During an abort: cause bit and counter, nothing else
    pulse_fault(0, make_fault(CAUSE_LINE_ORDER, 1, 7));
    all_ctrl_idle[9] = 1'b0;
    cycles(3);
    all_regs_events.ref_dma.write_error = 1'b1;
    all_regs_events.ref_dma.read_error = 1'b1;
    cycles(1);
    all_regs_events = '0;
    all_ctrl_idle[9] = 1'b1;
    wait_abort_end(length);
    reg_read(hdr("DA_ISP_ERR_STATUS"), status);
    expect_eq("reference causes during an abort", status,
              (1 << CAUSE_LINE_ORDER) | (1 << CAUSE_REF_READ) | (1 << CAUSE_REF_WRITE));
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 32'h8000_0101, "log keeps the fatal fault");
    expect_counter("DA_ISP_CNT_REF_READ_ERROR", 2);
    expect_counter("DA_ISP_CNT_REF_WRITE_ERROR", 2);

    // A reference cause with the log empty is not logged
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    all_regs_events.ref_dma.write_error = 1'b1;
    cycles(1);
    all_regs_events = '0;
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 32'h0000_0101, "REF_WRITE leaves the log empty");
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
  endtask

  // BUFFER CORRECTIONS
  task automatic test_buffer_counter();
    logic [31:0] total;

    $display("test: buffer corrections from every source");
    do_reset(1'b1);
    total = 0;
    for (int unsigned source = 0; source < BUFFER_SOURCES; source++) begin
      pulse_buffer(source, buffer_event(source % 3 + 1, 1'b0));
      total += source % 3 + 1;
      expect_counter("DA_ISP_CNT_BUFFER_CORRECTED", total);
      reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    end

    // Every source in one cycle, the burst buffers at their two codewords
    for (int unsigned source = 0; source < BUFFER_SOURCES; source++) begin
      all_regs_buffer[source] = buffer_event(source == BUF_OUT ? 2 : 1, 1'b0);
    end
    cycles(3);
    clear_buffers();
    total += 3 * (BUFFER_SOURCES + 1);
    expect_counter("DA_ISP_CNT_BUFFER_CORRECTED", total);

    // Elastic buffers report at most seven in a cycle
    for (int unsigned source = 0; source < BUFFER_SOURCES; source++) begin
      all_regs_buffer[source] = buffer_event(7, 1'b0);
    end
    cycles(1);
    clear_buffers();
    total += 7 * BUFFER_SOURCES;
    expect_counter("DA_ISP_CNT_BUFFER_CORRECTED", total);

    // Clear in the cycle of an increment
    fork
      reg_write(hdr("DA_ISP_CNT_BUFFER_CORRECTED"), 0);
      begin
        wait_completion();
        all_regs_buffer[BUF_TNR] = buffer_event(1, 1'b0);
        @(negedge clk);
        clear_buffers();
      end
    join
    expect_counter("DA_ISP_CNT_BUFFER_CORRECTED", 1);

    // Uncorrectable words are not counted
    pulse_buffer(BUF_TNR, buffer_event(0, 1'b1));
    expect_counter("DA_ISP_CNT_BUFFER_CORRECTED", 1);
  endtask

  // RANDOM FRAME TRAFFIC
  // Random starts, ends, faults, stops and unit idle levels. The bound
  // checkers watch the sequencer, and the frame counters are compared with
  // the pulses driven here.
  task automatic test_random(input int unsigned seed, input int cycles_total,
                             input bit mix_cameras = 1'b0);
    int starts = 0;
    int dones = 0;
    int accepted = 0;
    int in_flight = 0;
    int sof_pending = 0;
    int out_finished = 0;
    int ref_finished = 0;
    int stats_finished = 0;
    int length;
    int waits;
    bit enabled = 1'b1;
    bit abort_before = 1'b0;
    bit slverr;
    logic [31:0] rdata;
    logic [31:0] aborted;
    logic [31:0] status;

    logic enable_prev = 1'b0;
    logic hold_prev = 1'b0;
    logic abort_prev = 1'b0;
    bit enabled_prev = 1'b0;
    int quiet = 0;

    $display("test: random frame traffic, seed %0d, cameras %0d", seed, mix_cameras ? 2 : 1);
    void'($urandom(seed));
    do_reset(1'b1);
    enable_block();

    // A start in the first cycle is judged on the enable that enable_block left
    enable_prev = ctrl_align_enable;
    hold_prev = ctrl_align_hold_start;
    abort_prev = ctrl_all_abort;
    enabled_prev = enabled;
    for (int cycle = 0; cycle < cycles_total; cycle++) begin
      idle_inputs();
      if (ctrl_all_abort && $urandom_range(99, 0) < 70) all_ctrl_idle = UNITS'($urandom());
      // The aligner reports a start one cycle after its beat, so it decides
      // on the enable and hold of the cycle before.
      // After a faulting start the aligner discards beats until the abort.
      if (quiet > 0) quiet--;
      else if ($urandom_range(99, 0) < 8 && !(enable_prev && hold_prev)) begin
        align_ctrl_frame_start = 1'b1;
        align_ctrl_frame_camera = mix_cameras && $urandom_range(1, 0) == 1;
        if (enable_prev && $urandom_range(99, 0) < 90) begin
          align_ctrl_frame_accept = 1'b1;
          quiet = 2;
          accepted++;
          in_flight++;
          sof_pending++;
        end else if (enable_prev) begin
          align_ctrl_fault = make_fault(CAUSE_FRAME_START, 0, 0);
          quiet = 4;
        end
        if (enabled_prev && (enable_prev || abort_prev)) starts++;
      end
      // Each writer finishes the frames in order, and a frame ends once both have.
      if (in_flight - sof_pending > out_finished && !ctrl_all_abort &&
          $urandom_range(99, 0) < 6) begin
        out_ctrl_frame_done = 1'b1;
        out_finished++;
      end else if (sof_pending > 0 && !ctrl_all_abort && $urandom_range(99, 0) < 10) begin
        out_ctrl_sof_passed = 1'b1;
        sof_pending--;
      end
      // A frame accepted in this cycle cannot be finished in it.
      if (in_flight - int'(align_ctrl_frame_accept) > ref_finished && !ctrl_all_abort &&
          $urandom_range(99, 0) < 6) begin
        ref_ctrl_frame_done = 1'b1;
        ref_finished++;
      end
      if (in_flight - int'(align_ctrl_frame_accept) > stats_finished && !ctrl_all_abort &&
          $urandom_range(99, 0) < 6) begin
        stats_ctrl_frame_done = 1'b1;
        stats_finished++;
      end
      if (out_finished > 0 && ref_finished > 0 && stats_finished > 0) begin
        out_finished--;
        ref_finished--;
        stats_finished--;
        in_flight--;
        dones++;
      end
      if (!align_ctrl_fault.valid && $urandom_range(999, 0) < 3) begin
        out_ctrl_fault = make_fault(cause_e'($urandom_range(15, 0)), 0, 0);
      end
      if (ctrl_all_abort) all_regs_events.ghost = 3'd1;
      abort_before = ctrl_all_abort;
      enable_prev = ctrl_align_enable;
      hold_prev = ctrl_align_hold_start;
      abort_prev = ctrl_all_abort;
      enabled_prev = enabled;
      @(negedge clk);
      if (abort_before && !ctrl_all_abort) begin
        in_flight = 0;
        sof_pending = 0;
        out_finished = 0;
        ref_finished = 0;
        stats_finished = 0;
      end
      if (cycle % 997 == 996) begin
        idle_inputs();
        enabled = !enabled;
        apb_xfer(1'b1, hdr("DA_ISP_CTRL"), 32'(enabled), rdata, slverr, waits);
        if (!enabled) begin
          wait_abort_end(length);
          in_flight = 0;
          sof_pending = 0;
          out_finished = 0;
          ref_finished = 0;
          stats_finished = 0;
        end
        idle_inputs();
        enable_prev = ctrl_align_enable;
        hold_prev = ctrl_align_hold_start;
        abort_prev = ctrl_all_abort;
        enabled_prev = enabled;
        @(negedge clk);
      end
    end
    idle_inputs();
    wait_abort_end(length);
    reg_read(hdr("DA_ISP_STATUS"), status);
    expect_counter("DA_ISP_CNT_FRAME_START", starts);
    expect_counter("DA_ISP_CNT_FRAME_DONE", dones);
    reg_read(hdr("DA_ISP_CNT_FRAME_ABORT"), aborted);
    expect_eq("every start ends once", starts, dones + aborted + status[5:4]);
    $display("  %0d starts, %0d accepted, %0d done, %0d aborted", starts, accepted, dones, aborted);
  endtask

  // STATISTICS UNIT MODEL
  // Answers each window read after stats_delay cycles from the four result
  // banks (two per camera), with an uncorrectable word at stats_error_index.
  logic [31:0] stats_memory[TABLE_BANKS][RESULT_ENTRIES];
  int stats_delay = 2;
  int stats_wait = -1;
  int stats_count = 0;
  int stats_error_index = -1;
  table_req_t stats_last;
  bit stats_visible[CAMERAS] = '{default: 1'b0};
  int stats_done_pulses = 0;

  always @(negedge clk) begin
    stats_regs_rsp <= '0;
    if (!rst_n) begin
      stats_wait = -1;
    end else if (regs_stats_req.valid) begin
      if (stats_wait < 0) stats_wait = stats_delay;
      if (stats_wait == 0) begin
        stats_last = regs_stats_req;
        stats_count++;
        stats_regs_rsp.ready <= 1'b1;
        stats_regs_rsp.rdata <=
            stats_memory[{regs_stats_req.camera, regs_stats_req.bank}][regs_stats_req.index];
        stats_regs_rsp.error <= int'(regs_stats_req.index) == stats_error_index;
      end
      stats_wait--;
    end
  end

  // CAMERAS OF THE FRAMES IN FLIGHT
  // Oldest first, from the accepted start pulses. The end of an abort empties
  // the list, as it does the sequencer's.
  bit flight_cameras[$];
  bit done_camera;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_cameras.delete();
    end else if (dut.u_ctrl.abort_done) begin
      flight_cameras.delete();
    end else begin
      if (ctrl_stats_frame_done && flight_cameras.size() != 0) begin
        void'(flight_cameras.pop_front());
      end
      if (align_ctrl_frame_start && align_ctrl_frame_accept) begin
        flight_cameras.push_back(align_ctrl_frame_camera);
      end
    end
  end

  // The visible bank of the frame's camera flips at the edge that ends a
  // frame-done event.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats_visible <= '{default: 1'b0};
    end else if (ctrl_stats_frame_done) begin
      done_camera = flight_cameras.size() != 0 ? flight_cameras[0] : 1'b0;
      stats_visible[done_camera] <= !stats_visible[done_camera];
      stats_done_pulses <= stats_done_pulses + 1;
    end
  end

  function automatic logic [31:0] stats_word(input int unsigned bank, input int unsigned index);
    return {8'(bank), 8'(index >> 8), 8'(index), 8'hA5};
  endfunction

  // NEW CONTROL REGISTERS
  task automatic test_limit_registers();
    logic [31:0] rdata;
    bit slverr;
    int waits;

    $display("test: watchdog, abort limit, bus timeout and result registers");
    expect_eq("header WATCHDOG", hdr("DA_ISP_WATCHDOG"), da_regs_pkg::ADDR_WATCHDOG);
    expect_eq("header ABORT_LIMIT", hdr("DA_ISP_ABORT_LIMIT"), da_regs_pkg::ADDR_ABORT_LIMIT);
    expect_eq("header BUS_TIMEOUT", hdr("DA_ISP_BUS_TIMEOUT"), da_regs_pkg::ADDR_BUS_TIMEOUT);
    expect_eq("header RESULT_FRAME", hdr("DA_ISP_RESULT_FRAME"), da_regs_pkg::ADDR_RESULT_FRAME);
    expect_eq("header CRC_Y", hdr("DA_ISP_CRC_Y"), da_regs_pkg::ADDR_CRC_Y);
    expect_eq("header CRC_UV", hdr("DA_ISP_CRC_UV"), da_regs_pkg::ADDR_CRC_UV);
    expect_eq("header CRC_IR", hdr("DA_ISP_CRC_IR"), da_regs_pkg::ADDR_CRC_IR);
    expect_eq("header CRC_IR value", hdr("DA_ISP_CRC_IR"), 32'h38);
    expect_eq("header HIST_BASE", hdr("DA_ISP_HIST_BASE"), da_regs_pkg::ADDR_HIST_BASE);
    expect_eq("header ZONES_BASE", hdr("DA_ISP_ZONES_BASE"), da_regs_pkg::ADDR_ZONES_BASE);
    expect_eq("header WATCHDOG reset", hdr("DA_ISP_WATCHDOG_RESET"), 32'h0200_0000);
    expect_eq("header ABORT_LIMIT reset", hdr("DA_ISP_ABORT_LIMIT_RESET"), 32'h0001_0000);
    expect_eq("header BUS_TIMEOUT reset", hdr("DA_ISP_BUS_TIMEOUT_RESET"), 4096);
    expect_eq("header BUS_TIMEOUT mask", hdr("DA_ISP_BUS_TIMEOUT_MASK"), 32'h0000_FFFF);
    expect_eq("header bus hang bit", hdr("DA_ISP_STATUS_BUS_HANG_MASK"), 32'h40);
    expect_eq("header results valid bit", hdr("DA_ISP_STATUS_RESULTS_VALID_MASK"), 32'h80);
    expect_eq("header WATCHDOG cause", hdr("DA_ISP_CAUSE_WATCHDOG"), CAUSE_WATCHDOG);
    expect_eq("header BUS_TIMEOUT cause", hdr("DA_ISP_CAUSE_BUS_TIMEOUT"), CAUSE_BUS_TIMEOUT);
    expect_eq("header BUS_HANG cause", hdr("DA_ISP_CAUSE_BUS_HANG"), CAUSE_BUS_HANG);
    expect_eq("header m_ref master", hdr("DA_ISP_MASTER_REF"), MASTER_REF);
    expect_eq("header R channel", hdr("DA_ISP_CHANNEL_R"), CHANNEL_R);
    expect_eq("header zone address", tb_zone_addr(15, 15, 6), 16'hDFF8);
    expect_eq("header zone words", hdr("DA_ISP_ZONE_WORDS"), ZONE_WORDS);
    expect_eq("header histogram bins", hdr("DA_ISP_HIST_BINS"), HIST_BINS);

    do_reset(1'b0);
    reg_expect(hdr("DA_ISP_WATCHDOG"), 32'h0200_0000, "WATCHDOG reset");
    reg_expect(hdr("DA_ISP_ABORT_LIMIT"), 32'h0001_0000, "ABORT_LIMIT reset");
    reg_expect(hdr("DA_ISP_BUS_TIMEOUT"), 4096, "BUS_TIMEOUT reset");
    reg_expect(hdr("DA_ISP_RESULT_FRAME"), 0, "RESULT_FRAME reset");
    reg_expect(hdr("DA_ISP_CRC_Y"), 0, "CRC_Y reset");
    reg_expect(hdr("DA_ISP_CRC_UV"), 0, "CRC_UV reset");
    reg_expect(hdr("DA_ISP_CRC_IR"), 0, "CRC_IR reset");
    expect_eq("bus timeout limit out of reset", regs_all_timeout, 4096);

    // Read-write, whole words except BUS_TIMEOUT
    reg_write(hdr("DA_ISP_WATCHDOG"), '1);
    reg_write(hdr("DA_ISP_ABORT_LIMIT"), '1);
    apb_xfer(1'b1, hdr("DA_ISP_BUS_TIMEOUT"), 32'hFFFF_1234, rdata, slverr, waits);
    expect_eq("bus timeout limit in the cycle after the write", regs_all_timeout, 16'h1234);
    reg_expect(hdr("DA_ISP_WATCHDOG"), '1, "WATCHDOG implemented bits");
    reg_expect(hdr("DA_ISP_ABORT_LIMIT"), '1, "ABORT_LIMIT implemented bits");
    reg_expect(hdr("DA_ISP_BUS_TIMEOUT"), 32'h1234, "BUS_TIMEOUT implemented bits");

    // Read-only result registers
    reg_write(hdr("DA_ISP_RESULT_FRAME"), '1);
    reg_write(hdr("DA_ISP_CRC_Y"), '1);
    reg_write(hdr("DA_ISP_CRC_UV"), '1);
    reg_write(hdr("DA_ISP_CRC_IR"), '1);
    reg_expect(hdr("DA_ISP_RESULT_FRAME"), 0, "RESULT_FRAME after a write");
    reg_expect(hdr("DA_ISP_CRC_Y"), 0, "CRC_Y after a write");
    reg_expect(hdr("DA_ISP_CRC_UV"), 0, "CRC_UV after a write");
    reg_expect(hdr("DA_ISP_CRC_IR"), 0, "CRC_IR after a write");

    // Not shadowed, so never refused while busy
    lsc_regs_init_done = 1'b1;
    enable_block();
    commit();
    expect_busy(1, "commit pending");
    reg_write(hdr("DA_ISP_WATCHDOG"), 32'h1234_5678);
    reg_write(hdr("DA_ISP_ABORT_LIMIT"), 32'h0000_0100);
    reg_write(hdr("DA_ISP_BUS_TIMEOUT"), 32'h0000_0010);
    reg_expect(hdr("DA_ISP_WATCHDOG"), 32'h1234_5678, "WATCHDOG written while busy");
    reg_expect(hdr("DA_ISP_ABORT_LIMIT"), 32'h0000_0100, "ABORT_LIMIT written while busy");
    reg_expect(hdr("DA_ISP_BUS_TIMEOUT"), 32'h0000_0010, "BUS_TIMEOUT written while busy");
    expect_eq("bus timeout limit while busy", regs_all_timeout, 16);
    reg_expect(hdr("DA_ISP_TONE_GRID"), 32'h0303, "TONE_GRID reset");
    reg_write_refused(hdr("DA_ISP_TONE_GRID"), 32'h0101);
    reg_write_refused(hdr("DA_ISP_STATS_AWB"), 32'h0101);
    reg_expect(hdr("DA_ISP_STATS_AWB"), 32'hFFFF, "STATS_AWB unchanged by a refused write");
  endtask

  // THREE-SIDED FRAME DONE AND RESULTS
  typedef enum int {
    SIDE_OUT,
    SIDE_REF,
    SIDE_STATS
  } side_e;

  task automatic pulse_sides(input bit out_side, input bit ref_side, input bit stats_side,
                             input plane_crc_t crc);
    out_ctrl_frame_done = out_side;
    ref_ctrl_frame_done = ref_side;
    stats_ctrl_frame_done = stats_side;
    out_ctrl_crc = out_side ? crc : plane_crc_t'($urandom());
    @(negedge clk);
    out_ctrl_frame_done = 1'b0;
    ref_ctrl_frame_done = 1'b0;
    stats_ctrl_frame_done = 1'b0;
    out_ctrl_crc = '0;
  endtask

  function automatic plane_crc_t crc_of(input int unsigned frame);
    plane_crc_t crc;
    crc.y = 32'h1000_0000 + frame * 32'h0101_0101;
    crc.uv = ~crc.y ^ 32'h5A5A_0000;
    crc.ir = frame[0] ? 32'h0 : crc.y ^ 32'h00C3_3C00;
    return crc;
  endfunction

  task automatic expect_results(input int unsigned frame, input plane_crc_t crc, input string what);
    logic [31:0] status;
    reg_expect(hdr("DA_ISP_RESULT_FRAME"), frame, {what, ": RESULT_FRAME"});
    reg_expect(hdr("DA_ISP_CRC_Y"), crc.y, {what, ": CRC_Y"});
    reg_expect(hdr("DA_ISP_CRC_UV"), crc.uv, {what, ": CRC_UV"});
    reg_expect(hdr("DA_ISP_CRC_IR"), crc.ir, {what, ": CRC_IR"});
    reg_read(hdr("DA_ISP_STATUS"), status);
    expect_eq({what, ": STATUS.results_valid"}, status[7], 1);
  endtask

  task automatic test_done_three();
    int unsigned frame;
    int length;
    int pulses;
    logic [31:0] status;
    logic [31:0] rdata;
    bit slverr;
    int waits;
    side_e order[6][3] = '{
        '{SIDE_OUT, SIDE_REF, SIDE_STATS},
        '{SIDE_OUT, SIDE_STATS, SIDE_REF},
        '{SIDE_REF, SIDE_OUT, SIDE_STATS},
        '{SIDE_REF, SIDE_STATS, SIDE_OUT},
        '{SIDE_STATS, SIDE_OUT, SIDE_REF},
        '{SIDE_STATS, SIDE_REF, SIDE_OUT}
    };

    $display("test: frame done from three sides, CRC and frame-number queues");
    do_reset(1'b1);
    stats_with_ref = 1'b0;
    enable_block();
    reg_read(hdr("DA_ISP_STATUS"), status);
    expect_eq("results_valid out of reset", status[7], 0);

    // Every order of the three sides, one frame at a time
    frame = 0;
    foreach (order[index]) begin
      pulse_start(1'b1);
      pulses = stats_done_pulses;
      for (int step = 0; step < 3; step++) begin
        pulse_sides(order[index][step] == SIDE_OUT, order[index][step] == SIDE_REF,
                    order[index][step] == SIDE_STATS, crc_of(frame));
        expect_eq($sformatf("order %0d step %0d: frames in flight", index, step),
                  frames_in_flight(), step == 2 ? 0 : 1);
        expect_eq($sformatf("order %0d step %0d: statistics done pulses", index, step),
                  stats_done_pulses - pulses, step == 2 ? 1 : 0);
      end
      expect_results(frame, crc_of(frame), $sformatf("order %0d", index));
      frame++;
    end
    expect_counter("DA_ISP_CNT_FRAME_DONE", 6);

    // All three in one cycle
    pulse_start(1'b1);
    pulse_sides(1, 1, 1, crc_of(frame));
    expect_eq("three sides in one cycle", frames_in_flight(), 0);
    expect_results(frame, crc_of(frame), "three sides in one cycle");
    frame++;

    // Two frames with both output CRCs queued ahead of the others
    pulse_start(1'b1);
    pulse_start(1'b1);
    pulse_sides(1, 0, 0, crc_of(frame));
    pulse_sides(1, 0, 0, crc_of(frame + 1));
    pulse_sides(1, 0, 0, crc_of(99));
    expect_eq("output done beyond the frames in flight ignored", frames_in_flight(), 2);
    pulse_sides(0, 1, 1, crc_of(99));
    expect_results(frame, crc_of(frame), "older frame from the CRC queue");
    pulse_sides(0, 1, 1, crc_of(99));
    expect_results(frame + 1, crc_of(frame + 1), "newer frame from the CRC queue");
    frame += 2;

    // The output done of the newer frame in the cycle in which the older ends
    pulse_start(1'b1);
    pulse_start(1'b1);
    pulse_sides(1, 0, 1, crc_of(frame));
    pulse_sides(1, 1, 0, crc_of(frame + 1));
    expect_results(frame, crc_of(frame), "queue written and read in one cycle");
    pulse_sides(0, 1, 1, crc_of(99));
    expect_results(frame + 1, crc_of(frame + 1), "CRC written as the older frame ended");
    frame += 2;

    // The output done of a frame in the cycle in which it ends
    pulse_start(1'b1);
    pulse_sides(0, 1, 1, crc_of(99));
    pulse_sides(1, 0, 0, crc_of(frame));
    expect_results(frame, crc_of(frame), "CRC passed straight through");
    frame++;

    // An abort empties the queue and changes no result
    pulse_start(1'b1);
    pulse_sides(1, 0, 0, crc_of(98));
    pulse_fault(0, make_fault(CAUSE_LINE_LENGTH, 0, 0));
    wait_abort_end(length);
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    expect_results(frame - 1, crc_of(frame - 1), "after an abort");
    frame++;
    pulse_start(1'b1);
    pulse_sides(0, 1, 1, crc_of(97));
    expect_eq("output done from before the abort is gone", frames_in_flight(), 1);
    pulse_sides(1, 0, 0, crc_of(frame));
    expect_results(frame, crc_of(frame), "first frame after an abort");
    frame++;

    // A read in the cycle of the frame-done event returns the value before
    for (int unsigned which = 0; which < 4; which++) begin
      logic [15:0] address;
      logic [31:0] previous;
      address = which == 0 ? hdr("DA_ISP_RESULT_FRAME") : which == 1 ? hdr("DA_ISP_CRC_Y") :
          which == 2 ? hdr("DA_ISP_CRC_UV") : hdr("DA_ISP_CRC_IR");
      reg_read(address, previous);
      pulse_start(1'b1);
      pulse_sides(1, 1, 0, crc_of(frame));
      fork
        apb_xfer(1'b0, address, '0, rdata, slverr, waits);
        pulse_sides(0, 0, 1, crc_of(99));
      join
      expect_eq($sformatf("register %0d read in the frame-done cycle", which), rdata, previous);
      expect_results(frame, crc_of(frame), "after a read that met the frame-done event");
      frame++;
    end
    stats_with_ref = 1'b1;
  endtask

  // STATISTICS WINDOWS
  // The bank is the physical one, 2 * camera + bank, and names the window.
  task automatic stats_read(input int unsigned index, input int unsigned bank,
                            input int delay, input string what);
    logic [31:0] rdata;
    bit slverr;
    int waits;
    int count;
    logic [16:0] address;
    address = index < HIST_BINS ? 17'(hdr("DA_ISP_HIST_BASE") + 4 * index) :
        17'(hdr("DA_ISP_ZONES_BASE") + 4 * (index - HIST_BINS));
    address = 17'(tb_camera_addr(bank / 2, 32'(address)));
    stats_delay = delay;
    count = stats_count;
    apb_xfer(1'b0, address, '0, rdata, slverr, waits);
    expect_eq({what, ": one request"}, stats_count, count + 1);
    expect_eq({what, ": index"}, stats_last.index, index);
    expect_eq({what, ": bank"}, stats_last.bank, bank % 2);
    expect_eq({what, ": camera"}, stats_last.camera, bank / 2);
    expect_eq({what, ": read request"}, stats_last.write, 0);
    expect_eq({what, ": data"}, rdata, stats_memory[bank][index]);
    expect_eq({what, ": PSLVERR"}, slverr, int'(index) == stats_error_index);
    expect_eq({what, ": wait states"}, waits, delay + 1);
  endtask

  task automatic test_stats_window();
    logic [31:0] rdata;
    logic [31:0] status;
    bit slverr;
    int waits;
    int count;
    int length;

    $display("test: statistics windows");
    foreach (stats_memory[bank, index]) stats_memory[bank][index] = stats_word(bank, index);
    stats_error_index = -1;

    // No wait for init, because the windows are not tables
    do_reset(1'b0);
    stats_read(0, 0, 2, "histogram bin 0 before init");
    lsc_regs_init_done = 1'b1;
    stats_read(255, 0, 0, "histogram bin 255");
    stats_read(HIST_BINS, 0, 3, "zone word 0");
    stats_read(HIST_BINS + 8 * 37 + 6, 0, 1, "gain of zone 37");
    stats_read(RESULT_ENTRIES - 1, 0, 5, "last zone word");

    // Writes complete at once, change nothing and raise no request
    count = stats_count;
    foreach (stats_memory[0][index]) begin
      if (index == 0 || index == 255 || index == 256 || index == RESULT_ENTRIES - 1) begin
        logic [15:0] address;
        address = index < HIST_BINS ? 16'(hdr("DA_ISP_HIST_BASE") + 4 * index) :
            16'(hdr("DA_ISP_ZONES_BASE") + 4 * (index - HIST_BINS));
        apb_xfer(1'b1, address, '1, rdata, slverr, waits);
        expect_eq($sformatf("write to window entry %0d: PSLVERR", index), slverr, 0);
        expect_eq($sformatf("write to window entry %0d: wait states", index), waits, 0);
      end
    end
    expect_eq("no request for window writes", stats_count, count);
    expect_true("no request raised by a write", !regs_stats_req.valid);
    stats_read(0, 0, 0, "bin 0 after a write");

    // An uncorrectable word completes with PSLVERR and aborts nothing
    enable_block();
    pulse_start(1'b1);
    stats_error_index = HIST_BINS + 100;
    stats_read(HIST_BINS + 100, 0, 2, "uncorrectable word");
    cycles(2);
    expect_eq("no abort from a statistics read", ctrl_all_abort, 0);
    reg_expect(hdr("DA_ISP_ERR_STATUS"), 0, "no cause from a statistics read");
    stats_error_index = -1;

    // Busy does not refuse the windows
    commit();
    expect_busy(1, "commit pending");
    stats_read(17, 0, 1, "read while busy");
    apb_xfer(1'b1, 16'(hdr("DA_ISP_HIST_BASE") + 4 * 17), '1, rdata, slverr, waits);
    expect_eq("write to the window while busy: PSLVERR", slverr, 0);

    // A frame-done event flips the bank that reads name
    pulse_done();
    expect_eq("frame done", frames_in_flight(), 0);
    stats_read(17, 1, 1, "read after the first frame-done event");

    // A frame-done event in the setup cycle or during the wait does not
    // change the bank of the read
    for (int offset = 0; offset < 4; offset++) begin
      pulse_start(1'b1);
      stats_delay = 4;
      count = stats_count;
      fork
        apb_xfer(1'b0, 16'(hdr("DA_ISP_ZONES_BASE") + 4 * 5), '0, rdata, slverr, waits);
        begin
          cycles(offset);
          pulse_done();
        end
      join
      expect_eq($sformatf("frame done %0d cycles into a read: bank", offset), stats_last.bank, 1);
      expect_eq($sformatf("frame done %0d cycles into a read: data", offset), rdata,
                stats_memory[1][HIST_BINS+5]);
      expect_eq("statistics bank after the frame done", stats_visible[0], 0);
      stats_read(HIST_BINS + 5, 0, 0, "read after the frame done");
      pulse_start(1'b1);
      pulse_done();
      stats_read(HIST_BINS + 5, 1, 0, "read after the second frame done");
    end

    // An abort leaves the visible bank
    pulse_start(1'b1);
    pulse_fault(0, make_fault(CAUSE_LINE_LENGTH, 0, 0));
    wait_abort_end(length);
    stats_read(3, 1, 0, "read after an abort");
    reg_read(hdr("DA_ISP_STATUS"), status);
    expect_eq("results_valid after frames", status[7], 1);

    // The statistics buffer report counts corrections and raises no fault
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    reg_write(hdr("DA_ISP_CNT_BUFFER_CORRECTED"), 0);
    pulse_buffer(BUF_STATS, buffer_event(2, 1'b1));
    expect_counter("DA_ISP_CNT_BUFFER_CORRECTED", 2);
    reg_expect(hdr("DA_ISP_ERR_STATUS"), 1 << CAUSE_PIXEL_CORRECTED,
               "statistics buffer report sets PIXEL_CORRECTED only");
    expect_eq("no abort from the statistics buffer report", ctrl_all_abort, 0);
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
  endtask

  // WATCHDOG
  // In the k-th cycle after the accepted start pulse a frame's age is k. The
  // fault pulse follows the cycle in which the age reaches the limit, and
  // ERR_STATUS and the abort follow the pulse.
  task automatic expect_abort_after(input int wait_cycles, input string what);
    for (int cycle = 0; cycle < wait_cycles; cycle++) begin
      if (ctrl_all_abort) begin
        expect_true($sformatf("%s: abort %0d cycles early", what, wait_cycles - cycle), 0);
        return;
      end
      @(negedge clk);
    end
    expect_eq({what, ": abort"}, ctrl_all_abort, 1);
  endtask

  task automatic test_watchdog();
    int length;
    int rises;
    logic [31:0] status;
    logic [31:0] aborted;

    $display("test: frame watchdog");
    do_reset(1'b1);
    enable_block();
    reg_write(hdr("DA_ISP_WATCHDOG"), 100);
    rises = abort_rises;

    // One frame in flight
    pulse_start(1'b1);
    expect_abort_after(101, "one frame, limit 100");
    reg_read(hdr("DA_ISP_ERR_STATUS"), status);
    expect_eq("WATCHDOG cause", status, 1 << CAUSE_WATCHDOG);
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 32'h8000_0000 | CAUSE_WATCHDOG, "WATCHDOG logged");
    reg_expect(hdr("DA_ISP_ERR_LINE"), 0, "WATCHDOG logs line zero");
    reg_expect(hdr("DA_ISP_ERR_FRAME"), 1, "WATCHDOG frame number");
    expect_eq("irq with WATCHDOG", irq, 1);
    wait_abort_end(length);
    expect_counter("DA_ISP_CNT_FRAME_ABORT", 1);
    expect_eq("one abort", abort_rises - rises, 1);
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);

    // Two frames in flight, the oldest times out and both abort
    pulse_start(1'b1);
    cycles(20);
    pulse_start(1'b1);
    expect_abort_after(101 - 21, "two frames, the oldest at the limit");
    wait_abort_end(length);
    expect_counter("DA_ISP_CNT_FRAME_ABORT", 3);
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);

    // The oldest ends in time, and the newer one times out on its own age
    pulse_start(1'b1);
    cycles(30);
    pulse_start(1'b1);
    cycles(40);
    pulse_done();
    expect_abort_after(101 - 41, "the newer frame at the limit");
    wait_abort_end(length);
    expect_counter("DA_ISP_CNT_FRAME_DONE", 1);
    expect_counter("DA_ISP_CNT_FRAME_ABORT", 4);
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);

    // A frame that ends in the cycle its age reaches the limit does not fault
    pulse_start(1'b1);
    cycles(99);
    pulse_done();
    cycles(5);
    expect_eq("frame done at the limit", ctrl_all_abort, 0);
    reg_expect(hdr("DA_ISP_ERR_STATUS"), 0, "no WATCHDOG for a frame done at its limit");

    // A limit written below a running age faults at once
    reg_write(hdr("DA_ISP_WATCHDOG"), 0);
    pulse_start(1'b1);
    cycles(300);
    expect_eq("no fault with the watchdog off", ctrl_all_abort, 0);
    reg_write(hdr("DA_ISP_WATCHDOG"), 250);
    expect_abort_after(2, "limit written below the age");
    wait_abort_end(length);
    reg_expect(hdr("DA_ISP_ERR_STATUS"), 1 << CAUSE_WATCHDOG, "WATCHDOG after the write");
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);

    // Ages keep running in an abort, but the watchdog raises nothing there
    reg_write(hdr("DA_ISP_WATCHDOG"), 40);
    pulse_start(1'b1);
    all_ctrl_idle[3] = 1'b0;
    pulse_fault(1, make_fault(CAUSE_TABLE_FATAL, 0, 5));
    cycles(100);
    all_ctrl_idle[3] = 1'b1;
    wait_abort_end(length);
    reg_read(hdr("DA_ISP_ERR_STATUS"), status);
    expect_eq("no WATCHDOG during an abort", status, 1 << CAUSE_TABLE_FATAL);
    cycles(60);
    expect_eq("no WATCHDOG with no frame in flight", ctrl_all_abort, 0);
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    reg_read(hdr("DA_ISP_CNT_FRAME_ABORT"), aborted);
    expect_eq("frames aborted by the watchdog test", aborted, 6);
  endtask

  // ABORT LIMIT AND BUS HANG
  task automatic test_bus_hang();
    int length;
    logic [31:0] status;
    logic [31:0] rdata;
    bit slverr;
    int waits;

    $display("test: abort limit and bus hang");
    do_reset(1'b1);
    enable_block();

    // Limit zero never hangs
    reg_write(hdr("DA_ISP_ABORT_LIMIT"), 0);
    pulse_start(1'b1);
    all_ctrl_idle[7] = 1'b0;
    pulse_fault(2, make_fault(CAUSE_OUT_WRITE, 0, 0));
    cycles(300);
    reg_read(hdr("DA_ISP_STATUS"), status);
    expect_eq("no bus hang with the limit off", status[6], 0);
    all_ctrl_idle[7] = 1'b1;
    wait_abort_end(length);
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);

    // The abort age is 1 in the first abort cycle. The hang flag rises at the
    // edge that ends the cycle at the limit, and the cause one cycle later.
    reg_write(hdr("DA_ISP_ABORT_LIMIT"), 40);
    pulse_start(1'b1);
    pulse_start(1'b1);
    all_ctrl_idle[9] = 1'b0;
    pulse_fault(0, make_fault(CAUSE_LINE_ORDER, 2, 9));
    expect_eq("abort in its first cycle", ctrl_all_abort, 1);
    pulse_start(1'b0);
    cycles(38);
    expect_eq("no hang before the limit", dut.ctrl_regs_bus_hang, 0);
    cycles(1);
    expect_eq("bus hang after the limit", dut.ctrl_regs_bus_hang, 1);
    expect_eq("BUS_HANG one cycle after the flag",
              dut.u_log.log_regs_err_status[CAUSE_BUS_HANG], 0);
    cycles(1);
    expect_eq("BUS_HANG set", dut.u_log.log_regs_err_status[CAUSE_BUS_HANG], 1);
    expect_eq("irq with BUS_HANG", irq, 1);
    reg_read(hdr("DA_ISP_STATUS"), status);
    expect_eq("STATUS.bus_hang", status[6], 1);
    expect_eq("STATUS.aborting during the hang", status[3], 1);
    reg_read(hdr("DA_ISP_ERR_STATUS"), status);
    expect_eq("causes with the hang", status, (1 << CAUSE_LINE_ORDER) | (1 << CAUSE_BUS_HANG));
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 32'h8000_0201, "first fault stays logged");

    // Starts during the hang are neither counted nor ended. The count holds
    // the start of the first case, the two accepted starts and the dropped one.
    for (int start = 0; start < 3; start++) begin
      pulse_start(1'b0);
      cycles(3);
    end
    expect_counter("DA_ISP_CNT_FRAME_START", 4);
    cycles(500);
    expect_eq("abort goes on during the hang", ctrl_all_abort, 1);
    expect_eq("aligner disabled during the hang", ctrl_align_enable, 0);

    // The abort completes later, and ends the frames and the start from before the hang
    all_ctrl_idle[9] = 1'b1;
    wait_abort_end(length);
    expect_counter("DA_ISP_CNT_FRAME_ABORT", 4);
    reg_read(hdr("DA_ISP_STATUS"), status);
    expect_eq("bus hang stays after the abort", status[6], 1);
    expect_eq("idle after the abort", status[0], 1);
    expect_eq("aligner stays disabled", ctrl_align_enable, 0);

    // No frame until reset, whatever CTRL.enable holds
    reg_write(hdr("DA_ISP_CTRL"), 0);
    wait_abort_end(length);
    reg_write(hdr("DA_ISP_CTRL"), 1);
    cycles(5);
    expect_eq("aligner disabled after enable", ctrl_align_enable, 0);
    pulse_start(1'b0);
    cycles(30);
    expect_counter("DA_ISP_CNT_FRAME_START", 4);
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    reg_read(hdr("DA_ISP_STATUS"), status);
    expect_eq("ERR_STATUS clear leaves the hang", status[6], 1);

    // Reset clears it
    do_reset(1'b1);
    reg_read(hdr("DA_ISP_STATUS"), status);
    expect_eq("bus hang cleared by reset", status[6], 0);
    enable_block();

    // A stop with a stuck unit logs BUS_HANG first, and a bus timeout in the
    // same cycle ranks ahead of it
    reg_write(hdr("DA_ISP_ABORT_LIMIT"), 40);
    pulse_start(1'b1);
    all_ctrl_idle[7] = 1'b0;
    reg_write(hdr("DA_ISP_CTRL"), 0);
    cycles(40);
    expect_eq("hang flag in the timeout cycle", dut.ctrl_regs_bus_hang, 1);
    pulse_fault(5, make_fault(CAUSE_BUS_TIMEOUT, 1, 4));
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 32'h8000_010B, "BUS_TIMEOUT logged ahead of BUS_HANG");
    reg_expect(hdr("DA_ISP_ERR_LINE"), 4, "channel of the timeout");
    do_reset(1'b1);
    enable_block();
    reg_write(hdr("DA_ISP_ABORT_LIMIT"), 40);
    pulse_start(1'b1);
    all_ctrl_idle[7] = 1'b0;
    reg_write(hdr("DA_ISP_CTRL"), 0);
    cycles(45);
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 32'h8000_000C, "BUS_HANG logged after a stop");
    reg_expect(hdr("DA_ISP_ERR_LINE"), 0, "BUS_HANG logs line zero");
    all_ctrl_idle[7] = 1'b1;
    wait_abort_end(length);
    expect_counter("DA_ISP_CNT_FRAME_ABORT", 1);
    do_reset(1'b1);
  endtask

  // FAULT ORDER OF THE NEW CAUSES
  task automatic expect_logged(input cause_e cause, input int exposure, input int line,
                               input logic [31:0] causes, input string what);
    int length;
    wait_abort_end(length);
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 32'h8000_0000 | (exposure << 8) | cause,
               {what, ": ERR_CAUSE"});
    reg_expect(hdr("DA_ISP_ERR_LINE"), line, {what, ": ERR_LINE"});
    reg_expect(hdr("DA_ISP_ERR_STATUS"), causes, {what, ": ERR_STATUS"});
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
  endtask

  task automatic test_new_causes();
    int length;

    $display("test: bus timeout and watchdog logging and order");
    do_reset(1'b1);
    enable_block();

    // Each master alone
    pulse_fault(4, make_fault(CAUSE_BUS_TIMEOUT, 0, 2));
    expect_logged(CAUSE_BUS_TIMEOUT, 0, 2, 1 << CAUSE_BUS_TIMEOUT, "m_out B timeout");
    pulse_fault(5, make_fault(CAUSE_BUS_TIMEOUT, 1, 4));
    expect_logged(CAUSE_BUS_TIMEOUT, 1, 4, 1 << CAUSE_BUS_TIMEOUT, "m_ref R timeout");

    // Both masters in one cycle: m_out first
    out_ctrl_timeout_fault = make_fault(CAUSE_BUS_TIMEOUT, 0, 1);
    ref_ctrl_timeout_fault = make_fault(CAUSE_BUS_TIMEOUT, 1, 0);
    cycles(1);
    idle_inputs();
    expect_logged(CAUSE_BUS_TIMEOUT, 0, 1, 1 << CAUSE_BUS_TIMEOUT, "both masters");

    // A buffer fault ranks ahead of the timeouts, the output writer ahead of both
    all_regs_buffer[BUF_SDN] = buffer_event(0, 1'b1);
    ref_ctrl_timeout_fault = make_fault(CAUSE_BUS_TIMEOUT, 1, 3);
    cycles(1);
    idle_inputs();
    expect_logged(CAUSE_BUFFER_UNCORRECTABLE, 0, 0,
                  (1 << CAUSE_BUFFER_UNCORRECTABLE) | (1 << CAUSE_BUS_TIMEOUT),
                  "buffer fault and timeout");
    out_ctrl_fault = make_fault(CAUSE_OUT_WRITE, 0, 33);
    out_ctrl_timeout_fault = make_fault(CAUSE_BUS_TIMEOUT, 0, 0);
    cycles(1);
    idle_inputs();
    expect_logged(CAUSE_OUT_WRITE, 0, 33, (1 << CAUSE_OUT_WRITE) | (1 << CAUSE_BUS_TIMEOUT),
                  "write fault and timeout");

    // The watchdog pulse meets a timeout, then a buffer fault. The pulse
    // comes 101 cycles after the accept pulse with a limit of 100.
    reg_write(hdr("DA_ISP_WATCHDOG"), 100);
    pulse_start(1'b1);
    cycles(100);
    out_ctrl_timeout_fault = make_fault(CAUSE_BUS_TIMEOUT, 0, 0);
    ref_ctrl_timeout_fault = make_fault(CAUSE_BUS_TIMEOUT, 1, 3);
    cycles(1);
    idle_inputs();
    expect_logged(CAUSE_WATCHDOG, 0, 0, (1 << CAUSE_WATCHDOG) | (1 << CAUSE_BUS_TIMEOUT),
                  "watchdog and timeouts");
    pulse_start(1'b1);
    cycles(100);
    all_regs_buffer[BUF_TONE] = buffer_event(0, 1'b1);
    cycles(1);
    idle_inputs();
    expect_logged(CAUSE_BUFFER_UNCORRECTABLE, 0, 0,
                  (1 << CAUSE_WATCHDOG) | (1 << CAUSE_BUFFER_UNCORRECTABLE),
                  "buffer fault and watchdog");
    reg_write(hdr("DA_ISP_WATCHDOG"), 0);

    // ERR_STATUS[12:0] rearms the log: bit 11 alone keeps it armed off
    pulse_fault(4, make_fault(CAUSE_BUS_TIMEOUT, 0, 0));
    wait_abort_end(length);
    pulse_fault(0, make_fault(CAUSE_BEAT_GAP, 2, 77));
    wait_abort_end(length);
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 32'h8000_000B, "log held by bit 11");
    reg_write(hdr("DA_ISP_ERR_STATUS"), 1 << CAUSE_BEAT_GAP);
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 32'h8000_000B, "log held while bit 11 stays");
    reg_write(hdr("DA_ISP_ERR_STATUS"), 1 << CAUSE_BUS_TIMEOUT);
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 32'h0000_000B, "log rearmed by clearing bit 11");
    pulse_fault(1, make_fault(CAUSE_TABLE_FATAL, 0, 12));
    expect_logged(CAUSE_TABLE_FATAL, 0, 12, 1 << CAUSE_TABLE_FATAL, "fault after the rearm");

    // Timeouts during an abort set the cause and start nothing new
    pulse_fault(0, make_fault(CAUSE_LINE_LENGTH, 0, 3));
    cycles(2);
    pulse_fault(5, make_fault(CAUSE_BUS_TIMEOUT, 1, 1));
    expect_logged(CAUSE_LINE_LENGTH, 0, 3, (1 << CAUSE_LINE_LENGTH) | (1 << CAUSE_BUS_TIMEOUT),
                  "timeout during an abort");
  endtask

  // TWO CAMERAS
  function automatic logic [16:0] cam(input int unsigned camera, input int unsigned offset);
    return 17'(tb_camera_addr(camera, offset));
  endfunction

  // CTRL in camera 1's window holds the commit bit alone.
  task automatic commit_camera(input int unsigned camera);
    if (camera == 0) commit();
    else reg_write(cam(1, hdr("DA_ISP_CTRL")), hdr("DA_ISP_CTRL_COMMIT_MASK"));
  endtask

  task automatic expect_camera_busy(input int unsigned camera, input bit busy, input string what);
    logic [31:0] status;
    reg_read(cam(camera, hdr("DA_ISP_STATUS")), status);
    expect_eq($sformatf("%s: camera %0d STATUS.busy", what, camera),
              (status & hdr("DA_ISP_STATUS_BUSY_MASK")) != 0, busy);
  endtask

  task automatic expect_pending(input int unsigned camera, input bit pending, input string what);
    logic [31:0] ctrl;
    reg_read(cam(camera, hdr("DA_ISP_CTRL")), ctrl);
    expect_eq($sformatf("%s: camera %0d CTRL.commit", what, camera),
              (ctrl & hdr("DA_ISP_CTRL_COMMIT_MASK")) != 0, pending);
  endtask

  // Accepts a start of the camera and returns the context it filled.
  task automatic start_camera(input int unsigned camera, output bit ctx);
    ctx = ctrl_align_stamp[camera].ctx;
    pulse_start(1'b1, 1'(camera));
  endtask

  task automatic test_camera_map();
    logic [31:0] rdata;
    bit slverr;
    int waits;
    logic [16:0] global_offsets[11] = '{
        17'h0000,
        17'h000C,
        17'h0010,
        17'h0014,
        17'h0018,
        17'h001C,
        17'h0020,
        17'h0024,
        17'h0028,
        17'h0040,
        17'h00A8
    };

    $display("test: camera windows, map and reset values");
    expect_eq("header cameras", hdr("DA_ISP_CAMERAS"), CAMERAS);
    expect_eq("header camera window", hdr("DA_ISP_CAMERA_WINDOW"), 32'h0001_0000);
    expect_eq("header address bits", hdr("DA_ISP_APB_ADDR_BITS"), da_regs_pkg::APB_ADDR_W);
    expect_eq("header ERR_CAUSE camera mask", hdr("DA_ISP_ERR_CAUSE_CAMERA_MASK"), 32'h0001_0000);
    expect_eq("header ERR_CAUSE camera shift", hdr("DA_ISP_ERR_CAUSE_CAMERA_SHIFT"), 16);
    expect_eq("header cause CAMERA_INDEX", hdr("DA_ISP_CAUSE_CAMERA_INDEX"), CAUSE_CAMERA_INDEX);
    expect_eq("CAMERA_INDEX at bit 3", CAUSE_CAMERA_INDEX, 3);
    expect_eq("camera 1 window", cam(1, 0), 17'h1_0000);

    do_reset(1'b1);
    reg_expect(hdr("DA_ISP_IRQ_ENABLE"), 32'h0000_1FFF, "IRQ_ENABLE reset enables causes 0 to 12");
    reg_expect(cam(0, hdr("DA_ISP_STATUS")), status_word(1, 0, 1, 0, 0), "camera 0 STATUS reset");
    reg_expect(cam(1, hdr("DA_ISP_STATUS")), 0, "camera 1 STATUS reset");
    reg_expect(cam(1, hdr("DA_ISP_CTRL")), 0, "camera 1 CTRL reset");
    reg_expect(cam(1, hdr("DA_ISP_RESULT_FRAME")), 0, "camera 1 RESULT_FRAME reset");
    reg_expect(cam(1, hdr("DA_ISP_CRC_Y")), 0, "camera 1 CRC_Y reset");
    reg_expect(cam(1, hdr("DA_ISP_CRC_UV")), 0, "camera 1 CRC_UV reset");
    for (int unsigned word = 0; word < CFG_WORDS; word++) begin
      reg_expect(cam(1, hdr(shadow_spec[word].name)), shadow_spec[word].reset, {
                 "camera 1 ", shadow_spec[word].name, " reset"});
    end
    for (int unsigned index = 0; index < hdr("DA_ISP_CNT_COUNT"); index++) begin
      reg_expect(cam(1, hdr("DA_ISP_CNT_BASE") + 4 * index), 0, $sformatf(
                 "camera 1 counter offset %0d", index));
    end

    // Global offsets read zero in camera 1's window, with no error and no wait
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    all_regs_events.table_corrected = 3'd1;
    all_regs_events.ghost = 3'd2;
    cycles(1);
    all_regs_events = '0;
    foreach (global_offsets[index]) begin
      apb_xfer(1'b0, cam(1, global_offsets[index]), '0, rdata, slverr, waits);
      expect_eq($sformatf("camera 1 global offset 0x%0h reads zero", global_offsets[index]), rdata,
                0);
      expect_eq($sformatf("camera 1 global offset 0x%0h PSLVERR", global_offsets[index]), slverr,
                0);
      expect_eq($sformatf("camera 1 global offset 0x%0h wait states", global_offsets[index]), waits,
                0);
    end

    // Writes to them change nothing
    foreach (global_offsets[index]) reg_write(cam(1, global_offsets[index]), 32'h0000_0000);
    reg_write(cam(1, hdr("DA_ISP_ERR_STATUS")), '1);
    reg_write(cam(1, hdr("DA_ISP_CTRL")), hdr("DA_ISP_CTRL_ENABLE_MASK"));
    cycles(2);
    expect_eq("CTRL.enable in camera 1's window enables nothing", ctrl_align_enable, 0);
    reg_expect(hdr("DA_ISP_CTRL"), 0, "CTRL.enable after the camera 1 write");
    reg_expect(cam(1, hdr("DA_ISP_CTRL")), 0, "camera 1 CTRL after its write");
    reg_expect(hdr("DA_ISP_IRQ_ENABLE"), 32'h0000_1FFF, "IRQ_ENABLE kept");
    reg_expect(hdr("DA_ISP_WATCHDOG"), 32'h0200_0000, "WATCHDOG kept");
    reg_expect(hdr("DA_ISP_ABORT_LIMIT"), 32'h0001_0000, "ABORT_LIMIT kept");
    reg_expect(hdr("DA_ISP_BUS_TIMEOUT"), 4096, "BUS_TIMEOUT kept");
    expect_eq("bus timeout limit kept", regs_all_timeout, 4096);
    reg_expect(hdr("DA_ISP_ERR_STATUS"), 1 << CAUSE_TABLE_CORRECTED, "ERR_STATUS kept");
    expect_counter("DA_ISP_CNT_GHOST", 2);
    expect_counter("DA_ISP_CNT_TABLE_CORRECTED", 1);
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);

    // Each camera's shadow set is its own
    reg_write(cam(1, hdr("DA_ISP_GAP_LIMIT")), 32'h0000_1111);
    reg_write(cam(0, hdr("DA_ISP_GAP_LIMIT")), 32'h0000_2222);
    reg_write(cam(1, hdr("DA_ISP_FRAME_SIZE")), '1);
    reg_expect(cam(1, hdr("DA_ISP_GAP_LIMIT")), 32'h1111, "camera 1 GAP_LIMIT");
    reg_expect(cam(0, hdr("DA_ISP_GAP_LIMIT")), 32'h2222, "camera 0 GAP_LIMIT");
    reg_expect(cam(1, hdr("DA_ISP_FRAME_SIZE")), 32'h0FFF_0FFF, "camera 1 FRAME_SIZE mask");
    reg_expect(cam(0, hdr("DA_ISP_FRAME_SIZE")), 32'h0870_0F00, "camera 0 FRAME_SIZE kept");

    // Flop tables: camera 1 reaches banks 2 and 3
    reg_write(cam(1, tb_table_addr(hdr("DA_ISP_TBL_GHOST_BASE"), 4)), 32'h0000_0BCD);
    reg_write(cam(1, tb_table_addr(hdr("DA_ISP_TBL_TONE_BASE"), 9)), 32'h0000_0123);
    reg_write(cam(1, tb_table_addr(hdr("DA_ISP_TBL_SDN_BASE"), 1)), 32'h0000_0033);
    reg_write(cam(1, tb_table_addr(hdr("DA_ISP_TBL_NOISE_BASE"), 2)), 32'h0000_4321);
    expect_eq("camera 1 GHOST shadow bank", regs_merge_ghost[3][4], 16'h0BCD);
    expect_eq("camera 1 GHOST active bank", regs_merge_ghost[2][4], ghost_node(4));
    expect_eq("camera 0 GHOST shadow bank untouched", regs_merge_ghost[1][4], ghost_node(4));
    expect_eq("camera 1 TONE shadow bank", regs_tone_lut[3][9], 12'h123);
    expect_eq("camera 0 TONE shadow bank untouched", regs_tone_lut[1][9], tone_node(9));
    expect_eq("camera 1 SDN shadow bank", regs_sdn_lut[3][1], 'h33);
    expect_eq("camera 1 NOISE shadow bank", regs_tnr_noise[3][2], 16'h4321);
    expect_eq("camera 0 NOISE shadow bank untouched", regs_tnr_noise[1][2], noise_node(2));
    reg_expect(cam(1, tb_table_addr(hdr("DA_ISP_TBL_GHOST_BASE"), 4)), 32'h0BCD,
               "camera 1 GHOST read");
    reg_expect(cam(0, tb_table_addr(hdr("DA_ISP_TBL_GHOST_BASE"), 4)), 32'(ghost_node(4)),
               "camera 0 GHOST read");
    reg_expect(cam(1, tb_table_addr(hdr("DA_ISP_TBL_NOISE_BASE"), 2)), 32'h4321,
               "camera 1 NOISE read");

    // LSC requests name the window's camera
    reg_write(cam(1, tb_table_addr(hdr("DA_ISP_TBL_LSC_BASE"), 7)), 32'h0000_0777);
    expect_eq("camera 1 LSC write camera", lsc_last.camera, 1);
    expect_eq("camera 1 LSC write bank", lsc_last.bank, 1);
    reg_write(cam(0, tb_table_addr(hdr("DA_ISP_TBL_LSC_BASE"), 7)), 32'h0000_0555);
    expect_eq("camera 0 LSC write camera", lsc_last.camera, 0);
    reg_expect(cam(1, tb_table_addr(hdr("DA_ISP_TBL_LSC_BASE"), 7)), 32'h777, "camera 1 LSC read");
    reg_expect(cam(0, tb_table_addr(hdr("DA_ISP_TBL_LSC_BASE"), 7)), 32'h555, "camera 0 LSC read");
    expect_eq("stamp banks of camera 1 with no commit", ctrl_align_stamp[1].bank, 0);
  endtask

  task automatic test_camera_commits();
    bit ctx;
    logic [31:0] rdata;
    bit slverr;
    int waits;

    $display("test: commits of two cameras");
    do_reset(1'b1);
    enable_block();

    // A commit of camera 1 in the cycle of camera 0's accepted start
    reg_write(cam(1, hdr("DA_ISP_GAP_LIMIT")), 32'h0000_0011);
    fork
      commit_camera(1);
      begin
        wait_completion();
        ctx = ctrl_align_stamp[0].ctx;
        pulse_start(1'b1, 1'b0);
      end
    join
    expect_eq("camera 0 start keeps the reset set", regs_all_cfg[ctx].align.gap_limit, 0);
    expect_pending(1, 1, "camera 0 start in the commit cycle");
    expect_pending(0, 0, "camera 0 start in the commit cycle");
    expect_camera_busy(1, 1, "camera 1 commit pending");
    expect_camera_busy(0, 0, "camera 1 commit pending");
    pulse_sof_passed();
    pulse_done();
    expect_eq("camera 1 stamp with its commit pending", ctrl_align_stamp[1].no_history, 1);
    start_camera(1, ctx);
    expect_eq("camera 1 start takes its commit", regs_all_cfg[ctx].align.gap_limit, 16'h11);
    expect_pending(1, 0, "camera 1 commit taken");
    expect_camera_busy(1, 1, "camera 1 frame not passed");
    pulse_sof_passed();
    expect_camera_busy(1, 0, "camera 1 frame passed");
    pulse_done();

    // And the other way round
    reg_write(cam(0, hdr("DA_ISP_GAP_LIMIT")), 32'h0000_0022);
    fork
      commit_camera(0);
      begin
        wait_completion();
        ctx = ctrl_align_stamp[1].ctx;
        pulse_start(1'b1, 1'b1);
      end
    join
    expect_eq("camera 1 start keeps camera 1's active set", regs_all_cfg[ctx].align.gap_limit,
              16'h11);
    expect_pending(0, 1, "camera 1 start in the commit cycle");
    pulse_sof_passed();
    pulse_done();
    start_camera(0, ctx);
    expect_eq("camera 0 start takes its commit", regs_all_cfg[ctx].align.gap_limit, 16'h22);
    expect_pending(0, 0, "camera 0 commit taken");
    pulse_sof_passed();
    pulse_done();

    // A start without a commit fills from its own camera's active set
    start_camera(1, ctx);
    expect_eq("camera 1 active set", regs_all_cfg[ctx].align.gap_limit, 16'h11);
    start_camera(0, ctx);
    expect_eq("camera 0 active set", regs_all_cfg[ctx].align.gap_limit, 16'h22);
    pulse_sof_passed();
    pulse_done();
    pulse_sof_passed();
    pulse_done();

    // Back-to-back commits to both windows
    reg_write(cam(0, hdr("DA_ISP_GAP_LIMIT")), 32'h0000_0033);
    reg_write(cam(1, hdr("DA_ISP_GAP_LIMIT")), 32'h0000_0044);
    commit_camera(0);
    commit_camera(1);
    expect_pending(0, 1, "back-to-back commits");
    expect_pending(1, 1, "back-to-back commits");
    expect_camera_busy(0, 1, "back-to-back commits");
    expect_camera_busy(1, 1, "back-to-back commits");
    start_camera(1, ctx);
    expect_eq("camera 1 takes its own commit", regs_all_cfg[ctx].align.gap_limit, 16'h44);
    expect_pending(0, 1, "camera 0 commit left by camera 1's start");
    expect_pending(1, 0, "camera 1 commit taken");
    start_camera(0, ctx);
    expect_eq("camera 0 takes its own commit", regs_all_cfg[ctx].align.gap_limit, 16'h33);
    expect_pending(0, 0, "camera 0 commit taken");
    pulse_sof_passed();
    expect_camera_busy(1, 0, "camera 1 frame passed");
    expect_camera_busy(0, 1, "camera 0 frame not passed");
    pulse_sof_passed();
    expect_camera_busy(0, 0, "camera 0 frame passed");
    pulse_done();
    pulse_done();

    // A commit while a frame of the same camera is in flight
    start_camera(0, ctx);
    reg_write(cam(0, hdr("DA_ISP_GAP_LIMIT")), 32'h0000_0055);
    commit_camera(0);
    expect_eq("frame in flight keeps its context", regs_all_cfg[ctx].align.gap_limit, 16'h33);
    reg_write_refused(cam(0, hdr("DA_ISP_GAP_LIMIT")), 32'h0000_0066);
    reg_write_refused(cam(0, tb_table_addr(hdr("DA_ISP_TBL_TONE_BASE"), 0)), 32'h1);
    pulse_sof_passed();
    expect_pending(0, 1, "commit pending behind the frame in flight");
    pulse_done();
    start_camera(1, ctx);
    expect_eq("camera 1 start leaves camera 0's commit", regs_all_cfg[ctx].align.gap_limit, 16'h44);
    expect_pending(0, 1, "camera 0 commit after camera 1's start");
    start_camera(0, ctx);
    expect_eq("camera 0 next start takes the commit", regs_all_cfg[ctx].align.gap_limit, 16'h55);
    reg_expect(cam(0, hdr("DA_ISP_GAP_LIMIT")), 32'h55, "refused write left the shadow");
    pulse_sof_passed();
    pulse_done();
    pulse_sof_passed();
    pulse_done();

    // Busy of one camera leaves the other window open
    commit_camera(0);
    expect_camera_busy(0, 1, "camera 0 committed");
    expect_camera_busy(1, 0, "camera 0 committed");
    reg_write_refused(cam(0, hdr("DA_ISP_STAGGER")), 32'h0000_0101);
    reg_write(cam(1, hdr("DA_ISP_STAGGER")), 32'h0000_0101);
    apb_xfer(1'b1, cam(1, tb_table_addr(hdr("DA_ISP_TBL_SDN_BASE"), 3)), 32'h0000_0009, rdata,
             slverr, waits);
    expect_eq("camera 1 table write while camera 0 is busy", slverr, 0);
    apb_xfer(1'b1, cam(0, tb_table_addr(hdr("DA_ISP_TBL_SDN_BASE"), 3)), 32'h0000_0009, rdata,
             slverr, waits);
    expect_eq("camera 0 table write while camera 0 is busy", slverr, 1);
    reg_write(cam(1, tb_table_addr(hdr("DA_ISP_TBL_LSC_BASE"), 2)), 32'h0000_0002);
    expect_eq("camera 1 LSC write while camera 0 is busy", lsc_last.camera, 1);
    reg_expect(cam(1, hdr("DA_ISP_STAGGER")), 32'h0101, "camera 1 STAGGER written");
    reg_expect(cam(0, hdr("DA_ISP_STAGGER")), 0, "camera 0 STAGGER refused");
    expect_eq("camera 1 SDN written", regs_sdn_lut[3][3], 'h9);
    expect_eq("camera 0 SDN refused", regs_sdn_lut[1][3], 0);
    expect_eq("camera 1 written tables", ctrl_align_stamp[1].bank, 0);
    commit_camera(1);
    expect_eq("camera 1 banks with its commit pending",
              ctrl_align_stamp[1].bank, (1 << TBL_SDN) | (1 << TBL_LSC));
    expect_eq("camera 0 banks untouched by camera 1's tables", ctrl_align_stamp[0].bank, 0);
    start_camera(1, ctx);
    expect_camera_busy(0, 1, "camera 1 start leaves camera 0 busy");
    expect_camera_busy(1, 1, "camera 1 start, frame not passed");
    start_camera(0, ctx);
    pulse_sof_passed();
    pulse_sof_passed();
    expect_camera_busy(0, 0, "both passed");
    expect_camera_busy(1, 0, "both passed");
    pulse_done();
    pulse_done();
  endtask

  // STAMPS OF EACH CAMERA
  task automatic expect_stamp(input int unsigned camera, input bit write, input bit no_history,
                              input string what);
    expect_eq({what, ": stamp camera"}, ctrl_align_stamp[camera].camera, camera);
    expect_eq({what, ": ref_write"}, ctrl_align_stamp[camera].ref_write, write);
    expect_eq({what, ": ref_read"}, ctrl_align_stamp[camera].ref_read, !write);
    expect_eq({what, ": no_history"}, ctrl_align_stamp[camera].no_history, no_history);
  endtask

  task automatic camera_frame(input int unsigned camera, input string what);
    stamp_t stamp;
    stamp = ctrl_align_stamp[camera];
    pulse_start(1'b1, 1'(camera));
    cycles(1);
    expect_eq({what, ": announced stamp"}, ctrl_ref_stamp, stamp);
    pulse_sof_passed();
    pulse_done();
  endtask

  task automatic test_camera_stamps();
    int length;
    logic [TABLES-1:0] banks;

    $display("test: stamps of each camera");
    do_reset(1'b1);
    enable_block();

    // A B A B
    expect_stamp(0, 0, 1, "first A");
    expect_stamp(1, 0, 1, "first B");
    camera_frame(0, "A1");
    expect_stamp(0, 1, 0, "A after A1");
    expect_stamp(1, 0, 1, "B after A1");
    camera_frame(1, "B1");
    expect_stamp(0, 1, 0, "A after B1");
    expect_stamp(1, 1, 0, "B after B1");
    camera_frame(0, "A2");
    expect_stamp(0, 0, 0, "A after A2");
    camera_frame(1, "B2");
    expect_stamp(1, 0, 0, "B after B2");
    expect_eq("tag counts both cameras", ctrl_align_stamp[0].tag, 4);
    expect_eq("tag the same for both", ctrl_align_stamp[1].tag, 4);
    expect_eq("context alternates over both", ctrl_align_stamp[1].ctx, 0);

    // A A B
    camera_frame(0, "A3");
    camera_frame(0, "A4");
    expect_stamp(0, 0, 0, "A after A A");
    expect_stamp(1, 0, 0, "B after A A");
    camera_frame(1, "B3");
    expect_stamp(1, 1, 0, "B after A A B");
    expect_stamp(0, 0, 0, "A after A A B");

    // Banks of one camera
    for (int unsigned s = 0; s < TONE_ENTRIES; s++) begin
      reg_write(cam(1, tb_table_addr(hdr("DA_ISP_TBL_TONE_BASE"), s)), 32'(s));
    end
    reg_write(cam(1, tb_table_addr(hdr("DA_ISP_TBL_LSC_BASE"), 0)), 32'h0000_0100);
    commit_camera(1);
    banks = '0;
    banks[TBL_TONE] = 1'b1;
    banks[TBL_LSC] = 1'b1;
    expect_eq("camera 1 banks pending", ctrl_align_stamp[1].bank, banks);
    expect_eq("camera 0 banks", ctrl_align_stamp[0].bank, 0);
    pulse_start(1'b1, 1'b1);
    expect_eq("camera 1 LSC bank 1 in use, physical bank 3", ctrl_lsc_bank_in_use, 4'b1000);
    expect_eq("camera 1 TONE active bank is bank 3", regs_tone_lut[3][100], 100);
    pulse_start(1'b1, 1'b0);
    expect_eq("camera 0 LSC bank 0 in use as well", ctrl_lsc_bank_in_use, 4'b1001);
    expect_eq("camera 1 banks kept", ctrl_align_stamp[1].bank, banks);
    pulse_sof_passed();
    pulse_done();
    expect_eq("camera 0 frame alone in flight", ctrl_lsc_bank_in_use, 4'b0001);
    pulse_sof_passed();
    pulse_done();
    reg_expect(cam(1, tb_table_addr(hdr("DA_ISP_TBL_TONE_BASE"), 7)), 32'(tone_node(7)),
               "camera 1 TONE reads its new shadow bank");
    reg_expect(cam(0, tb_table_addr(hdr("DA_ISP_TBL_TONE_BASE"), 7)), 32'(tone_node(7)),
               "camera 0 TONE reads bank 1");
    for (int unsigned s = 0; s < 4; s++) begin
      reg_write(cam(0, tb_table_addr(hdr("DA_ISP_TBL_TONE_BASE"), s)), 32'(s + 1));
    end
    expect_eq("camera 0 tone write reaches bank 1", regs_tone_lut[1][3], 4);
    expect_eq("camera 1 tone bank 2 untouched", regs_tone_lut[2][3], tone_node(3));

    // No-history compares a commit with the camera's own active set
    reg_write(cam(0, hdr("DA_ISP_FRAME_SIZE")), 32'h0438_0780);
    commit_camera(0);
    expect_stamp(0, 1, 1, "camera 0 frame size commit");
    expect_stamp(1, 0, 0, "camera 1 beside camera 0's commit");
    camera_frame(0, "A with the new size");
    reg_write(cam(1, hdr("DA_ISP_GAP_LIMIT")), 32'h0000_0010);
    commit_camera(1);
    cycles(1);
    expect_eq("camera 1 commit keeps its size, whatever camera 0 runs",
              ctrl_align_stamp[1].no_history, 0);
    camera_frame(1, "B without a size change");
    reg_write(cam(1, hdr("DA_ISP_REF_STRIDE")), 32'h0000_8000);
    commit_camera(1);
    cycles(1);
    expect_eq("camera 1 REF_STRIDE commit", ctrl_align_stamp[1].no_history, 1);
    expect_eq("camera 0 unaffected", ctrl_align_stamp[0].no_history, 0);
    camera_frame(1, "B with the new stride");
    expect_stamp(1, 0, 0, "B after its stride frame");

    // Enable sets no-history for both
    reg_write(hdr("DA_ISP_CTRL"), 0);
    wait_abort_end(length);
    enable_block();
    expect_eq("camera 0 no_history after enable", ctrl_align_stamp[0].no_history, 1);
    expect_eq("camera 1 no_history after enable", ctrl_align_stamp[1].no_history, 1);
  endtask

  // RESULTS, LOG AND ABORT OF EACH CAMERA
  task automatic expect_camera_results(input int unsigned camera, input int unsigned frame,
                                       input plane_crc_t crc, input bit valid, input string what);
    logic [31:0] status;
    reg_expect(cam(camera, hdr("DA_ISP_RESULT_FRAME")), frame, {what, ": RESULT_FRAME"});
    reg_expect(cam(camera, hdr("DA_ISP_CRC_Y")), crc.y, {what, ": CRC_Y"});
    reg_expect(cam(camera, hdr("DA_ISP_CRC_UV")), crc.uv, {what, ": CRC_UV"});
    reg_expect(cam(camera, hdr("DA_ISP_CRC_IR")), crc.ir, {what, ": CRC_IR"});
    reg_read(cam(camera, hdr("DA_ISP_STATUS")), status);
    expect_eq({what, ": results_valid"}, (status & hdr("DA_ISP_STATUS_RESULTS_VALID_MASK")) != 0,
              valid);
  endtask

  task automatic test_camera_results();
    int length;
    plane_crc_t zero;

    $display("test: results, statistics and error log of each camera");
    zero = '0;
    foreach (stats_memory[bank, index]) stats_memory[bank][index] = stats_word(bank, index);
    stats_error_index = -1;
    do_reset(1'b1);
    enable_block();

    // Frame 0 of camera 0, frame 1 of camera 1
    pulse_start(1'b1, 1'b0);
    pulse_start(1'b1, 1'b1);
    stats_read(5, 0, 1, "camera 0 before any frame");
    stats_read(5, 2, 1, "camera 1 before any frame");
    pulse_sides(1, 1, 1, crc_of(0));
    expect_camera_results(0, 0, crc_of(0), 1, "camera 0 frame done");
    expect_camera_results(1, 0, zero, 0, "camera 1 untouched by camera 0's frame");
    stats_read(5, 1, 1, "camera 0 flips its bank");
    stats_read(5, 2, 1, "camera 1 keeps its bank");
    pulse_sides(1, 1, 1, crc_of(1));
    expect_camera_results(1, 1, crc_of(1), 1, "camera 1 frame done");
    expect_camera_results(0, 0, crc_of(0), 1, "camera 0 kept");
    stats_read(HIST_BINS + 3, 3, 0, "camera 1 flips its bank");
    stats_read(HIST_BINS + 3, 1, 0, "camera 0 kept its bank");

    // A A B: frame numbers stay global
    pulse_start(1'b1, 1'b0);
    pulse_sides(1, 1, 1, crc_of(2));
    pulse_start(1'b1, 1'b0);
    pulse_sides(1, 1, 1, crc_of(3));
    pulse_start(1'b1, 1'b1);
    pulse_sides(1, 1, 1, crc_of(4));
    expect_camera_results(0, 3, crc_of(3), 1, "camera 0 after A A B");
    expect_camera_results(1, 4, crc_of(4), 1, "camera 1 after A A B");
    stats_read(0, 1, 0, "camera 0 bank after two more frames");
    stats_read(0, 2, 0, "camera 1 bank after one more frame");

    // Error log camera: a stream fault names its own camera
    pulse_start(1'b1, 1'b0);
    pulse_fault(0, make_camera_fault(CAUSE_CAMERA_INDEX, 1, 1, 7));
    expect_eq("abort on CAMERA_INDEX", ctrl_all_abort, 1);
    expect_eq("irq on CAMERA_INDEX with the reset enables", irq, 1);
    reg_expect(hdr("DA_ISP_ERR_STATUS"), 32'h0000_0008, "CAMERA_INDEX at bit 3");
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 32'h8001_0103, "CAMERA_INDEX logged with camera 1");
    reg_expect(hdr("DA_ISP_ERR_LINE"), 7, "CAMERA_INDEX line");
    reg_expect(cam(1, hdr("DA_ISP_ERR_CAUSE")), 0, "ERR_CAUSE absent from camera 1's window");
    wait_abort_end(length);
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    expect_camera_results(0, 3, crc_of(3), 1, "camera 0 results after the abort");

    // A table fault names the camera of its bank
    pulse_start(1'b1, 1'b0);
    pulse_fault(1, make_camera_fault(CAUSE_TABLE_FATAL, 0, 1, 40));
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 32'h8001_0008, "TABLE_FATAL logged with camera 1");
    wait_abort_end(length);
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);

    // Other faults take the oldest frame's camera
    pulse_start(1'b1, 1'b1);
    pulse_start(1'b1, 1'b0);
    pulse_fault(2, make_camera_fault(CAUSE_OUT_WRITE, 0, 0, 3));
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 32'h8001_0007, "OUT_WRITE with camera 1 oldest");
    wait_abort_end(length);
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    pulse_start(1'b1, 1'b0);
    pulse_start(1'b1, 1'b1);
    pulse_fault(5, make_camera_fault(CAUSE_BUS_TIMEOUT, 1, 1, 4));
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 32'h8000_010B,
               "BUS_TIMEOUT with camera 0 oldest, its own camera field ignored");
    wait_abort_end(length);
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    pulse_buffer(BUF_OUT, buffer_event(0, 1'b1));
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 32'h8000_0009, "buffer fault with no frame in flight");
    wait_abort_end(length);
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    pulse_fault(0, make_camera_fault(CAUSE_FRAME_START, 0, 1, 0));
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 32'h8001_0004, "stream fault with no frame in flight");
    wait_abort_end(length);
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    out_ctrl_fault = make_camera_fault(CAUSE_BUS_HANG, 0, 0, 0);
    cycles(1);
    out_ctrl_fault = '0;
    expect_eq("irq for cause 12 with the reset enables", irq, 1);
    wait_abort_end(length);
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
  endtask

  task automatic test_camera_abort();
    int length;
    bit ctx;

    $display("test: abort with frames of both cameras in flight");
    do_reset(1'b1);
    enable_block();
    camera_frame(0, "A before the abort");
    camera_frame(1, "B before the abort");
    camera_frame(1, "second B before the abort");
    reg_write(cam(1, hdr("DA_ISP_GAP_LIMIT")), 32'h0000_0077);
    commit_camera(1);
    pulse_start(1'b1, 1'b1);
    pulse_start(1'b1, 1'b0);
    reg_write(cam(0, hdr("DA_ISP_GAP_LIMIT")), 32'h0000_0088);
    commit_camera(0);
    pulse_fault(0, make_camera_fault(CAUSE_LINE_LENGTH, 0, 0, 2));
    expect_camera_busy(0, 1, "camera 0 pending during the abort");
    expect_camera_busy(1, 1, "camera 1 taken during the abort");
    wait_abort_end(length);
    expect_counter("DA_ISP_CNT_FRAME_ABORT", 2);
    expect_counter("DA_ISP_CNT_FRAME_DONE", 3);
    expect_eq("camera 0 no_history after the abort", ctrl_align_stamp[0].no_history, 1);
    expect_eq("camera 1 no_history after the abort", ctrl_align_stamp[1].no_history, 1);
    expect_eq("camera 0 select kept by the abort", ctrl_align_stamp[0].ref_write, 0);
    expect_eq("camera 1 select kept by the abort", ctrl_align_stamp[1].ref_write, 1);
    expect_pending(0, 1, "camera 0 commit survives the abort");
    expect_camera_busy(0, 1, "camera 0 pending after the abort");
    expect_pending(1, 0, "camera 1 commit taken before the abort");
    expect_camera_busy(1, 0, "camera 1 taken commit ends with the abort");
    expect_eq("nothing in flight", ctrl_lsc_bank_in_use, 0);
    start_camera(1, ctx);
    expect_eq("camera 1 runs on its taken set", regs_all_cfg[ctx].align.gap_limit, 16'h77);
    start_camera(0, ctx);
    expect_eq("camera 0 takes its surviving commit", regs_all_cfg[ctx].align.gap_limit, 16'h88);
    pulse_sof_passed();
    pulse_sof_passed();
    pulse_done();
    pulse_done();
    expect_stamp(0, 1, 0, "A after the abort");
    expect_stamp(1, 0, 0, "B after the abort");
  endtask

  // Both cameras with results, selects, written shadows and pending commits,
  // then a reset in the middle of an abort.
  task automatic camera_traffic_then_reset();
    enable_block();
    pulse_start(1'b1, 1'b0);
    pulse_start(1'b1, 1'b1);
    pulse_sides(1, 1, 1, crc_of(0));
    pulse_sides(1, 1, 1, crc_of(1));
    reg_write(cam(0, hdr("DA_ISP_GAP_LIMIT")), 32'h0000_0123);
    reg_write(cam(1, hdr("DA_ISP_GAP_LIMIT")), 32'h0000_0456);
    commit_camera(0);
    commit_camera(1);
    pulse_start(1'b1, 1'b0);
    all_ctrl_idle = '0;
    pulse_fault(0, make_camera_fault(CAUSE_CAMERA_INDEX, 0, 1, 3));
    cycles(3);
    expect_eq("abort running before the reset", ctrl_all_abort, 1);
    expect_eq("camera 1 select toggled before the reset", ctrl_align_stamp[1].ref_write, 1);
    expect_pending(1, 1, "camera 1 commit before the reset");

    rst_n = 1'b0;
    idle_inputs();
    #0.1;
    expect_eq("PREADY in reset", apb_pready, 0);
    cycles(2);
    rst_n = 1'b1;
  endtask

  task automatic test_camera_reset();
    logic [31:0] rdata;
    bit slverr;
    int waits;

    $display("test: reset with both cameras, first access to each window");
    do_reset(1'b1);

    // Camera 1's window first
    camera_traffic_then_reset();
    apb_xfer(1'b0, cam(1, hdr("DA_ISP_STATUS")), '0, rdata, slverr, waits);
    expect_eq("camera 1 STATUS in the first cycle after reset", rdata, 0);
    expect_eq("camera 1 STATUS PSLVERR", slverr, 0);
    expect_eq("camera 1 STATUS wait states", waits, 0);
    reg_expect(cam(0, hdr("DA_ISP_STATUS")), status_word(1, 0, 1, 0, 0), "camera 0 STATUS");
    reg_expect(cam(1, hdr("DA_ISP_GAP_LIMIT")), 0, "camera 1 GAP_LIMIT after reset");
    reg_expect(cam(1, hdr("DA_ISP_CTRL")), 0, "camera 1 commit cleared by reset");
    reg_expect(cam(1, hdr("DA_ISP_RESULT_FRAME")), 0, "camera 1 RESULT_FRAME after reset");
    reg_expect(cam(1, hdr("DA_ISP_CRC_Y")), 0, "camera 1 CRC_Y after reset");
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 0, "ERR_CAUSE after reset");
    expect_stamp(0, 0, 1, "camera 0 after reset");
    expect_stamp(1, 0, 1, "camera 1 after reset");
    expect_eq("camera 1 banks after reset", ctrl_align_stamp[1].bank, 0);

    // Camera 0's window first
    camera_traffic_then_reset();
    apb_xfer(1'b1, cam(0, hdr("DA_ISP_GAP_LIMIT")), 32'h0000_0abc, rdata, slverr, waits);
    expect_eq("camera 0 write PSLVERR in the first cycle after reset", slverr, 0);
    expect_eq("camera 0 write wait states", waits, 0);
    reg_expect(cam(0, hdr("DA_ISP_GAP_LIMIT")), 32'h0abc, "camera 0 first write taken");
    reg_expect(cam(1, hdr("DA_ISP_GAP_LIMIT")), 0, "camera 1 GAP_LIMIT after the second reset");
    reg_expect(cam(0, hdr("DA_ISP_CTRL")), 0, "camera 0 commit cleared by reset");

    // A write to camera 1's window in the first cycle, then its commit
    camera_traffic_then_reset();
    apb_xfer(1'b1, cam(1, hdr("DA_ISP_GAP_LIMIT")), 32'h0000_0def, rdata, slverr, waits);
    expect_eq("camera 1 write PSLVERR in the first cycle after reset", slverr, 0);
    expect_eq("camera 1 write wait states", waits, 0);
    reg_expect(cam(1, hdr("DA_ISP_GAP_LIMIT")), 32'h0def, "camera 1 first write taken");
    reg_expect(cam(0, hdr("DA_ISP_GAP_LIMIT")), 0, "camera 0 GAP_LIMIT after the third reset");
    enable_block();
    commit_camera(1);
    expect_camera_busy(1, 1, "camera 1 commit after reset");
    expect_camera_busy(0, 0, "camera 1 commit after reset");
  endtask

  // REST SCRUB
  // A sweep decision leaves only with an announcement.
  always @(negedge clk) begin
    if (rst_n && !ctrl_ref_valid && ctrl_ref_scrub) begin
      errors++;
      $display("ERROR %0t: sweep decision without an announcement", $time);
    end
  end

  string scrub_names[da_regs_pkg::SCRUB_COUNTERS] = '{
      "DA_ISP_CNT_SCRUB_CORRECTED",
      "DA_ISP_CNT_SCRUB_SWEEPS",
      "DA_ISP_CNT_SCRUB_READ_ERROR",
      "DA_ISP_CNT_SCRUB_WRITE_ERROR"
  };

  task automatic test_scrub_header();
    da_regs_pkg::status_reg_t status;
    status = '0;
    status.scrubbing = 1'b1;
    expect_eq("header STATUS.scrubbing mask", hdr("DA_ISP_STATUS_SCRUBBING_MASK"), 32'(status));
    expect_eq("header STATUS.scrubbing mask value", hdr("DA_ISP_STATUS_SCRUBBING_MASK"),
              32'h0000_0100);
    expect_eq("header STATUS.scrubbing shift", hdr("DA_ISP_STATUS_SCRUBBING_SHIFT"), 8);
    expect_eq("header cause SCRUB_READ", hdr("DA_ISP_CAUSE_SCRUB_READ"),
              da_regs_pkg::CAUSE_SCRUB_READ_BIT);
    expect_eq("header cause SCRUB_WRITE", hdr("DA_ISP_CAUSE_SCRUB_WRITE"),
              da_regs_pkg::CAUSE_SCRUB_WRITE_BIT);
    expect_eq("header cause SCRUB_READ value", hdr("DA_ISP_CAUSE_SCRUB_READ"), 19);
    expect_eq("header cause SCRUB_WRITE value", hdr("DA_ISP_CAUSE_SCRUB_WRITE"), 20);
    expect_eq("scrub causes are not fatal", FATAL_CAUSES[19] || FATAL_CAUSES[20], 0);
    for (int unsigned index = 0; index < da_regs_pkg::SCRUB_COUNTERS; index++) begin
      expect_eq({"header ", scrub_names[index]}, hdr(scrub_names[index]),
                32'(da_regs_pkg::ADDR_SCRUB_COUNTER_BASE) + 4 * index);
      expect_eq({"header value of ", scrub_names[index]}, hdr(scrub_names[index]),
                32'h0000_00B0 + 4 * index);
    end
  endtask

  int scrub_frames[CAMERAS];  // accepted frames of each camera since reset

  task automatic scrub_reset();
    do_reset(1'b1);
    foreach (scrub_frames[camera]) scrub_frames[camera] = 0;
  endtask

  // TNR_CTRL of the camera, committed; hist_max keeps its reset value.
  task automatic scrub_tnr(input int unsigned camera, input bit enable);
    reg_write(cam(camera, hdr("DA_ISP_TNR_CTRL")),
              (enable ? hdr("DA_ISP_TNR_CTRL_ENABLE_MASK") : 0) | 32'h0000_0400);
    commit_camera(camera);
  endtask

  // Accepts a start of the camera and checks the sweep decision announced
  // with it. The swept buffer is the one that the other camera's last frame
  // wrote, counted from reset.
  task automatic scrub_start(input int unsigned camera, input bit sweep, input string what);
    int unsigned rest;
    rest = 1 - camera;
    pulse_start(1'b1, 1'(camera));
    expect_eq({what, ": announced"}, ctrl_ref_valid, 1);
    expect_eq({what, ": sweep"}, ctrl_ref_scrub, sweep);
    if (sweep) begin
      expect_eq({what, ": swept buffer"}, ctrl_ref_scrub_buffer, scrub_frames[rest] % 2 == 0);
      expect_eq({what, ": swept camera's read select"}, ctrl_align_stamp[rest].ref_read,
                ctrl_ref_scrub_buffer);
    end
    scrub_frames[camera]++;
  endtask

  task automatic scrub_frame(input int unsigned camera, input bit sweep, input string what);
    scrub_start(camera, sweep, what);
    pulse_sof_passed();
    pulse_done();
  endtask

  // Frames named by camera letter, with a 1 for every start that sweeps.
  task automatic scrub_sequence(input string cameras, input string sweeps, input string what);
    for (int index = 0; index < cameras.len(); index++) begin
      scrub_frame(cameras.getc(index) == "B", sweeps.getc(index) == "1", $sformatf(
                  "%s, frame %0d (%s)", what, index, cameras));
    end
  endtask

  task automatic test_scrub_decision();
    int length;

    $display("test: rest scrub decision");
    scrub_reset();
    scrub_tnr(0, 1'b1);
    scrub_tnr(1, 1'b1);
    enable_block();
    scrub_sequence("ABAB", "0000", "after reset");
    scrub_sequence("AAAB", "0110", "A A A B");
    scrub_sequence("BBA", "110", "B B after A A A B");

    // A commit of the resting camera holds its sweeps off until it is taken.
    // A commit in camera 0's window writes CTRL.enable again, which is no
    // new setting of it.
    scrub_tnr(1, 1'b1);
    scrub_sequence("AA", "00", "camera 1 commit pending");
    scrub_sequence("BAA", "001", "camera 1 commit taken");
    scrub_tnr(0, 1'b1);
    scrub_sequence("BB", "00", "camera 0 commit pending");
    scrub_sequence("ABB", "001", "camera 0 commit taken");

    // A commit written in the cycle of the start beat counts as pending
    scrub_sequence("AA", "01", "before the commit at the beat");
    fork
      commit_camera(1);
      begin
        wait_completion();
        @(negedge clk);
        scrub_start(0, 1'b0, "commit of camera 1 in the cycle of the start beat");
      end
    join
    pulse_sof_passed();
    pulse_done();
    expect_pending(1, 1, "commit at the beat, after camera 0's start");
    scrub_sequence("BAA", "001", "commit at the beat taken");

    // One written a cycle after the beat does not
    fork
      commit_camera(1);
      begin
        wait_completion();
        scrub_start(0, 1'b1, "commit of camera 1 a cycle after the start beat");
      end
    join
    pulse_sof_passed();
    pulse_done();
    expect_pending(1, 1, "commit after the beat, after camera 0's start");
    scrub_sequence("ABAA", "0001", "commit after the beat taken");

    // The resting camera's temporal denoiser off in its active set
    scrub_tnr(1, 1'b0);
    scrub_sequence("BAAA", "0000", "camera 1 without TNR");
    scrub_sequence("BB", "01", "camera 0 swept beside camera 1 without TNR");
    scrub_tnr(1, 1'b1);
    scrub_sequence("BAA", "101", "camera 1 TNR back on");

    // CTRL.enable set again starts the history over
    scrub_sequence("B", "0", "before the stop");
    reg_write(hdr("DA_ISP_CTRL"), 0);
    wait_abort_end(length);
    enable_block();
    scrub_sequence("BBAA", "0001", "after CTRL.enable");

    // So does the end of an abort
    pulse_fault(0, make_fault(CAUSE_LINE_ORDER, 0, 0));
    wait_abort_end(length);
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    scrub_sequence("AABB", "0001", "after an abort");

    // Camera 1's frames first after reset
    scrub_reset();
    scrub_tnr(0, 1'b1);
    scrub_tnr(1, 1'b1);
    enable_block();
    scrub_sequence("BBAAB", "00010", "after reset, B first");

    // Both cameras with the reset settings never sweep
    scrub_reset();
    enable_block();
    scrub_sequence("ABAABB", "000000", "TNR off in both");
  endtask

  task automatic expect_scrubbing(input int unsigned camera, input bit scrubbing,
                                  input string what);
    logic [31:0] status;
    reg_read(cam(camera, hdr("DA_ISP_STATUS")), status);
    expect_eq($sformatf("%s: camera %0d STATUS.scrubbing", what, camera),
              (status & hdr("DA_ISP_STATUS_SCRUBBING_MASK")) != 0, scrubbing);
  endtask

  task automatic test_scrub_status();
    logic [31:0] status;

    $display("test: scrubbing status");
    scrub_reset();
    expect_scrubbing(0, 0, "reset");
    expect_scrubbing(1, 0, "reset");

    // The bit of the swept camera shows in its own window, from the cycle of
    // the reference DMA's bit
    for (int unsigned camera = 0; camera < CAMERAS; camera++) begin
      ref_regs_scrubbing = CAMERAS'(1 << camera);
      expect_scrubbing(camera, 1, "reference DMA scrubbing");
      expect_scrubbing(1 - camera, 0, "reference DMA scrubbing the other camera");
      reg_read(cam(camera, hdr("DA_ISP_STATUS")), status);
      expect_eq($sformatf("camera %0d STATUS while scrubbing", camera), status,
                camera == 0 ? status_word(1, 0, 1, 0, 0) | hdr("DA_ISP_STATUS_SCRUBBING_MASK") :
                hdr("DA_ISP_STATUS_SCRUBBING_MASK"));
      ref_regs_scrubbing = '0;
      expect_scrubbing(camera, 0, "reference DMA done");
    end

    // From the announcement: the start pulse follows the beat by a cycle and
    // the announcement by another, and the reference DMA raises its bit in
    // the cycle after that.
    scrub_tnr(0, 1'b1);
    scrub_tnr(1, 1'b1);
    enable_block();
    scrub_sequence("ABA", "000", "status, before the sweep");
    fork
      scrub_start(0, 1'b1, "status, sweep of camera 1");
      expect_scrubbing(1, 0, "read set up in the cycle of the start pulse");
    join
    pulse_sof_passed();
    pulse_done();
    expect_scrubbing(1, 0, "sweep refused by the reference DMA");

    pulse_start(1'b1, 1'b0);
    scrub_frames[0]++;
    expect_eq("sweep of camera 1 again", ctrl_ref_valid && ctrl_ref_scrub, 1);
    fork
      expect_scrubbing(1, 1, "read set up in the second cycle after the beat");
      begin
        @(negedge clk);
        ref_regs_scrubbing[1] = 1'b1;
      end
    join
    expect_scrubbing(1, 1, "sweep running");
    expect_scrubbing(0, 0, "sweep running, other camera");
    pulse_sof_passed();
    pulse_done();
    expect_scrubbing(1, 1, "sweep going on after the frame");
    ref_regs_scrubbing[1] = 1'b0;
    expect_scrubbing(1, 0, "sweep done");

    // A commit of the resting camera written a cycle after the beat of a
    // sweeping start reads scrubbing at once
    fork
      commit_camera(1);
      begin
        wait_completion();
        scrub_start(0, 1'b1, "status, commit after the beat");
      end
    join
    fork
      expect_scrubbing(1, 1, "first read after the commit");
      begin
        @(negedge clk);
        ref_regs_scrubbing[1] = 1'b1;
      end
    join
    pulse_sof_passed();
    pulse_done();
    ref_regs_scrubbing[1] = 1'b0;
    expect_scrubbing(1, 0, "sweep done after the commit");
    scrub_sequence("BAA", "001", "status, commit taken");

    // A start accepted as an abort begins sweeps nothing
    align_ctrl_fault = make_fault(CAUSE_LINE_ORDER, 0, 0);
    pulse_start(1'b1, 1'b0);
    align_ctrl_fault = '0;
    expect_eq("abort with the sweeping start", ctrl_all_abort, 1);
    expect_eq("no announcement into an abort", ctrl_ref_valid, 0);
    expect_scrubbing(1, 0, "start into an abort");
  endtask

  task automatic pulse_scrub(input bit camera, input int unsigned corrected, input bit sweep_done,
                             input bit read_error, input bit write_error, input int count = 1);
    all_regs_events.ref_dma.scrub.camera = camera;
    all_regs_events.ref_dma.scrub.corrected = event_count_t'(corrected);
    all_regs_events.ref_dma.scrub.sweep_done = sweep_done;
    all_regs_events.ref_dma.scrub.read_error = read_error;
    all_regs_events.ref_dma.scrub.write_error = write_error;
    cycles(count);
    all_regs_events = '0;
  endtask

  task automatic expect_scrub_counters(input logic [31:0] want[CAMERAS][4], input string what);
    for (int unsigned camera = 0; camera < CAMERAS; camera++) begin
      for (int unsigned index = 0; index < da_regs_pkg::SCRUB_COUNTERS; index++) begin
        reg_expect(cam(camera, hdr(scrub_names[index])), want[camera][index], $sformatf(
                   "%s: camera %0d %s", what, camera, scrub_names[index]));
      end
    end
  endtask

  task automatic test_scrub_counters();
    logic [31:0] want[CAMERAS][4];

    $display("test: rest scrub counters");
    scrub_reset();
    foreach (want[camera, index]) want[camera][index] = 0;
    expect_scrub_counters(want, "reset");

    // Each window counts the sweeps of its own camera
    for (int unsigned camera = 0; camera < CAMERAS; camera++) begin
      pulse_scrub(1'(camera), 4, 0, 0, 0, 2);
      pulse_scrub(1'(camera), 1, 0, 0, 0);
      want[camera][0] += 9;
      expect_scrub_counters(want, $sformatf("corrected words of camera %0d", camera));
      pulse_scrub(1'(camera), 0, 1, 0, 0);
      want[camera][1] += 1;
      pulse_scrub(1'(camera), 0, 0, 1, 0, 3);
      want[camera][2] += 3;
      pulse_scrub(1'(camera), 0, 0, 0, 1, 2);
      want[camera][3] += 2;
      expect_scrub_counters(want, $sformatf("each event of camera %0d", camera));
      pulse_scrub(1'(camera), 3, 1, 1, 1);
      want[camera][0] += 3;
      want[camera][1] += 1;
      want[camera][2] += 1;
      want[camera][3] += 1;
      expect_scrub_counters(want, $sformatf("all events of camera %0d in one cycle", camera));
    end
    expect_counter("DA_ISP_CNT_REF_CORRECTED", 0);
    expect_counter("DA_ISP_CNT_REF_READ_ERROR", 0);
    expect_counter("DA_ISP_CNT_REF_WRITE_ERROR", 0);
    reg_expect(16'h00AC, 0, "gap below the scrub counters");
    reg_expect(cam(1, 16'h00AC), 0, "gap below camera 1's scrub counters");

    // A write of any value clears one counter of one window
    reg_write(cam(1, hdr("DA_ISP_CNT_SCRUB_SWEEPS")), 32'hDEAD_BEEF);
    want[1][1] = 0;
    expect_scrub_counters(want, "clear of camera 1's sweeps");
    reg_write(cam(0, hdr("DA_ISP_CNT_SCRUB_WRITE_ERROR")), 0);
    want[0][3] = 0;
    expect_scrub_counters(want, "clear of camera 0's write errors");

    // A clear in the cycle of an increment keeps the increment
    for (int unsigned camera = 0; camera < CAMERAS; camera++) begin
      for (int unsigned index = 0; index < da_regs_pkg::SCRUB_COUNTERS; index++) begin
        fork
          reg_write(cam(camera, hdr(scrub_names[index])), 32'h0000_1234);
          begin
            wait_completion();
            pulse_scrub(1'(camera), 2, 1, 1, 1);
          end
        join
        for (int unsigned other = 0; other < da_regs_pkg::SCRUB_COUNTERS; other++) begin
          if (other == index) want[camera][other] = other == 0 ? 2 : 1;
          else want[camera][other] += other == 0 ? 2 : 1;
        end
        expect_scrub_counters(want, $sformatf("clear of camera %0d %s at an increment", camera,
                                              scrub_names[index]));
      end
    end

    // A clear of one window meets an increment of the other
    fork
      reg_write(cam(0, hdr("DA_ISP_CNT_SCRUB_CORRECTED")), 32'h0000_0001);
      begin
        wait_completion();
        pulse_scrub(1'b1, 3, 0, 0, 0);
      end
    join
    want[0][0] = 0;
    want[1][0] += 3;
    expect_scrub_counters(want, "clear of camera 0 at an increment of camera 1");
  endtask

  task automatic test_scrub_causes();
    int length;
    logic [31:0] status;
    logic [31:0] scrub_causes;

    $display("test: rest scrub causes");
    scrub_causes = (1 << 19) | (1 << 20);
    scrub_reset();
    reg_expect(hdr("DA_ISP_IRQ_ENABLE"), 32'h0000_1FFF, "scrub causes not enabled after reset");
    enable_block();
    pulse_start(1'b1);

    pulse_scrub(1'b1, 0, 0, 1, 0);
    expect_eq("no abort for SCRUB_READ", ctrl_all_abort, 0);
    expect_eq("irq for SCRUB_READ with the reset enables", irq, 0);
    reg_expect(hdr("DA_ISP_ERR_STATUS"), 32'h0008_0000, "SCRUB_READ sets bit 19");
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 0, "SCRUB_READ not logged");
    pulse_scrub(1'b0, 0, 0, 0, 1);
    expect_eq("no abort for SCRUB_WRITE", ctrl_all_abort, 0);
    expect_eq("irq for SCRUB_WRITE with the reset enables", irq, 0);
    reg_expect(hdr("DA_ISP_ERR_STATUS"), scrub_causes, "SCRUB_WRITE sets bit 20");
    reg_expect(cam(1, hdr("DA_ISP_ERR_STATUS")), 0, "camera 1 window ERR_STATUS");
    reg_write(hdr("DA_ISP_ERR_STATUS"), 32'hFFE0_0000);
    reg_expect(hdr("DA_ISP_ERR_STATUS"), scrub_causes, "reserved bits clear nothing");
    reg_write(hdr("DA_ISP_ERR_STATUS"), 32'h0008_0000);
    reg_expect(hdr("DA_ISP_ERR_STATUS"), 32'h0010_0000, "W1C of bit 19 alone");
    reg_write(hdr("DA_ISP_ERR_STATUS"), 32'h0010_0000);
    reg_expect(hdr("DA_ISP_ERR_STATUS"), 0, "W1C of bit 20");
    expect_eq("frame still in flight", frames_in_flight(), 1);

    // Enabled, each raises irq one cycle after its pulse
    reg_write(hdr("DA_ISP_IRQ_ENABLE"), 32'h0008_0000);
    pulse_scrub(1'b0, 0, 0, 0, 1);
    expect_eq("irq for SCRUB_WRITE with SCRUB_READ enabled", irq, 0);
    pulse_scrub(1'b0, 0, 0, 1, 0);
    expect_eq("irq one cycle after SCRUB_READ", irq, 1);
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    reg_write(hdr("DA_ISP_IRQ_ENABLE"), 32'h0010_0000);
    expect_eq("irq after the clear", irq, 0);
    pulse_scrub(1'b1, 0, 0, 0, 1);
    expect_eq("irq one cycle after SCRUB_WRITE", irq, 1);
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    reg_write(hdr("DA_ISP_IRQ_ENABLE"), 32'h0000_1FFF);

    // During an abort: cause bits and counters, nothing else
    pulse_fault(0, make_fault(CAUSE_LINE_ORDER, 1, 7));
    all_ctrl_idle[9] = 1'b0;
    cycles(3);
    pulse_scrub(1'b1, 0, 0, 1, 1);
    all_ctrl_idle[9] = 1'b1;
    wait_abort_end(length);
    reg_read(hdr("DA_ISP_ERR_STATUS"), status);
    expect_eq("scrub causes during an abort", status, (1 << CAUSE_LINE_ORDER) | scrub_causes);
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 32'h8000_0101, "log keeps the fatal fault");
    reg_expect(cam(1, hdr("DA_ISP_CNT_SCRUB_READ_ERROR")), 2, "camera 1 read errors");
    reg_expect(cam(1, hdr("DA_ISP_CNT_SCRUB_WRITE_ERROR")), 2, "camera 1 write errors");
    reg_expect(cam(0, hdr("DA_ISP_CNT_SCRUB_WRITE_ERROR")), 2, "camera 0 write errors");

    // With the log empty a scrub cause is not logged
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
    pulse_scrub(1'b0, 0, 0, 1, 1);
    reg_expect(hdr("DA_ISP_ERR_CAUSE"), 32'h0000_0101, "scrub causes leave the log empty");
    reg_write(hdr("DA_ISP_ERR_STATUS"), '1);
  endtask

  // ACTIVE SETS FOR THE REFERENCE DMA
  task automatic test_scrub_active();
    $display("test: active sets for the rest scrub");
    scrub_reset();
    for (int unsigned camera = 0; camera < CAMERAS; camera++) begin
      expect_true($sformatf("camera %0d active frame after reset", camera),
                  regs_ref_active_frame[camera] == cfg_from_words(spec_reset_words()).frame);
      expect_true($sformatf("camera %0d active TNR after reset", camera),
                  regs_ref_active_tnr[camera] == cfg_from_words(spec_reset_words()).tnr);
    end
    reg_write(cam(1, hdr("DA_ISP_FRAME_SIZE")), 32'h0100_0200);
    reg_write(cam(1, hdr("DA_ISP_REF_BASE_1_LO")), 32'h0012_3400);
    reg_write(cam(1, hdr("DA_ISP_REF_BASE_1_HI")), 32'h0000_0056);
    reg_write(cam(1, hdr("DA_ISP_REF_STRIDE")), 32'h0000_1000);
    reg_write(cam(1, hdr("DA_ISP_TNR_CTRL")), 32'h0000_0301);
    commit_camera(1);
    enable_block();
    expect_eq("shadow set not active before the start", regs_ref_active_frame[1].width, 3840);
    pulse_start(1'b1, 1'b1);
    expect_eq("camera 1 active width", regs_ref_active_frame[1].width, 32'h200);
    expect_eq("camera 1 active height", regs_ref_active_frame[1].height, 32'h100);
    expect_eq("camera 1 active buffer 1 base", regs_ref_active_tnr[1].ref_base[1],
              40'h56_0012_3400);
    expect_eq("camera 1 active buffer 0 base", regs_ref_active_tnr[1].ref_base[0], 0);
    expect_eq("camera 1 active stride", regs_ref_active_tnr[1].ref_stride, 16'h1000);
    expect_eq("camera 1 active TNR enable", regs_ref_active_tnr[1].enable, 1);
    expect_eq("camera 1 active hist_max", regs_ref_active_tnr[1].hist_max, 3);
    expect_true("camera 0 active set unchanged",
                regs_ref_active_frame[0] == cfg_from_words(spec_reset_words()).frame &&
                regs_ref_active_tnr[0] == cfg_from_words(spec_reset_words()).tnr);
    pulse_sof_passed();
    pulse_done();
  endtask

  // RGB-IR SHADOW WORDS
  function automatic logic [16:0] word_addr_of(input int unsigned camera, input int unsigned word);
    return cam(camera, hdr(shadow_spec[word].name));
  endfunction

  // Accepts a start of camera 0 with a commit and returns the context it filled.
  task automatic commit_and_fill(output cfg_t filled);
    bit ctx;
    commit();
    start_camera(0, ctx);
    filled = regs_all_cfg[ctx];
    pulse_sof_passed();
    pulse_done();
  endtask

  task automatic test_ir_words();
    cfg_t filled;

    $display("test: RGB-IR shadow words");
    expect_eq("header PATTERN", hdr("DA_ISP_PATTERN"), 32'h01DC);
    expect_eq("header IR_PLANE", hdr("DA_ISP_IR_PLANE"), 32'h01F0);
    expect_eq("header PATTERN word", hdr("DA_ISP_PATTERN"), tb_cfg_addr(CW_PATTERN));
    expect_eq("header IR_PLANE word", hdr("DA_ISP_IR_PLANE"), tb_cfg_addr(CW_IR_PLANE));
    expect_eq("header PATTERN kind mask", hdr("DA_ISP_PATTERN_KIND_MASK"), 32'h0000_0003);
    expect_eq("header PATTERN phase mask", hdr("DA_ISP_PATTERN_PHASE_MASK"), 32'h0000_0F00);
    expect_eq("header PATTERN phase shift", hdr("DA_ISP_PATTERN_PHASE_SHIFT"), 8);
    expect_eq("header Bayer code", hdr("DA_ISP_PATTERN_BAYER"), PATTERN_BAYER);
    expect_eq("header 2x2 code", hdr("DA_ISP_PATTERN_RGBIR_2X2"), PATTERN_RGBIR_2);
    expect_eq("header 4x4 code", hdr("DA_ISP_PATTERN_RGBIR_4X4"), PATTERN_RGBIR_4);
    expect_eq("header IR_PLANE enable", hdr("DA_ISP_IR_PLANE_ENABLE_MASK"), 32'h8000_0000);
    expect_eq("header IR_PLANE stride", hdr("DA_ISP_IR_PLANE_STRIDE_MASK"), 32'h0000_FFFF);

    // Reset values and implemented bits in both windows
    do_reset(1'b1);
    for (int unsigned camera = 0; camera < CAMERAS; camera++) begin
      for (int unsigned word = CW_PATTERN; word <= CW_IR_PLANE; word++) begin
        reg_expect(word_addr_of(camera, word), shadow_spec[word].reset,
                   $sformatf("camera %0d %s reset", camera, shadow_spec[word].name));
      end
    end
    for (int unsigned camera = 0; camera < CAMERAS; camera++) begin
      for (int unsigned word = CW_PATTERN; word <= CW_IR_PLANE; word++) begin
        reg_write(word_addr_of(camera, word), '1);
        reg_expect(word_addr_of(camera, word), shadow_spec[word].mask,
                   $sformatf("camera %0d %s implemented bits", camera, shadow_spec[word].name));
        reg_write(word_addr_of(camera, word), shadow_spec[word].reset);
      end
    end

    // Values read back and reach the context
    enable_block();
    reg_write(hdr("DA_ISP_PATTERN"), 32'hFFFF_FA02);
    reg_write(hdr("DA_ISP_CCM_IR_0"), 32'hF800_0400);
    reg_write(hdr("DA_ISP_CCM_IR_1"), 32'hABCD_1234);
    reg_write(hdr("DA_ISP_IR_BASE_LO"), 32'h1234_5678);
    reg_write(hdr("DA_ISP_IR_BASE_HI"), 32'h0000_01A5);
    reg_write(hdr("DA_ISP_IR_PLANE"), 32'hFFFF_0780);
    reg_expect(hdr("DA_ISP_PATTERN"), 32'h0000_0A02, "PATTERN read back");
    reg_expect(hdr("DA_ISP_CCM_IR_0"), 32'hF800_0400, "CCM_IR_0 read back");
    reg_expect(hdr("DA_ISP_CCM_IR_1"), 32'h0000_1234, "CCM_IR_1 read back");
    reg_expect(hdr("DA_ISP_IR_BASE_LO"), 32'h1234_5678, "IR_BASE_LO read back");
    reg_expect(hdr("DA_ISP_IR_BASE_HI"), 32'h0000_00A5, "IR_BASE_HI read back");
    reg_expect(hdr("DA_ISP_IR_PLANE"), 32'h8000_0780, "IR_PLANE read back");
    reg_expect(cam(1, hdr("DA_ISP_PATTERN")), 0, "camera 1 PATTERN kept");
    commit_and_fill(filled);
    expect_eq("context pattern", filled.frame.pattern, PATTERN_RGBIR_4);
    expect_eq("context phase", filled.frame.phase, 4'hA);
    expect_eq("context c[0][3]", filled.ccm.coef[0][3], 16'h0400);
    expect_eq("context c[1][3]", filled.ccm.coef[1][3], 16'hF800);
    expect_eq("context c[2][3]", filled.ccm.coef[2][3], 16'h1234);
    expect_eq("context IR column", filled.ccm.ir_column, 1);
    expect_eq("context IR base", filled.out.ir_base, 40'hA5_1234_5678);
    expect_eq("context IR stride", filled.out.ir_stride, 16'h0780);
    expect_eq("context IR enable", filled.out.ir_enable, 1);
    expect_eq("active pattern for the reference DMA", regs_ref_active_frame[0].pattern,
              PATTERN_RGBIR_4);
    expect_eq("active phase for the reference DMA", regs_ref_active_frame[0].phase, 4'hA);

    // Code 3 reads back as written and runs as Bayer
    reg_write(hdr("DA_ISP_PATTERN"), 32'h0000_0503);
    reg_expect(hdr("DA_ISP_PATTERN"), 32'h0000_0503, "PATTERN code 3 read back");
    commit_and_fill(filled);
    expect_eq("code 3 context pattern", filled.frame.pattern, PATTERN_BAYER);
    expect_eq("code 3 context phase", filled.frame.phase, 4'h5);
    expect_eq("code 3 context IR column", filled.ccm.ir_column, 0);

    // The 2x2 pattern ignores phase bit 3
    reg_write(hdr("DA_ISP_PATTERN"), 32'h0000_0F01);
    reg_expect(hdr("DA_ISP_PATTERN"), 32'h0000_0F01, "2x2 PATTERN read back");
    commit_and_fill(filled);
    expect_eq("2x2 context pattern", filled.frame.pattern, PATTERN_RGBIR_2);
    expect_eq("2x2 context phase", filled.frame.phase, 4'h7);
  endtask

  // IR CURVE TABLE
  function automatic logic [TONE_W-1:0] ir_value(input int unsigned entry);
    return TONE_W'(entry * 29 + 3);
  endfunction

  function automatic logic [16:0] ir_addr(input int unsigned camera, input int unsigned entry);
    return cam(camera, tb_table_addr(hdr("DA_ISP_TBL_IR_BASE"), entry));
  endfunction

  task automatic test_ir_table();
    logic [31:0] rdata;
    bit slverr;
    int waits;
    logic [TABLES-1:0] banks;

    $display("test: IR curve table window");
    expect_eq("header IR table base", hdr("DA_ISP_TBL_IR_BASE"), da_regs_pkg::ADDR_IR_BASE);
    expect_eq("header IR table base value", hdr("DA_ISP_TBL_IR_BASE"), 32'hA600);
    expect_eq("header IR table entries", hdr("DA_ISP_TBL_IR_ENTRIES"), IR_CURVE_ENTRIES);
    expect_eq("header IR entry mask", hdr("DA_ISP_TBL_IR_ENTRY_MASK"), (1 << TONE_W) - 1);

    // Held during init, then the tone default in every bank
    do_reset(1'b0);
    fork
      apb_xfer(1'b0, ir_addr(0, 77), '0, rdata, slverr, waits);
      begin
        cycles(25);
        lsc_regs_init_done = 1'b1;
      end
    join
    expect_true($sformatf("IR read held during init (%0d wait states)", waits), waits >= 24);
    expect_eq("IR entry 77 default", rdata, 32'(tone_node(77)));
    for (int bank = 0; bank < TABLE_BANKS; bank++) begin
      for (int unsigned s = 0; s < IR_CURVE_ENTRIES; s++) begin
        expect_eq($sformatf("IR bank %0d node %0d default", bank, s), regs_tone_ir_lut[bank][s],
                  tone_node(s));
      end
    end
    for (int unsigned camera = 0; camera < CAMERAS; camera++) begin
      for (int unsigned s = 0; s < IR_CURVE_ENTRIES; s++) begin
        apb_xfer(1'b0, ir_addr(camera, s), '0, rdata, slverr, waits);
        expect_eq($sformatf("camera %0d IR entry %0d read", camera, s), rdata, 32'(tone_node(s)));
        expect_eq("wait states of an IR read", waits, 1);
        expect_eq("PSLVERR of an IR read", slverr, 0);
      end
    end

    // Writes reach camera 0's shadow bank, masked to 12 bits
    enable_block();
    for (int unsigned s = 0; s < IR_CURVE_ENTRIES; s++) begin
      apb_xfer(1'b1, ir_addr(0, s), 32'hABCD_F000 | 32'(ir_value(s)), rdata, slverr, waits);
      expect_eq("wait states of an IR write", waits, 0);
      expect_eq("PSLVERR of an IR write", slverr, 0);
    end
    for (int unsigned s = 0; s < IR_CURVE_ENTRIES; s++) begin
      expect_eq($sformatf("IR shadow bank entry %0d", s), regs_tone_ir_lut[1][s], ir_value(s));
      expect_eq($sformatf("IR active bank entry %0d", s), regs_tone_ir_lut[0][s], tone_node(s));
      expect_eq($sformatf("camera 1 IR entry %0d", s), regs_tone_ir_lut[3][s], tone_node(s));
      expect_eq($sformatf("TONE entry %0d kept", s), regs_tone_lut[1][s], tone_node(s));
    end
    reg_expect(ir_addr(0, 127), 32'(ir_value(127)), "IR entry 127 reads the shadow bank");
    reg_expect(ir_addr(1, 127), 32'(tone_node(127)), "camera 1 IR entry 127");

    // The commit switches the IR bank alone
    commit();
    banks = '0;
    banks[TBL_IR] = 1'b1;
    expect_eq("stamp banks with an IR commit pending", ctrl_align_stamp[0].bank, banks);
    reg_write_refused(ir_addr(0, 0), 32'h1);
    pulse_start(1'b1);
    expect_eq("stamp banks after the IR commit", ctrl_align_stamp[0].bank, banks);
    expect_eq("announced banks of the IR commit", ctrl_ref_stamp.bank, banks);
    reg_write_refused(ir_addr(0, 0), 32'h1);
    pulse_sof_passed();
    pulse_done();
    expect_eq("refused write left bank 1", regs_tone_ir_lut[1][0], ir_value(0));
    expect_eq("refused write left bank 0", regs_tone_ir_lut[0][0], tone_node(0));
    reg_expect(ir_addr(0, 5), 32'(tone_node(5)), "IR reads the new shadow bank");

    // A frame without a commit keeps the bank
    pulse_start(1'b1);
    expect_eq("IR bank kept without a commit", ctrl_align_stamp[0].bank, banks);
    pulse_sof_passed();
    pulse_done();

    // Camera 1 has its own banks
    reg_write(ir_addr(1, 3), 32'h0000_0123);
    expect_eq("camera 1 IR write", regs_tone_ir_lut[3][3], 12'h123);
    expect_eq("camera 0 IR banks kept", regs_tone_ir_lut[1][3], ir_value(3));
    commit_camera(1);
    expect_eq("camera 1 stamp banks with its IR commit", ctrl_align_stamp[1].bank, banks);
    reg_write_refused(ir_addr(1, 3), 32'h1);
    reg_write(ir_addr(0, 3), 32'h0000_0456);
    expect_eq("camera 0 window open while camera 1 is busy", regs_tone_ir_lut[0][3], 12'h456);
    pulse_start(1'b1, 1'b1);
    expect_eq("camera 1 bank after its commit", ctrl_align_stamp[1].bank, banks);
    expect_eq("camera 0 bank unchanged", ctrl_align_stamp[0].bank, banks);
    pulse_sof_passed();
    pulse_done();
    reg_expect(ir_addr(1, 3), 32'(tone_node(3)), "camera 1 reads its new shadow bank");
  endtask

  // IR-PLANE FLAG
  bit ir_plane_active[CAMERAS];

  task automatic ir_stamp_case(input int unsigned camera, input logic [31:0] pattern,
                               input bit enable, input bit want, input string what);
    reg_write(cam(camera, hdr("DA_ISP_PATTERN")), pattern);
    reg_write(cam(camera, hdr("DA_ISP_IR_PLANE")), enable ? 32'h8000_0F00 : 32'h0000_0F00);
    expect_eq({what, ": ir_plane before the commit"}, ctrl_align_stamp[camera].ir_plane,
              ir_plane_active[camera]);
    commit_camera(camera);
    expect_eq({what, ": ir_plane with the commit pending"}, ctrl_align_stamp[camera].ir_plane,
              want);
    expect_eq({what, ": other camera's ir_plane"}, ctrl_align_stamp[1-camera].ir_plane,
              ir_plane_active[1-camera]);
    pulse_start(1'b1, 1'(camera));
    cycles(1);
    expect_eq({what, ": ir_plane announced"}, ctrl_ref_stamp.ir_plane, want);
    expect_eq({what, ": ir_plane without a commit"}, ctrl_align_stamp[camera].ir_plane, want);
    pulse_sof_passed();
    pulse_done();
    pulse_start(1'b1, 1'(camera));
    cycles(1);
    expect_eq({what, ": ir_plane of a frame without a commit"}, ctrl_ref_stamp.ir_plane, want);
    pulse_sof_passed();
    pulse_done();
    ir_plane_active[camera] = want;
  endtask

  task automatic test_ir_stamp();
    $display("test: IR-plane flag of the stamp");
    do_reset(1'b1);
    ir_plane_active = '{default: 1'b0};
    expect_eq("camera 0 ir_plane out of reset", ctrl_align_stamp[0].ir_plane, 0);
    expect_eq("camera 1 ir_plane out of reset", ctrl_align_stamp[1].ir_plane, 0);
    enable_block();
    ir_stamp_case(0, 32'h0000_0001, 1'b1, 1'b1, "2x2 RGB-IR with enable");
    ir_stamp_case(0, 32'h0000_0000, 1'b1, 1'b0, "Bayer with enable");
    ir_stamp_case(0, 32'h0000_0002, 1'b0, 1'b0, "4x4 RGB-IR without enable");
    ir_stamp_case(0, 32'h0000_0302, 1'b1, 1'b1, "4x4 RGB-IR with enable");
    ir_stamp_case(0, 32'h0000_0003, 1'b1, 1'b0, "code 3 with enable");
    ir_stamp_case(1, 32'h0000_0001, 1'b1, 1'b1, "camera 1 2x2 RGB-IR with enable");
    ir_stamp_case(0, 32'h0000_0001, 1'b0, 1'b0, "2x2 RGB-IR without enable");
    ir_stamp_case(1, 32'h0000_0000, 1'b1, 1'b0, "camera 1 Bayer with enable");

    // A word written and restored before the commit changes nothing
    reg_write(hdr("DA_ISP_IR_PLANE"), 32'h8000_0F00);
    expect_eq("ir_plane without a commit", ctrl_align_stamp[0].ir_plane, 0);
    reg_write(hdr("DA_ISP_IR_PLANE"), 32'h0000_0F00);
    commit();
    expect_eq("restored IR_PLANE", ctrl_align_stamp[0].ir_plane, 0);
    pulse_start(1'b1);
    pulse_sof_passed();
    pulse_done();
  endtask

  // SEQUENCE
  initial begin
    idle_inputs();
    rst_n = 1'b0;
    lsc_regs_init_done = 1'b0;
    lsc_regs_rsp = '0;
    foreach (lsc_memory[bank, index]) lsc_memory[bank][index] = 12'(index + bank * 12'h800);
    @(negedge clk);

    test_header();
    test_reset_values();
    test_init_wait();
    test_frames();
    test_commit_alternate();
    test_commit_start_cycle();
    test_partial_tables();
    test_busy();
    test_commit_abort();
    test_fault_during_abort();
    test_start_during_abort();
    test_stop();
    test_error_log();
    test_counters();
    test_irq();
    test_reset_mid_traffic();
    test_ref_announce();
    test_done_both();
    test_history();
    test_noise_table();
    test_ref_causes();
    test_buffer_counter();
    test_limit_registers();
    test_done_three();
    test_stats_window();
    test_watchdog();
    test_bus_hang();
    test_new_causes();
    test_camera_map();
    test_camera_commits();
    test_camera_stamps();
    test_camera_results();
    test_camera_abort();
    test_camera_reset();
    test_scrub_decision();
    test_scrub_status();
    test_scrub_counters();
    test_scrub_causes();
    test_scrub_active();
    test_ir_words();
    test_ir_table();
    test_ir_stamp();
    test_random(1, 20000);
    test_random(7, 20000);
    test_random(11, 20000, 1'b1);

    $display("irq latency at most %0d cycles", irq_latency_max);
    if (errors != 0) begin
      $display("tb_ctrl: FAILED, %0d of %0d checks", errors, checks);
      $fatal(1, "tb_ctrl failed");
    end
    $display("tb_ctrl: PASSED, %0d checks", checks);
    $finish;
  end

endmodule
