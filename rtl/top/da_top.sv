// Darmstadt-ISP top level: RAW exposures in, YUV 4:2:0 frames out.
module da_top
  import da_pkg::*;
#(
    parameter int unsigned AXI_ID_W   = 4,
    parameter int unsigned AXI_ADDR_W = 40,
    parameter int unsigned AXI_DATA_W = 128,
    parameter int unsigned APB_ADDR_W = 17
) (
    input logic clk,
    input logic rst_n,

    // RAW INPUT STREAM
    input  logic [       31:0] s_axis_tdata,
    input  logic [TUSER_W-1:0] s_axis_tuser,
    input  logic               s_axis_tlast,
    input  logic               s_axis_tvalid,
    output logic               s_axis_tready,

    // OUTPUT WRITE MASTER
    output logic [    AXI_ID_W-1:0] m_out_awid,
    output logic [  AXI_ADDR_W-1:0] m_out_awaddr,
    output logic [             7:0] m_out_awlen,
    output logic [             2:0] m_out_awsize,
    output logic [             1:0] m_out_awburst,
    output logic                    m_out_awlock,
    output logic [             3:0] m_out_awcache,
    output logic [             2:0] m_out_awprot,
    output logic [             3:0] m_out_awqos,
    output logic                    m_out_awvalid,
    input  logic                    m_out_awready,
    output logic [  AXI_DATA_W-1:0] m_out_wdata,
    output logic [AXI_DATA_W/8-1:0] m_out_wstrb,
    output logic                    m_out_wlast,
    output logic                    m_out_wvalid,
    input  logic                    m_out_wready,
    input  logic [    AXI_ID_W-1:0] m_out_bid,
    input  logic [             1:0] m_out_bresp,
    input  logic                    m_out_bvalid,
    output logic                    m_out_bready,

    // REFERENCE MASTER
    output logic [    AXI_ID_W-1:0] m_ref_awid,
    output logic [  AXI_ADDR_W-1:0] m_ref_awaddr,
    output logic [             7:0] m_ref_awlen,
    output logic [             2:0] m_ref_awsize,
    output logic [             1:0] m_ref_awburst,
    output logic                    m_ref_awlock,
    output logic [             3:0] m_ref_awcache,
    output logic [             2:0] m_ref_awprot,
    output logic [             3:0] m_ref_awqos,
    output logic                    m_ref_awvalid,
    input  logic                    m_ref_awready,
    output logic [  AXI_DATA_W-1:0] m_ref_wdata,
    output logic [AXI_DATA_W/8-1:0] m_ref_wstrb,
    output logic                    m_ref_wlast,
    output logic                    m_ref_wvalid,
    input  logic                    m_ref_wready,
    input  logic [    AXI_ID_W-1:0] m_ref_bid,
    input  logic [             1:0] m_ref_bresp,
    input  logic                    m_ref_bvalid,
    output logic                    m_ref_bready,
    output logic [    AXI_ID_W-1:0] m_ref_arid,
    output logic [  AXI_ADDR_W-1:0] m_ref_araddr,
    output logic [             7:0] m_ref_arlen,
    output logic [             2:0] m_ref_arsize,
    output logic [             1:0] m_ref_arburst,
    output logic                    m_ref_arlock,
    output logic [             3:0] m_ref_arcache,
    output logic [             2:0] m_ref_arprot,
    output logic [             3:0] m_ref_arqos,
    output logic                    m_ref_arvalid,
    input  logic                    m_ref_arready,
    input  logic [    AXI_ID_W-1:0] m_ref_rid,
    input  logic [  AXI_DATA_W-1:0] m_ref_rdata,
    input  logic [             1:0] m_ref_rresp,
    input  logic                    m_ref_rlast,
    input  logic                    m_ref_rvalid,
    output logic                    m_ref_rready,

    // REGISTER PORT
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [          31:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic [          31:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    output logic irq
);

  localparam int unsigned UNITS = 11;

  logic rst_sync_n;

  // CONFIGURATION AND CONTROL
  cfg_t [1:0] regs_all_cfg;
  frame_cfg_t [1:0] regs_all_frame;
  align_cfg_t [1:0] regs_align_cfg;
  fe_cfg_t [1:0] regs_fe_cfg;
  merge_cfg_t [1:0] regs_merge_cfg;
  sdn_cfg_t [1:0] regs_sdn_cfg;
  ccm_cfg_t [1:0] regs_ccm_cfg;
  tone_cfg_t [1:0] regs_tone_cfg;
  out_cfg_t [1:0] regs_out_cfg;
  tnr_cfg_t [1:0] regs_tnr_cfg;
  ghost_lut_t [TABLE_BANKS-1:0] regs_merge_ghost;
  sdn_lut_t [TABLE_BANKS-1:0] regs_sdn_lut;
  tone_lut_t [TABLE_BANKS-1:0] regs_tone_lut;
  tone_lut_t [TABLE_BANKS-1:0] regs_tone_ir_lut;
  noise_lut_t [TABLE_BANKS-1:0] regs_tnr_noise;
  table_req_t regs_lsc_req;
  table_rsp_t lsc_regs_rsp;
  table_req_t regs_stats_req;
  result_rsp_t stats_regs_rsp;
  timeout_t regs_all_timeout;
  logic lsc_regs_init_done;
  logic [TABLE_BANKS-1:0] ctrl_lsc_bank_in_use;
  events_t all_regs_events;

  logic ctrl_all_abort;
  logic ctrl_align_enable;
  logic ctrl_align_hold_start;
  stamp_t [CAMERAS-1:0] ctrl_align_stamp;
  logic align_ctrl_frame_start;
  logic align_ctrl_frame_accept;
  logic align_ctrl_frame_camera;
  logic out_ctrl_sof_passed;
  logic out_ctrl_frame_done;
  plane_crc_t out_ctrl_crc;
  logic stats_ctrl_frame_done;
  logic ctrl_stats_frame_done;
  logic ctrl_ref_valid;
  stamp_t ctrl_ref_stamp;
  logic ctrl_ref_scrub;
  logic ctrl_ref_scrub_buffer;
  frame_cfg_t [CAMERAS-1:0] regs_ref_active_frame;
  tnr_cfg_t [CAMERAS-1:0] regs_ref_active_tnr;
  logic [CAMERAS-1:0] ref_regs_scrubbing;
  logic ref_ctrl_frame_done;
  fault_t align_ctrl_fault;
  fault_t fe_ctrl_fault;
  fault_t out_ctrl_fault;
  fault_t out_ctrl_timeout_fault;
  fault_t ref_ctrl_timeout_fault;
  logic [UNITS-1:0] all_ctrl_idle;
  buffer_events_t [BUFFER_SOURCES-1:0] all_regs_buffer;
  ecc_status_t fe_regs_buffer;
  ecc_status_t merge_regs_buffer;
  buffer_events_t tnr_regs_buffer;
  ecc_status_t sdn_regs_buffer;
  ecc_status_t dms_regs_buffer;
  ecc_status_t ccm_regs_buffer;
  ecc_status_t tone_regs_buffer;
  buffer_events_t out_regs_buffer;
  buffer_events_t stats_regs_buffer;

  // BEATS BETWEEN UNITS
  logic align_fe_valid;
  raw_beat_t align_fe_beat;
  logic fe_align_ready;
  logic fe_merge_valid;
  da_fe_pkg::fe_beat_t fe_merge_beat;
  logic merge_fe_ready;
  logic merge_tnr_valid;
  hdr_beat_t merge_tnr_beat;
  logic tnr_merge_ready;
  logic tnr_sdn_valid;
  hdr_beat_t tnr_sdn_beat;
  logic sdn_tnr_ready;
  logic ref_tnr_valid;
  ref_col_t ref_tnr_col;
  logic tnr_ref_col_ready;
  logic tnr_ref_valid;
  ref_beat_t tnr_ref_beat;
  logic ref_tnr_ready;
  logic sdn_dms_valid;
  hdr_beat_t sdn_dms_beat;
  logic dms_sdn_ready;
  logic dms_ccm_valid;
  rgbi_beat_t dms_ccm_beat;
  logic ccm_dms_ready;
  logic ccm_tone_valid;
  rgb_beat_t ccm_tone_beat;
  logic tone_ccm_ready;
  logic tone_stats_valid;
  rgb_beat_t tone_stats_beat;
  logic stats_tone_ready;
  logic stats_tone_gain_valid;
  zone_t stats_tone_gain_zone;
  gain_t stats_tone_gain;
  logic stats_tone_built;
  logic stats_tone_camera;
  logic tone_out_valid;
  disp_beat_t tone_out_beat;
  logic out_tone_ready;

  // RESET
  da_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // SETTINGS PER UNIT
  for (genvar ctx = 0; ctx < 2; ctx++) begin : g_ctx
    assign regs_all_frame[ctx] = regs_all_cfg[ctx].frame;
    assign regs_align_cfg[ctx] = regs_all_cfg[ctx].align;
    assign regs_fe_cfg[ctx] = regs_all_cfg[ctx].fe;
    assign regs_merge_cfg[ctx] = regs_all_cfg[ctx].merge;
    assign regs_sdn_cfg[ctx] = regs_all_cfg[ctx].sdn;
    assign regs_ccm_cfg[ctx] = regs_all_cfg[ctx].ccm;
    assign regs_tone_cfg[ctx] = regs_all_cfg[ctx].tone;
    assign regs_out_cfg[ctx] = regs_all_cfg[ctx].out;
    assign regs_tnr_cfg[ctx] = regs_all_cfg[ctx].tnr;
  end

  // PROTECTED BUFFER REPORTS
  assign all_regs_buffer[BUF_FE] = buffer_from_ecc(fe_regs_buffer);
  assign all_regs_buffer[BUF_MERGE] = buffer_from_ecc(merge_regs_buffer);
  assign all_regs_buffer[BUF_TNR] = tnr_regs_buffer;
  assign all_regs_buffer[BUF_SDN] = buffer_from_ecc(sdn_regs_buffer);
  assign all_regs_buffer[BUF_DMS] = buffer_from_ecc(dms_regs_buffer);
  assign all_regs_buffer[BUF_CCM] = buffer_from_ecc(ccm_regs_buffer);
  assign all_regs_buffer[BUF_TONE] = buffer_from_ecc(tone_regs_buffer);
  assign all_regs_buffer[BUF_OUT] = out_regs_buffer;
  assign all_regs_buffer[BUF_STATS] = stats_regs_buffer;

  // REGISTERS
  da_regs u_regs (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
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

  // EXPOSURE ALIGNER
  da_align u_align (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .s_axis_tdata            (s_axis_tdata),
      .s_axis_tuser            (s_axis_tuser),
      .s_axis_tlast            (s_axis_tlast),
      .s_axis_tvalid           (s_axis_tvalid),
      .s_axis_tready           (s_axis_tready),
      .regs_all_frame          (regs_all_frame),
      .regs_align_cfg          (regs_align_cfg),
      .ctrl_align_stamp        (ctrl_align_stamp),
      .ctrl_align_enable       (ctrl_align_enable),
      .ctrl_align_hold_start   (ctrl_align_hold_start),
      .ctrl_all_abort          (ctrl_all_abort),
      .align_ctrl_frame_start  (align_ctrl_frame_start),
      .align_ctrl_frame_accept (align_ctrl_frame_accept),
      .align_ctrl_frame_camera (align_ctrl_frame_camera),
      .align_ctrl_fault        (align_ctrl_fault),
      .align_ctrl_idle         (all_ctrl_idle[0]),
      .align_fe_valid          (align_fe_valid),
      .align_fe_beat           (align_fe_beat),
      .fe_align_ready          (fe_align_ready),
      .align_regs_corrected    (all_regs_events.align_corrected),
      .align_regs_uncorrectable(all_regs_events.align_uncorrectable)
  );

  // RAW FRONT END
  da_fe u_fe (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .ctrl_all_abort          (ctrl_all_abort),
      .fe_ctrl_idle            (all_ctrl_idle[1]),
      .regs_all_frame          (regs_all_frame),
      .regs_fe_cfg             (regs_fe_cfg),
      .regs_lsc_req            (regs_lsc_req),
      .lsc_regs_rsp            (lsc_regs_rsp),
      .lsc_regs_init_done      (lsc_regs_init_done),
      .ctrl_lsc_bank_in_use    (ctrl_lsc_bank_in_use),
      .align_fe_valid          (align_fe_valid),
      .align_fe_beat           (align_fe_beat),
      .fe_align_ready          (fe_align_ready),
      .fe_merge_valid          (fe_merge_valid),
      .fe_merge_beat           (fe_merge_beat),
      .merge_fe_ready          (merge_fe_ready),
      .fe_regs_corrected       (all_regs_events.fe_corrected),
      .fe_regs_uncorrectable   (all_regs_events.fe_uncorrectable),
      .fe_regs_dpc_replaced    (all_regs_events.dpc_replaced),
      .lsc_regs_table_corrected(all_regs_events.table_corrected),
      .fe_ctrl_fault           (fe_ctrl_fault),
      .fe_regs_buffer          (fe_regs_buffer)
  );

  // HDR MERGE
  da_merge u_merge (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .ctrl_all_abort   (ctrl_all_abort),
      .merge_ctrl_idle  (all_ctrl_idle[2]),
      .regs_all_frame   (regs_all_frame),
      .regs_merge_cfg   (regs_merge_cfg),
      .regs_merge_ghost (regs_merge_ghost),
      .fe_merge_valid   (fe_merge_valid),
      .fe_merge_beat    (fe_merge_beat),
      .merge_fe_ready   (merge_fe_ready),
      .merge_tnr_valid  (merge_tnr_valid),
      .merge_tnr_beat   (merge_tnr_beat),
      .tnr_merge_ready  (tnr_merge_ready),
      .merge_regs_ghost (all_regs_events.ghost),
      .merge_regs_buffer(merge_regs_buffer)
  );

  // TEMPORAL DENOISE
  da_tnr u_tnr (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .ctrl_all_abort   (ctrl_all_abort),
      .tnr_ctrl_idle    (all_ctrl_idle[8]),
      .regs_all_frame   (regs_all_frame),
      .regs_tnr_cfg     (regs_tnr_cfg),
      .regs_tnr_noise   (regs_tnr_noise),
      .merge_tnr_valid  (merge_tnr_valid),
      .merge_tnr_beat   (merge_tnr_beat),
      .tnr_merge_ready  (tnr_merge_ready),
      .tnr_sdn_valid    (tnr_sdn_valid),
      .tnr_sdn_beat     (tnr_sdn_beat),
      .sdn_tnr_ready    (sdn_tnr_ready),
      .ref_tnr_valid    (ref_tnr_valid),
      .ref_tnr_col      (ref_tnr_col),
      .tnr_ref_col_ready(tnr_ref_col_ready),
      .tnr_ref_valid    (tnr_ref_valid),
      .tnr_ref_beat     (tnr_ref_beat),
      .ref_tnr_ready    (ref_tnr_ready),
      .tnr_regs_store   (all_regs_events.tnr_store),
      .tnr_regs_ref     (all_regs_events.tnr_ref),
      .tnr_regs_buffer  (tnr_regs_buffer)
  );

  // REFERENCE DMA
  da_ref_dma u_ref_dma (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .ctrl_all_abort       (ctrl_all_abort),
      .ref_ctrl_idle        (all_ctrl_idle[9]),
      .regs_all_frame       (regs_all_frame),
      .regs_tnr_cfg         (regs_tnr_cfg),
      .ctrl_ref_valid       (ctrl_ref_valid),
      .ctrl_ref_stamp       (ctrl_ref_stamp),
      .ctrl_ref_scrub       (ctrl_ref_scrub),
      .ctrl_ref_scrub_buffer(ctrl_ref_scrub_buffer),
      .regs_ref_active_frame(regs_ref_active_frame),
      .regs_ref_active_tnr  (regs_ref_active_tnr),
      .ref_regs_scrubbing   (ref_regs_scrubbing),
      .ref_tnr_valid        (ref_tnr_valid),
      .ref_tnr_col          (ref_tnr_col),
      .tnr_ref_col_ready    (tnr_ref_col_ready),
      .tnr_ref_valid        (tnr_ref_valid),
      .tnr_ref_beat         (tnr_ref_beat),
      .ref_tnr_ready        (ref_tnr_ready),
      .m_ref_awid           (m_ref_awid),
      .m_ref_awaddr         (m_ref_awaddr),
      .m_ref_awlen          (m_ref_awlen),
      .m_ref_awsize         (m_ref_awsize),
      .m_ref_awburst        (m_ref_awburst),
      .m_ref_awlock         (m_ref_awlock),
      .m_ref_awcache        (m_ref_awcache),
      .m_ref_awprot         (m_ref_awprot),
      .m_ref_awqos          (m_ref_awqos),
      .m_ref_awvalid        (m_ref_awvalid),
      .m_ref_awready        (m_ref_awready),
      .m_ref_wdata          (m_ref_wdata),
      .m_ref_wstrb          (m_ref_wstrb),
      .m_ref_wlast          (m_ref_wlast),
      .m_ref_wvalid         (m_ref_wvalid),
      .m_ref_wready         (m_ref_wready),
      .m_ref_bid            (m_ref_bid),
      .m_ref_bresp          (m_ref_bresp),
      .m_ref_bvalid         (m_ref_bvalid),
      .m_ref_bready         (m_ref_bready),
      .m_ref_arid           (m_ref_arid),
      .m_ref_araddr         (m_ref_araddr),
      .m_ref_arlen          (m_ref_arlen),
      .m_ref_arsize         (m_ref_arsize),
      .m_ref_arburst        (m_ref_arburst),
      .m_ref_arlock         (m_ref_arlock),
      .m_ref_arcache        (m_ref_arcache),
      .m_ref_arprot         (m_ref_arprot),
      .m_ref_arqos          (m_ref_arqos),
      .m_ref_arvalid        (m_ref_arvalid),
      .m_ref_arready        (m_ref_arready),
      .m_ref_rid            (m_ref_rid),
      .m_ref_rdata          (m_ref_rdata),
      .m_ref_rresp          (m_ref_rresp),
      .m_ref_rlast          (m_ref_rlast),
      .m_ref_rvalid         (m_ref_rvalid),
      .m_ref_rready         (m_ref_rready),
      .ref_ctrl_frame_done  (ref_ctrl_frame_done),
      .ref_regs_events      (all_regs_events.ref_dma)
  );

  // SPATIAL DENOISE
  da_sdn u_sdn (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .ctrl_all_abort (ctrl_all_abort),
      .sdn_ctrl_idle  (all_ctrl_idle[3]),
      .regs_all_frame (regs_all_frame),
      .regs_sdn_cfg   (regs_sdn_cfg),
      .regs_sdn_lut   (regs_sdn_lut),
      .tnr_sdn_valid  (tnr_sdn_valid),
      .tnr_sdn_beat   (tnr_sdn_beat),
      .sdn_tnr_ready  (sdn_tnr_ready),
      .sdn_dms_valid  (sdn_dms_valid),
      .sdn_dms_beat   (sdn_dms_beat),
      .dms_sdn_ready  (dms_sdn_ready),
      .sdn_regs_store (all_regs_events.sdn_store),
      .sdn_regs_buffer(sdn_regs_buffer)
  );

  // DEMOSAIC
  da_demosaic u_demosaic (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .ctrl_all_abort (ctrl_all_abort),
      .dms_ctrl_idle  (all_ctrl_idle[4]),
      .regs_all_frame (regs_all_frame),
      .sdn_dms_valid  (sdn_dms_valid),
      .sdn_dms_beat   (sdn_dms_beat),
      .dms_sdn_ready  (dms_sdn_ready),
      .dms_ccm_valid  (dms_ccm_valid),
      .dms_ccm_beat   (dms_ccm_beat),
      .ccm_dms_ready  (ccm_dms_ready),
      .dms_regs_store (all_regs_events.dms_store),
      .dms_regs_buffer(dms_regs_buffer)
  );

  // COLOUR MATRIX
  da_ccm u_ccm (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .ctrl_all_abort (ctrl_all_abort),
      .ccm_ctrl_idle  (all_ctrl_idle[5]),
      .regs_ccm_cfg   (regs_ccm_cfg),
      .dms_ccm_valid  (dms_ccm_valid),
      .dms_ccm_beat   (dms_ccm_beat),
      .ccm_dms_ready  (ccm_dms_ready),
      .ccm_tone_valid (ccm_tone_valid),
      .ccm_tone_beat  (ccm_tone_beat),
      .tone_ccm_ready (tone_ccm_ready),
      .ccm_regs_buffer(ccm_regs_buffer)
  );

  // TONE MAPPING
  da_tone u_tone (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .ctrl_all_abort       (ctrl_all_abort),
      .tone_ctrl_idle       (all_ctrl_idle[6]),
      .regs_all_frame       (regs_all_frame),
      .regs_tone_cfg        (regs_tone_cfg),
      .regs_tone_lut        (regs_tone_lut),
      .regs_tone_ir_lut     (regs_tone_ir_lut),
      .ccm_tone_valid       (ccm_tone_valid),
      .ccm_tone_beat        (ccm_tone_beat),
      .tone_ccm_ready       (tone_ccm_ready),
      .tone_stats_valid     (tone_stats_valid),
      .tone_stats_beat      (tone_stats_beat),
      .stats_tone_ready     (stats_tone_ready),
      .stats_tone_gain_valid(stats_tone_gain_valid),
      .stats_tone_gain_zone (stats_tone_gain_zone),
      .stats_tone_gain      (stats_tone_gain),
      .stats_tone_built     (stats_tone_built),
      .stats_tone_camera    (stats_tone_camera),
      .tone_out_valid       (tone_out_valid),
      .tone_out_beat        (tone_out_beat),
      .out_tone_ready       (out_tone_ready),
      .tone_regs_buffer     (tone_regs_buffer)
  );

  // STATISTICS
  da_stats u_stats (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .ctrl_all_abort       (ctrl_all_abort),
      .stats_ctrl_idle      (all_ctrl_idle[10]),
      .regs_all_frame       (regs_all_frame),
      .regs_tone_cfg        (regs_tone_cfg),
      .tone_stats_valid     (tone_stats_valid),
      .tone_stats_beat      (tone_stats_beat),
      .stats_tone_ready     (stats_tone_ready),
      .stats_tone_gain_valid(stats_tone_gain_valid),
      .stats_tone_gain_zone (stats_tone_gain_zone),
      .stats_tone_gain      (stats_tone_gain),
      .stats_tone_built     (stats_tone_built),
      .stats_tone_camera    (stats_tone_camera),
      .stats_ctrl_frame_done(stats_ctrl_frame_done),
      .ctrl_stats_frame_done(ctrl_stats_frame_done),
      .regs_stats_req       (regs_stats_req),
      .stats_regs_rsp       (stats_regs_rsp),
      .stats_regs_buffer    (stats_regs_buffer)
  );

  // OUTPUT WRITER
  da_out u_out (
      .clk                          (clk),
      .rst_n                        (rst_sync_n),
      .ctrl_all_abort               (ctrl_all_abort),
      .out_ctrl_idle                (all_ctrl_idle[7]),
      .regs_all_frame               (regs_all_frame),
      .regs_out_cfg                 (regs_out_cfg),
      .tone_out_valid               (tone_out_valid),
      .tone_out_beat                (tone_out_beat),
      .out_tone_ready               (out_tone_ready),
      .m_out_awid                   (m_out_awid),
      .m_out_awaddr                 (m_out_awaddr),
      .m_out_awlen                  (m_out_awlen),
      .m_out_awsize                 (m_out_awsize),
      .m_out_awburst                (m_out_awburst),
      .m_out_awlock                 (m_out_awlock),
      .m_out_awcache                (m_out_awcache),
      .m_out_awprot                 (m_out_awprot),
      .m_out_awqos                  (m_out_awqos),
      .m_out_awvalid                (m_out_awvalid),
      .m_out_awready                (m_out_awready),
      .m_out_wdata                  (m_out_wdata),
      .m_out_wstrb                  (m_out_wstrb),
      .m_out_wlast                  (m_out_wlast),
      .m_out_wvalid                 (m_out_wvalid),
      .m_out_wready                 (m_out_wready),
      .m_out_bid                    (m_out_bid),
      .m_out_bresp                  (m_out_bresp),
      .m_out_bvalid                 (m_out_bvalid),
      .m_out_bready                 (m_out_bready),
      .out_ctrl_sof_passed          (out_ctrl_sof_passed),
      .out_ctrl_frame_done          (out_ctrl_frame_done),
      .out_ctrl_crc                 (out_ctrl_crc),
      .out_ctrl_fault               (out_ctrl_fault),
      .out_regs_chroma_corrected    (all_regs_events.chroma_corrected),
      .out_regs_chroma_uncorrectable(all_regs_events.chroma_uncorrectable),
      .out_regs_buffer              (out_regs_buffer)
  );

  // BUS WATCHERS
  da_axi_timeout #(
      .MASTER  (MASTER_OUT),
      .HAS_READ(1'b0)
  ) u_out_timeout (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .regs_timeout (regs_all_timeout),
      .axi_awvalid  (m_out_awvalid),
      .axi_awready  (m_out_awready),
      .axi_wvalid   (m_out_wvalid),
      .axi_wready   (m_out_wready),
      .axi_wlast    (m_out_wlast),
      .axi_bvalid   (m_out_bvalid),
      .axi_bready   (m_out_bready),
      .axi_arvalid  (1'b0),
      .axi_arready  (1'b0),
      .axi_rvalid   (1'b0),
      .axi_rready   (1'b0),
      .axi_rlast    (1'b0),
      .timeout_fault(out_ctrl_timeout_fault)
  );

  da_axi_timeout #(
      .MASTER  (MASTER_REF),
      .HAS_READ(1'b1)
  ) u_ref_timeout (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .regs_timeout (regs_all_timeout),
      .axi_awvalid  (m_ref_awvalid),
      .axi_awready  (m_ref_awready),
      .axi_wvalid   (m_ref_wvalid),
      .axi_wready   (m_ref_wready),
      .axi_wlast    (m_ref_wlast),
      .axi_bvalid   (m_ref_bvalid),
      .axi_bready   (m_ref_bready),
      .axi_arvalid  (m_ref_arvalid),
      .axi_arready  (m_ref_arready),
      .axi_rvalid   (m_ref_rvalid),
      .axi_rready   (m_ref_rready),
      .axi_rlast    (m_ref_rlast),
      .timeout_fault(ref_ctrl_timeout_fault)
  );

endmodule
