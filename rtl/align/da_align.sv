// Exposure aligner: stream checks, stagger pool and merged line readout.
module da_align
  import da_pkg::*;
  import da_align_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // INPUT STREAM
    input  logic [       31:0] s_axis_tdata,
    input  logic [TUSER_W-1:0] s_axis_tuser,
    input  logic               s_axis_tlast,
    input  logic               s_axis_tvalid,
    output logic               s_axis_tready,

    // SETTINGS AND CONTROL
    input  frame_cfg_t [        1:0] regs_all_frame,
    input  align_cfg_t [        1:0] regs_align_cfg,
    input  stamp_t     [CAMERAS-1:0] ctrl_align_stamp,
    input  logic                     ctrl_align_enable,
    input  logic                     ctrl_align_hold_start,
    input  logic                     ctrl_all_abort,
    output logic                     align_ctrl_frame_start,
    output logic                     align_ctrl_frame_camera,
    output logic                     align_ctrl_frame_accept,
    output fault_t                   align_ctrl_fault,
    output logic                     align_ctrl_idle,

    // MERGED BEATS
    output logic      align_fe_valid,
    output raw_beat_t align_fe_beat,
    input  logic      fe_align_ready,

    // EVENTS
    output event_count_t align_regs_corrected,
    output event_count_t align_regs_uncorrectable
);

  pool_write_t                 check_pool_write;
  logic                        pool_check_reserved;
  logic                        pool_check_settled;
  logic        [EXPOSURES-1:0] pool_check_lines;
  logic                        read_check_room;
  logic                        pool_read_ready;
  logic                        read_pool_four;
  logic                        read_pool_start;
  logic                        read_pool_issue;
  beat_idx_t                   read_pool_addr;
  logic                        read_pool_release;
  pool_word_t  [EXPOSURES-1:0] pool_read_word;
  slot_mask_t                  pool_slot_read;
  slot_mask_t                  pool_slot_write;
  beat_idx_t                   pool_slot_read_addr;
  beat_idx_t                   pool_slot_write_addr;
  pool_word_t                  pool_slot_wdata;
  pool_word_t  [    SLOTS-1:0] slot_pool_rdata;
  /* verilator lint_off UNUSEDSIGNAL */  // occupancy read only by the bound checker
  slot_mask_t                  pool_free_mask;
  logic                        pool_reserve_valid;
  slot_count_t [EXPOSURES-1:0] pool_queue_count;
  logic                        pool_read_held;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        pool_idle;
  logic                        read_idle;
  logic                        check_read_camera;
  stamp_t                      frame_stamp;

  // The camera is a flop of the checker, so the pick adds a 2:1 mux to the stamp only.
  assign frame_stamp = ctrl_align_stamp[check_read_camera];

  // STREAM CHECKER
  da_align_check u_check (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_axis_tdata           (s_axis_tdata),
      .s_axis_tuser           (s_axis_tuser),
      .s_axis_tlast           (s_axis_tlast),
      .s_axis_tvalid          (s_axis_tvalid),
      .s_axis_tready          (s_axis_tready),
      .regs_all_frame         (regs_all_frame),
      .regs_align_cfg         (regs_align_cfg),
      .ctrl_align_ctx         (frame_stamp.ctx),
      .ctrl_align_enable      (ctrl_align_enable),
      .ctrl_align_hold_start  (ctrl_align_hold_start),
      .ctrl_all_abort         (ctrl_all_abort),
      .align_ctrl_frame_start (align_ctrl_frame_start),
      .align_ctrl_frame_camera(align_ctrl_frame_camera),
      .align_ctrl_frame_accept(align_ctrl_frame_accept),
      .align_ctrl_fault       (align_ctrl_fault),
      .check_read_camera      (check_read_camera),
      .pool_check_reserved    (pool_check_reserved),
      .pool_check_settled     (pool_check_settled),
      .pool_check_lines       (pool_check_lines),
      .read_check_room        (read_check_room),
      .check_pool_write       (check_pool_write)
  );

  // SLOT BOOKKEEPING
  da_align_pool u_pool (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_all_abort      (ctrl_all_abort),
      .check_pool_write    (check_pool_write),
      .pool_check_reserved (pool_check_reserved),
      .pool_check_settled  (pool_check_settled),
      .pool_check_lines    (pool_check_lines),
      .pool_read_ready     (pool_read_ready),
      .read_pool_four      (read_pool_four),
      .read_pool_start     (read_pool_start),
      .read_pool_issue     (read_pool_issue),
      .read_pool_addr      (read_pool_addr),
      .read_pool_release   (read_pool_release),
      .pool_read_word      (pool_read_word),
      .pool_slot_read      (pool_slot_read),
      .pool_slot_write     (pool_slot_write),
      .pool_slot_read_addr (pool_slot_read_addr),
      .pool_slot_write_addr(pool_slot_write_addr),
      .pool_slot_wdata     (pool_slot_wdata),
      .slot_pool_rdata     (slot_pool_rdata),
      .pool_free_mask      (pool_free_mask),
      .pool_reserve_valid  (pool_reserve_valid),
      .pool_queue_count    (pool_queue_count),
      .pool_read_held      (pool_read_held),
      .pool_idle           (pool_idle)
  );

  // SLOT RAMS
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic      enable;
    beat_idx_t addr;

    assign enable = pool_slot_read[slot] || pool_slot_write[slot];
    assign addr   = pool_slot_write[slot] ? pool_slot_write_addr : pool_slot_read_addr;

    da_ram_sp #(
        .WIDTH(POOL_WORD_W),
        .DEPTH(SLOT_DEPTH)
    ) u_ram (
        .clk  (clk),
        .en   (enable),
        .we   (pool_slot_write[slot]),
        .addr (addr),
        .wdata(pool_slot_wdata),
        .rdata(slot_pool_rdata[slot])
    );
  end

  // READOUT
  da_align_read u_read (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctrl_all_abort          (ctrl_all_abort),
      .regs_all_frame          (regs_all_frame),
      .check_read_accept       (align_ctrl_frame_accept),
      .ctrl_align_stamp        (frame_stamp),
      .read_check_room         (read_check_room),
      .pool_read_ready         (pool_read_ready),
      .read_pool_four          (read_pool_four),
      .read_pool_start         (read_pool_start),
      .read_pool_issue         (read_pool_issue),
      .read_pool_addr          (read_pool_addr),
      .read_pool_release       (read_pool_release),
      .pool_read_word          (pool_read_word),
      .align_fe_valid          (align_fe_valid),
      .align_fe_beat           (align_fe_beat),
      .fe_align_ready          (fe_align_ready),
      .align_regs_corrected    (align_regs_corrected),
      .align_regs_uncorrectable(align_regs_uncorrectable),
      .read_idle               (read_idle)
  );

  // IDLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_ctrl_idle <= 1'b1;
    end else begin
      align_ctrl_idle <= pool_idle && read_idle;
    end
  end

endmodule
