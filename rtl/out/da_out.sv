// Output writer: RGB to YUV 4:2:0, the IR plane and the AXI4 write master.
module da_out
  import da_pkg::*;
  import da_out_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic ctrl_all_abort,
    output logic out_ctrl_idle,

    // SETTINGS
    input frame_cfg_t [1:0] regs_all_frame,
    input out_cfg_t   [1:0] regs_out_cfg,

    // BEATS
    input  logic       tone_out_valid,
    input  disp_beat_t tone_out_beat,
    output logic       out_tone_ready,

    // WRITE MASTER
    output logic [       3:0] m_out_awid,
    output logic [ADDR_W-1:0] m_out_awaddr,
    output logic [       7:0] m_out_awlen,
    output logic [       2:0] m_out_awsize,
    output logic [       1:0] m_out_awburst,
    output logic              m_out_awlock,
    output logic [       3:0] m_out_awcache,
    output logic [       2:0] m_out_awprot,
    output logic [       3:0] m_out_awqos,
    output logic              m_out_awvalid,
    input  logic              m_out_awready,
    output logic [DATA_W-1:0] m_out_wdata,
    output logic [STRB_W-1:0] m_out_wstrb,
    output logic              m_out_wlast,
    output logic              m_out_wvalid,
    input  logic              m_out_wready,
    input  logic [       3:0] m_out_bid,
    input  logic [       1:0] m_out_bresp,
    input  logic              m_out_bvalid,
    output logic              m_out_bready,

    // CONTROL AND EVENTS
    output logic           out_ctrl_sof_passed,
    output logic           out_ctrl_frame_done,
    output plane_crc_t     out_ctrl_crc,
    output fault_t         out_ctrl_fault,
    output event_count_t   out_regs_chroma_corrected,
    output event_count_t   out_regs_chroma_uncorrectable,
    output buffer_events_t out_regs_buffer
);

  localparam int unsigned WORD_DEPTH = 32;
  localparam int unsigned CREDITS = WORD_DEPTH * ITEMS_PER_WORD;
  localparam int unsigned IR_CREDITS = WORD_DEPTH * SAMPLES_PER_WORD;
  localparam int unsigned CREDIT_W = $clog2(IR_CREDITS + 1);

  typedef logic [CREDIT_W-1:0] credit_t;

  typedef struct packed {
    mark_t mark;
    logic  ctx;
    logic  odd;
  } side_t;

  /* verilator lint_off UNUSEDSIGNAL */
  frame_cfg_t  [       1:0]       frame_unused;  // rows and frames end at the beat marks
  /* verilator lint_on UNUSEDSIGNAL */

  logic                           skid_valid;
  disp_beat_t                     skid_beat;
  logic                           accept;
  logic                           beat_ctx;
  logic                           beat_odd;
  logic                           frame_ctx;
  logic                           row_odd;
  logic                           beat_ir_plane;
  logic                           beat_ir;
  logic                           frame_ir_plane;
  credit_t                        y_used;
  credit_t                        uv_used;
  credit_t                        ir_used;

  logic                           valid_s1;
  rgb_disp_t   [ LANES-1:0]       px_s1;
  coef_t                          coef_s1;
  side_t                          side_s1;
  logic                           ir_plane_s1;
  logic                           ir_valid_s1;
  yuv_t                           ir_sample_s1;
  logic                           ir_first;
  mark_t                          ir_mark;
  logic                           ir_row_end;

  logic                           csc_valid;
  yuv_t        [ LANES-1:0][ 2:0] csc_yuv;
  side_t                          csc_side;
  item_t                          y_item;
  yuv_t        [ LANES-1:0]       csc_u;
  yuv_t        [ LANES-1:0]       csc_v;

  logic                           uv_valid;
  item_t                          uv_item;
  mark_t                          uv_mark;
  logic                           uv_ctx;

  addr_t       [       1:0]       y_base;
  addr_t       [       1:0]       uv_base;
  addr_t       [       1:0]       ir_base;
  logic        [       1:0][15:0] y_stride;
  logic        [       1:0][15:0] uv_stride;
  logic        [       1:0][15:0] ir_stride;

  logic        [PLANES-1:0]       burst_valid;
  burst_t      [PLANES-1:0]       burst;
  logic        [PLANES-1:0]       burst_ready;
  logic        [PLANES-1:0]       word_valid;
  word_t       [PLANES-1:0]       word;
  ecc_status_t [PLANES-1:0][ 1:0] word_status;
  logic        [PLANES-1:0]       word_ready;
  logic                           axi_idle;

  /* verilator lint_off UNUSEDSIGNAL */
  logic        [PLANES-1:0]       crc_valid;  // read by the checker
  /* verilator lint_on UNUSEDSIGNAL */
  crc_t        [PLANES-1:0]       crc;

  assign frame_unused = regs_all_frame;

  // INPUT SKID
  da_skid #(
      .WIDTH($bits(disp_beat_t))
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctrl_all_abort),
      .in_valid (tone_out_valid),
      .in_ready (out_tone_ready),
      .in_data  (tone_out_beat),
      .out_valid(skid_valid),
      .out_ready(accept),
      .out_data (skid_beat)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_ctrl_sof_passed <= 1'b0;
    end else begin
      out_ctrl_sof_passed <= tone_out_valid && out_tone_ready && tone_out_beat.mark.sof &&
                             !ctrl_all_abort;
    end
  end

  // CREDITS
  // Every beat holds one item of room in the Y writer, every odd-row beat one
  // in the UV writer and every beat with an IR sample of an IR-plane frame one
  // in the IR writer, until the word it lands in leaves on W.
  assign beat_ctx = skid_beat.mark.sof ? skid_beat.stamp.ctx : frame_ctx;
  assign beat_odd = skid_beat.mark.sof ? 1'b0 : row_odd;
  assign beat_ir_plane = skid_beat.mark.sof ? skid_beat.stamp.ir_plane : frame_ir_plane;
  assign beat_ir = beat_ir_plane && skid_beat.ir.valid;
  assign accept        = skid_valid && !ctrl_all_abort && (y_used != credit_t'(CREDITS)) &&
                         (uv_used != credit_t'(CREDITS)) && (ir_used != credit_t'(IR_CREDITS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_ctx      <= 1'b0;
      row_odd        <= 1'b0;
      frame_ir_plane <= 1'b0;
    end else if (accept) begin
      frame_ctx      <= beat_ctx;
      row_odd        <= skid_beat.mark.eol ? !beat_odd : beat_odd;
      frame_ir_plane <= beat_ir_plane;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      y_used  <= '0;
      uv_used <= '0;
      ir_used <= '0;
    end else if (ctrl_all_abort) begin
      y_used  <= '0;
      uv_used <= '0;
      ir_used <= '0;
    end else begin
      y_used <= y_used + credit_t'(accept) - (word_ready[PLANE_Y] ? credit_t'(ITEMS_PER_WORD) : '0);
      uv_used <= uv_used + credit_t'(accept && beat_odd) -
                 (word_ready[PLANE_UV] ? credit_t'(ITEMS_PER_WORD) : '0);
      ir_used <= ir_used + credit_t'(accept && beat_ir) -
                 (word_ready[PLANE_IR] ? credit_t'(SAMPLES_PER_WORD) : '0);
    end
  end

  // INPUT STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= accept;
    end
  end

  // The coefficients of the beat's context are selected here, a stage ahead of
  // the multiply, to keep the context mux off the multiplier inputs.
  always_ff @(posedge clk) begin
    if (accept) begin
      px_s1        <= skid_beat.px;
      coef_s1      <= regs_out_cfg[beat_ctx].coef;
      side_s1      <= '{mark: skid_beat.mark, ctx: beat_ctx, odd: beat_odd};
      ir_plane_s1  <= beat_ir_plane;
      ir_valid_s1  <= beat_ir;
      ir_sample_s1 <= skid_beat.ir.value;
    end
  end

  // COLOUR CONVERSION
  da_out_csc #(
      .SIDE_W($bits(side_t))
  ) u_csc (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (ctrl_all_abort),
      .in_valid    (valid_s1),
      .in_px       (px_s1),
      .in_coef     (coef_s1),
      .in_ctx      (side_s1.ctx),
      .in_side     (side_s1),
      .regs_out_cfg(regs_out_cfg),
      .out_valid   (csc_valid),
      .out_yuv     (csc_yuv),
      .out_side    (csc_side)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign y_item[lane] = csc_yuv[lane][0];
    assign csc_u[lane]  = csc_yuv[lane][1];
    assign csc_v[lane]  = csc_yuv[lane][2];
  end

  // CHROMA
  da_out_chroma u_chroma (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .clear                        (ctrl_all_abort),
      .in_valid                     (csc_valid),
      .in_u                         (csc_u),
      .in_v                         (csc_v),
      .in_mark                      (csc_side.mark),
      .in_ctx                       (csc_side.ctx),
      .in_odd                       (csc_side.odd),
      .out_valid                    (uv_valid),
      .out_item                     (uv_item),
      .out_mark                     (uv_mark),
      .out_ctx                      (uv_ctx),
      .out_regs_chroma_corrected    (out_regs_chroma_corrected),
      .out_regs_chroma_uncorrectable(out_regs_chroma_uncorrectable)
  );

  // WRITERS
  for (genvar ctx = 0; ctx < 2; ctx++) begin : g_ctx
    assign y_base[ctx]    = regs_out_cfg[ctx].y_base;
    assign uv_base[ctx]   = regs_out_cfg[ctx].uv_base;
    assign ir_base[ctx]   = regs_out_cfg[ctx].ir_base;
    assign y_stride[ctx]  = regs_out_cfg[ctx].y_stride;
    assign uv_stride[ctx] = regs_out_cfg[ctx].uv_stride;
    assign ir_stride[ctx] = regs_out_cfg[ctx].ir_stride;
  end

  da_out_writer #(
      .LINE_FIRST(0),
      .LINE_STEP (1),
      .WORD_DEPTH(WORD_DEPTH)
  ) u_y_writer (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (ctrl_all_abort),
      .in_valid       (csc_valid),
      .in_item        (y_item),
      .in_mark        (csc_side.mark),
      .in_ctx         (csc_side.ctx),
      .in_row_end     (1'b0),
      .in_hold_row_end(1'b0),
      .cfg_base       (y_base),
      .cfg_stride     (y_stride),
      .burst_valid    (burst_valid[PLANE_Y]),
      .burst          (burst[PLANE_Y]),
      .burst_ready    (burst_ready[PLANE_Y]),
      .word_valid     (word_valid[PLANE_Y]),
      .word           (word[PLANE_Y]),
      .word_status    (word_status[PLANE_Y]),
      .word_ready     (word_ready[PLANE_Y])
  );

  da_out_writer #(
      .LINE_FIRST(1),
      .LINE_STEP (2),
      .WORD_DEPTH(WORD_DEPTH)
  ) u_uv_writer (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (ctrl_all_abort),
      .in_valid       (uv_valid),
      .in_item        (uv_item),
      .in_mark        (uv_mark),
      .in_ctx         (uv_ctx),
      .in_row_end     (1'b0),
      .in_hold_row_end(1'b0),
      .cfg_base       (uv_base),
      .cfg_stride     (uv_stride),
      .burst_valid    (burst_valid[PLANE_UV]),
      .burst          (burst[PLANE_UV]),
      .burst_ready    (burst_ready[PLANE_UV]),
      .word_valid     (word_valid[PLANE_UV]),
      .word           (word[PLANE_UV]),
      .word_status    (word_status[PLANE_UV]),
      .word_ready     (word_ready[PLANE_UV])
  );

  // IR WRITER
  // The IR sample leaves the input stage straight for its writer. The first
  // IR sample of a frame is marked as its start, because the frame may begin
  // with a row without IR sites. The frame height is even, so an odd IR row
  // carries the frame end itself, but after an even IR row the writer holds
  // the last burst until the next row end tells whether the frame ended.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ir_first <= 1'b0;
    end else if (ctrl_all_abort) begin
      ir_first <= 1'b0;
    end else if (valid_s1) begin
      ir_first <= (ir_first || side_s1.mark.sof) && !ir_valid_s1;
    end
  end

  assign ir_mark = '{
          sof: ir_first || side_s1.mark.sof,
          eol: side_s1.mark.eol,
          eof: side_s1.mark.eof
      };
  assign ir_row_end = valid_s1 && !ir_valid_s1 && side_s1.mark.eol;

  da_out_writer #(
      .LINE_FIRST  (1),
      .LINE_STEP   (2),
      .ITEM_SAMPLES(1),
      .WORD_DEPTH  (WORD_DEPTH)
  ) u_ir_writer (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (ctrl_all_abort),
      .in_valid       (valid_s1 && ir_valid_s1),
      .in_item        (ir_sample_s1),
      .in_mark        (ir_mark),
      .in_ctx         (side_s1.ctx),
      .in_row_end     (ir_row_end),
      .in_hold_row_end(!side_s1.odd),
      .cfg_base       (ir_base),
      .cfg_stride     (ir_stride),
      .burst_valid    (burst_valid[PLANE_IR]),
      .burst          (burst[PLANE_IR]),
      .burst_ready    (burst_ready[PLANE_IR]),
      .word_valid     (word_valid[PLANE_IR]),
      .word           (word[PLANE_IR]),
      .word_status    (word_status[PLANE_IR]),
      .word_ready     (word_ready[PLANE_IR])
  );

  // PLANE SIGNATURES
  da_out_crc u_y_crc (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (ctrl_all_abort),
      .in_valid     (csc_valid),
      .in_item_valid(1'b1),
      .in_item      (y_item),
      .in_sof       (csc_side.mark.sof),
      .in_eof       (csc_side.mark.eof),
      .crc_valid    (crc_valid[PLANE_Y]),
      .crc          (crc[PLANE_Y]),
      .crc_pop      (out_ctrl_frame_done)
  );

  da_out_crc u_uv_crc (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (ctrl_all_abort),
      .in_valid     (uv_valid),
      .in_item_valid(1'b1),
      .in_item      (uv_item),
      .in_sof       (uv_mark.sof),
      .in_eof       (uv_mark.eof),
      .crc_valid    (crc_valid[PLANE_UV]),
      .crc          (crc[PLANE_UV]),
      .crc_pop      (out_ctrl_frame_done)
  );

  // A frame without an IR plane takes no sample and queues the CRC of no bytes.
  da_out_crc #(
      .ITEM_SAMPLES(1)
  ) u_ir_crc (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (ctrl_all_abort),
      .in_valid     (valid_s1),
      .in_item_valid(ir_valid_s1),
      .in_item      (ir_sample_s1),
      .in_sof       (side_s1.mark.sof),
      .in_eof       (side_s1.mark.eof),
      .crc_valid    (crc_valid[PLANE_IR]),
      .crc          (crc[PLANE_IR]),
      .crc_pop      (out_ctrl_frame_done)
  );

  assign out_ctrl_crc = '{y: crc[PLANE_Y], uv: crc[PLANE_UV], ir: crc[PLANE_IR]};

  // WRITE MASTER
  da_out_axi u_axi (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctrl_all_abort     (ctrl_all_abort),
      .burst_valid        (burst_valid),
      .burst              (burst),
      .burst_ready        (burst_ready),
      .word_valid         (word_valid),
      .word               (word),
      .word_status        (word_status),
      .word_ready         (word_ready),
      .frame_end_valid    (valid_s1 && side_s1.mark.eof),
      .frame_end_ir       (ir_plane_s1),
      .m_out_awid         (m_out_awid),
      .m_out_awaddr       (m_out_awaddr),
      .m_out_awlen        (m_out_awlen),
      .m_out_awsize       (m_out_awsize),
      .m_out_awburst      (m_out_awburst),
      .m_out_awlock       (m_out_awlock),
      .m_out_awcache      (m_out_awcache),
      .m_out_awprot       (m_out_awprot),
      .m_out_awqos        (m_out_awqos),
      .m_out_awvalid      (m_out_awvalid),
      .m_out_awready      (m_out_awready),
      .m_out_wdata        (m_out_wdata),
      .m_out_wstrb        (m_out_wstrb),
      .m_out_wlast        (m_out_wlast),
      .m_out_wvalid       (m_out_wvalid),
      .m_out_wready       (m_out_wready),
      .m_out_bid          (m_out_bid),
      .m_out_bresp        (m_out_bresp),
      .m_out_bvalid       (m_out_bvalid),
      .m_out_bready       (m_out_bready),
      .out_ctrl_frame_done(out_ctrl_frame_done),
      .out_ctrl_fault     (out_ctrl_fault),
      .out_regs_buffer    (out_regs_buffer),
      .axi_idle           (axi_idle)
  );

  assign out_ctrl_idle = !skid_valid && (y_used == '0) && (uv_used == '0) && (ir_used == '0) &&
                         axi_idle;

endmodule
