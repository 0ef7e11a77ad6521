// Reference DMA: tile cache reads, reference writes and the rest scrub on m_ref.
module da_ref_dma
  import da_pkg::*;
  import da_ref_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic ctrl_all_abort,
    output logic ref_ctrl_idle,

    // SETTINGS PER CONTEXT
    input frame_cfg_t [1:0] regs_all_frame,
    input tnr_cfg_t   [1:0] regs_tnr_cfg,

    // FRAME STARTS
    input logic   ctrl_ref_valid,
    input stamp_t ctrl_ref_stamp,

    // REST SCRUB
    input  logic                     ctrl_ref_scrub,
    input  logic                     ctrl_ref_scrub_buffer,
    input  frame_cfg_t [CAMERAS-1:0] regs_ref_active_frame,
    input  tnr_cfg_t   [CAMERAS-1:0] regs_ref_active_tnr,
    output logic       [CAMERAS-1:0] ref_regs_scrubbing,

    // TEMPORAL DENOISER
    output logic      ref_tnr_valid,
    output ref_col_t  ref_tnr_col,
    input  logic      tnr_ref_col_ready,
    input  logic      tnr_ref_valid,
    input  ref_beat_t tnr_ref_beat,
    output logic      ref_tnr_ready,

    // WRITE ADDRESS
    output logic  [3:0] m_ref_awid,
    output addr_t       m_ref_awaddr,
    output logic  [7:0] m_ref_awlen,
    output logic  [2:0] m_ref_awsize,
    output logic  [1:0] m_ref_awburst,
    output logic        m_ref_awlock,
    output logic  [3:0] m_ref_awcache,
    output logic  [2:0] m_ref_awprot,
    output logic  [3:0] m_ref_awqos,
    output logic        m_ref_awvalid,
    input  logic        m_ref_awready,

    // WRITE DATA
    output data_t              m_ref_wdata,
    output logic  [STRB_W-1:0] m_ref_wstrb,
    output logic               m_ref_wlast,
    output logic               m_ref_wvalid,
    input  logic               m_ref_wready,

    // WRITE RESPONSE
    input  logic [3:0] m_ref_bid,
    input  logic [1:0] m_ref_bresp,
    input  logic       m_ref_bvalid,
    output logic       m_ref_bready,

    // READ ADDRESS
    output logic  [3:0] m_ref_arid,
    output addr_t       m_ref_araddr,
    output logic  [7:0] m_ref_arlen,
    output logic  [2:0] m_ref_arsize,
    output logic  [1:0] m_ref_arburst,
    output logic        m_ref_arlock,
    output logic  [3:0] m_ref_arcache,
    output logic  [2:0] m_ref_arprot,
    output logic  [3:0] m_ref_arqos,
    output logic        m_ref_arvalid,
    input  logic        m_ref_arready,

    // READ DATA
    input  logic  [3:0] m_ref_rid,
    input  data_t       m_ref_rdata,
    input  logic  [1:0] m_ref_rresp,
    input  logic        m_ref_rlast,
    input  logic        m_ref_rvalid,
    output logic        m_ref_rready,

    // FRAMES AND EVENTS
    output logic            ref_ctrl_frame_done,
    output ref_dma_events_t ref_regs_events
);

  // FRAME QUEUE
  logic queue_valid;
  logic frame_start;
  logic reading;
  logic frames_open;
  logic [1:0] write_buffer;  // per context
  read_frame_t frame_next;

  // READ SIDE
  row_t rows_complete;
  row_t col_row;
  logic col_done;
  logic col_empty;
  tile_flags_t fallback;
  logic fill_valid;
  slot_t fill_slot;
  slot_addr_t fill_addr;
  cache_word_t fill_data;
  logic cache_read;
  slot_t [REF_ROWS-1:0] cache_slot;
  slot_addr_t cache_addr;
  data_t [REF_ROWS-1:0] cache_data;
  cache_fail_t cache_fail;
  logic read_idle;

  // WRITE SIDE
  logic write_frame_done;
  logic write_frame_error;
  logic write_idle;
  logic write_aw_valid;
  burst_t write_aw;
  logic write_aw_grant;
  logic write_w_valid;
  data_t write_w_data;
  logic write_w_take;
  logic write_response;
  logic warb_idle;

  // READ CHANNEL
  logic read_arvalid;
  addr_t read_araddr;
  logic [7:0] read_arlen;
  logic read_issue;
  logic read_rvalid;
  logic owner_valid;
  logic owner;
  logic ar_scrub;

  // REST SCRUB
  logic [CAMERAS-1:0] camera_write_error;
  logic sweep_request;
  logic sweep_end;
  logic scrub_arvalid;
  addr_t scrub_araddr;
  logic [7:0] scrub_arlen;
  logic scrub_rvalid;
  logic scrub_aw_valid;
  burst_t scrub_aw;
  logic scrub_aw_grant;
  logic scrub_w_valid;
  scrub_beat_t scrub_w_beat;
  logic scrub_w_take;
  logic scrub_response;
  logic scrub_write_error;
  logic scrub_idle;

  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_in_ready;  // at most two frames are in flight
  pending_t writes_pending;  // for the bound checker
  logic [3:0] id_unused;  // every transaction uses ID 0
  logic owner_in_ready;  // both read limits keep the owner queue from filling
  logic [$clog2(READ_OWNERS_MAX+1)-1:0] owner_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign id_unused = m_ref_bid | m_ref_rid;

  // FIXED ADDRESS FIELDS
  assign m_ref_awid    = '0;
  assign m_ref_awsize  = 3'($clog2(BEAT_BYTES));
  assign m_ref_awburst = 2'b01;
  assign m_ref_awlock  = 1'b0;
  assign m_ref_awcache = 4'b0011;
  assign m_ref_awprot  = '0;
  assign m_ref_awqos   = '0;
  assign m_ref_arid    = '0;
  assign m_ref_arsize  = 3'($clog2(BEAT_BYTES));
  assign m_ref_arburst = 2'b01;
  assign m_ref_arlock  = 1'b0;
  assign m_ref_arcache = 4'b0011;
  assign m_ref_arprot  = '0;
  assign m_ref_arqos   = '0;

  // FRAME QUEUE
  da_ref_frames u_frames (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctrl_all_abort    (ctrl_all_abort),
      .regs_all_frame    (regs_all_frame),
      .regs_tnr_cfg      (regs_tnr_cfg),
      .ctrl_ref_valid    (ctrl_ref_valid),
      .ctrl_ref_stamp    (ctrl_ref_stamp),
      .queue_in_ready    (queue_in_ready),
      .frame_start       (frame_start),
      .frame_next        (frame_next),
      .col_done          (col_done),
      .write_buffer      (write_buffer),
      .write_frame_done  (write_frame_done),
      .write_frame_error (write_frame_error),
      .sweep_request     (sweep_request),
      .sweep_end         (sweep_end),
      .scrub_write_error (scrub_write_error),
      .scrub_camera      (ref_regs_events.scrub.camera),
      .camera_write_error(camera_write_error),
      .frame_done        (ref_ctrl_frame_done),
      .queue_valid       (queue_valid),
      .reading           (reading),
      .frames_open       (frames_open),
      .writes_pending    (writes_pending)
  );

  // READ ENGINE, CACHE AND COLUMNS
  // The engines latch the frame in the cycle of frame_start.
  da_ref_read u_read (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctrl_all_abort(ctrl_all_abort),
      .frame_start   (frame_start),
      .frame         (frame_next),
      .col_row       (col_row),
      .rows_complete (rows_complete),
      .fallback      (fallback),
      .cache_write   (fill_valid),
      .cache_slot    (fill_slot),
      .cache_addr    (fill_addr),
      .cache_data    (fill_data),
      .m_ref_araddr  (read_araddr),
      .m_ref_arlen   (read_arlen),
      .m_ref_arvalid (read_arvalid),
      .m_ref_arready (m_ref_arready),
      .scrub_arvalid (scrub_arvalid),
      .read_issue    (read_issue),
      .m_ref_rdata   (m_ref_rdata),
      .m_ref_rresp   (m_ref_rresp),
      .m_ref_rlast   (m_ref_rlast),
      .m_ref_rvalid  (read_rvalid),
      .m_ref_rready  (m_ref_rready),
      .read_fallback (ref_regs_events.fallback),
      .read_error    (ref_regs_events.read_error),
      .read_idle     (read_idle)
  );

  da_ref_cache u_cache (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(fill_valid),
      .write_slot (fill_slot),
      .write_addr (fill_addr),
      .write_data (fill_data),
      .read_valid (cache_read),
      .read_slot  (cache_slot),
      .read_addr  (cache_addr),
      .read_data  (cache_data),
      .read_fail  (cache_fail)
  );

  da_ref_col u_col (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctrl_all_abort   (ctrl_all_abort),
      .frame_start      (frame_start),
      .frame            (frame_next),
      .rows_complete    (rows_complete),
      .fallback         (fallback),
      .col_row          (col_row),
      .col_done         (col_done),
      .col_empty        (col_empty),
      .cache_read       (cache_read),
      .cache_slot       (cache_slot),
      .cache_addr       (cache_addr),
      .cache_data       (cache_data),
      .cache_fail       (cache_fail),
      .ref_tnr_valid    (ref_tnr_valid),
      .ref_tnr_col      (ref_tnr_col),
      .tnr_ref_col_ready(tnr_ref_col_ready),
      .col_cache_flagged(ref_regs_events.cache_flagged)
  );

  // READ CHANNEL
  // The scrub engine raises its address only while the read engine presents
  // none, so the two valids are never high together. An owner queue in issue
  // order steers every R beat, because both use ARID 0.
  assign m_ref_arvalid = read_arvalid || scrub_arvalid;
  assign m_ref_araddr  = read_arvalid ? read_araddr : scrub_araddr;
  assign m_ref_arlen   = read_arvalid ? read_arlen : scrub_arlen;
  assign ar_scrub      = !read_arvalid;

  da_fifo #(
      .WIDTH(1),
      .DEPTH(READ_OWNERS_MAX)
  ) u_owners (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (m_ref_arvalid && m_ref_arready),
      .in_ready (owner_in_ready),
      .in_data  (ar_scrub),
      .out_valid(owner_valid),
      .out_ready(m_ref_rvalid && m_ref_rready && m_ref_rlast),
      .out_data (owner),
      .count    (owner_count)
  );

  assign read_rvalid  = m_ref_rvalid && m_ref_rready && owner_valid && (owner == OWNER_FRAME);
  assign scrub_rvalid = m_ref_rvalid && m_ref_rready && owner_valid && (owner == OWNER_SCRUB);

  // WRITE SIDE
  da_ref_write u_write (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctrl_all_abort   (ctrl_all_abort),
      .regs_all_frame   (regs_all_frame),
      .regs_tnr_cfg     (regs_tnr_cfg),
      .write_buffer     (write_buffer),
      .tnr_ref_valid    (tnr_ref_valid),
      .tnr_ref_beat     (tnr_ref_beat),
      .ref_tnr_ready    (ref_tnr_ready),
      .write_aw_valid   (write_aw_valid),
      .write_aw         (write_aw),
      .write_aw_grant   (write_aw_grant),
      .write_w_valid    (write_w_valid),
      .write_w_data     (write_w_data),
      .write_w_take     (write_w_take),
      .m_ref_bresp      (m_ref_bresp),
      .write_response   (write_response),
      .write_frame_done (write_frame_done),
      .write_frame_error(write_frame_error),
      .write_error      (ref_regs_events.write_error),
      .write_idle       (write_idle)
  );

  // WRITE ARBITER
  da_ref_warb u_warb (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl_all_abort (ctrl_all_abort),
      .write_aw_valid (write_aw_valid),
      .write_aw       (write_aw),
      .write_aw_grant (write_aw_grant),
      .write_w_valid  (write_w_valid),
      .write_w_data   (write_w_data),
      .write_w_take   (write_w_take),
      .write_response (write_response),
      .scrub_aw_valid (scrub_aw_valid),
      .scrub_aw       (scrub_aw),
      .scrub_aw_grant (scrub_aw_grant),
      .scrub_w_valid  (scrub_w_valid),
      .scrub_w_beat   (scrub_w_beat),
      .scrub_w_take   (scrub_w_take),
      .scrub_response (scrub_response),
      .m_ref_awaddr   (m_ref_awaddr),
      .m_ref_awlen    (m_ref_awlen),
      .m_ref_awvalid  (m_ref_awvalid),
      .m_ref_awready  (m_ref_awready),
      .m_ref_wdata    (m_ref_wdata),
      .m_ref_wstrb    (m_ref_wstrb),
      .m_ref_wlast    (m_ref_wlast),
      .m_ref_wvalid   (m_ref_wvalid),
      .m_ref_wready   (m_ref_wready),
      .m_ref_bvalid   (m_ref_bvalid),
      .m_ref_bready   (m_ref_bready),
      .scrub_corrected(ref_regs_events.scrub.corrected),
      .warb_idle      (warb_idle)
  );

  // REST SCRUB
  da_ref_scrub u_scrub (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctrl_all_abort       (ctrl_all_abort),
      .ctrl_ref_valid       (ctrl_ref_valid),
      .ctrl_ref_camera      (ctrl_ref_stamp.camera),
      .ctrl_ref_scrub       (ctrl_ref_scrub),
      .ctrl_ref_scrub_buffer(ctrl_ref_scrub_buffer),
      .regs_ref_active_frame(regs_ref_active_frame),
      .regs_ref_active_tnr  (regs_ref_active_tnr),
      .camera_write_error   (camera_write_error),
      .sweep_request        (sweep_request),
      .sweep_end            (sweep_end),
      .ref_regs_scrubbing   (ref_regs_scrubbing),
      .read_issue           (read_issue),
      .read_arvalid         (read_arvalid),
      .m_ref_arready        (m_ref_arready),
      .scrub_arvalid        (scrub_arvalid),
      .scrub_araddr         (scrub_araddr),
      .scrub_arlen          (scrub_arlen),
      .scrub_rvalid         (scrub_rvalid),
      .m_ref_rdata          (m_ref_rdata),
      .m_ref_rresp          (m_ref_rresp),
      .m_ref_rlast          (m_ref_rlast),
      .scrub_aw_valid       (scrub_aw_valid),
      .scrub_aw             (scrub_aw),
      .scrub_aw_grant       (scrub_aw_grant),
      .scrub_w_valid        (scrub_w_valid),
      .scrub_w_beat         (scrub_w_beat),
      .scrub_w_take         (scrub_w_take),
      .scrub_response       (scrub_response),
      .m_ref_bresp          (m_ref_bresp),
      .scrub_camera         (ref_regs_events.scrub.camera),
      .scrub_sweep_done     (ref_regs_events.scrub.sweep_done),
      .scrub_read_error     (ref_regs_events.scrub.read_error),
      .scrub_write_error    (scrub_write_error),
      .scrub_idle           (scrub_idle)
  );

  assign ref_regs_events.scrub.write_error = scrub_write_error;

  assign ref_ctrl_idle = !queue_valid && !frames_open && !reading && col_empty && read_idle && write_idle &&
                         warb_idle && scrub_idle;

endmodule
