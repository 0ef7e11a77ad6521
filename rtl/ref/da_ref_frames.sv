// Reference frame queue: read-side starts, frame ends, buffers per context and write errors per camera.
module da_ref_frames
  import da_pkg::*;
  import da_ref_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_abort,

    // SETTINGS PER CONTEXT
    input frame_cfg_t [1:0] regs_all_frame,
    input tnr_cfg_t   [1:0] regs_tnr_cfg,

    // FRAME STARTS
    input  logic   ctrl_ref_valid,
    input  stamp_t ctrl_ref_stamp,
    output logic   queue_in_ready,

    // READ SIDE
    output logic        frame_start,
    output read_frame_t frame_next,
    input  logic        col_done,

    // WRITE SIDE
    output logic [1:0] write_buffer,      // per context
    input  logic       write_frame_done,
    input  logic       write_frame_error,

    // REST SCRUB
    input  logic               sweep_request,       // with ctrl_ref_valid
    input  logic               sweep_end,
    input  logic               scrub_write_error,
    input  logic               scrub_camera,
    output logic [CAMERAS-1:0] camera_write_error,  // per camera, its last frame and sweeps since
    output logic               frame_done,

    // STATE
    output logic     queue_valid,
    output logic     reading,
    output logic     frames_open,
    output pending_t writes_pending
);

  localparam int unsigned QUEUE_DEPTH = 4;

  logic writing_camera;
  logic [1:0] context_read_buffer;  // per context
  logic end_sweeps;
  logic end_valid;
  logic end_ready;
  logic [1:0] writes_ended;  // frames with writes done and done not yet raised
  logic [1:0] sweeps_ended;

  /* verilator lint_off UNUSEDSIGNAL */
  stamp_t queue_stamp;  // tag, banks and buffer selects are not needed here
  logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;
  logic end_in_ready;  // at most two frames are in flight
  logic [$clog2(QUEUE_DEPTH+1)-1:0] end_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // FRAME QUEUE
  da_fifo #(
      .WIDTH($bits(stamp_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctrl_all_abort),
      .in_valid (ctrl_ref_valid && !ctrl_all_abort),
      .in_ready (queue_in_ready),
      .in_data  (ctrl_ref_stamp),
      .out_valid(queue_valid),
      .out_ready(frame_start),
      .out_data (queue_stamp),
      .count    (queue_count)
  );

  // BUFFERS PER CONTEXT
  // Each context keeps the buffer selects of the frame start that filled it.
  // The selects are then flops ahead of the context multiplexers, and the
  // queue head and the sof beat still pass a single multiplexer level.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      context_read_buffer <= '0;
      write_buffer        <= '0;
    end else if (ctrl_ref_valid && !ctrl_all_abort) begin
      context_read_buffer[ctrl_ref_stamp.ctx] <= ctrl_ref_stamp.ref_read;
      write_buffer[ctrl_ref_stamp.ctx]        <= ctrl_ref_stamp.ref_write;
    end
  end

  // FRAME ENDS
  // A frame is done once its writes are done and the sweep that it started,
  // if any, has ended. Writes and sweeps both end in frame order.
  da_fifo #(
      .WIDTH(1),
      .DEPTH(QUEUE_DEPTH)
  ) u_ends (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctrl_all_abort),
      .in_valid (ctrl_ref_valid && !ctrl_all_abort),
      .in_ready (end_in_ready),
      .in_data  (sweep_request),
      .out_valid(end_valid),
      .out_ready(end_ready),
      .out_data (end_sweeps),
      .count    (end_count)
  );

  assign end_ready = end_valid && (writes_ended != '0) && (!end_sweeps || (sweeps_ended != '0)) &&
                     !ctrl_all_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_ended <= '0;
      sweeps_ended <= '0;
      frame_done   <= 1'b0;
    end else if (ctrl_all_abort) begin
      writes_ended <= '0;
      sweeps_ended <= '0;
      frame_done   <= 1'b0;
    end else begin
      writes_ended <= writes_ended + 2'(write_frame_done) - 2'(end_ready);
      sweeps_ended <= sweeps_ended + 2'(sweep_end) - 2'(end_ready && end_sweeps);
      frame_done   <= end_ready;
    end
  end

  assign frames_open = end_valid || frame_done;

  // FRAME START OF THE READ SIDE
  // A frame starts once every earlier frame of either camera has its last
  // write response, so that its reads never overtake a write to the same
  // buffer and the write error of its camera's previous frame is known.
  assign frame_start = queue_valid && !reading && (writes_pending == '0) && !ctrl_all_abort;

  assign frame_next.use_reference = regs_tnr_cfg[queue_stamp.ctx].enable &&
                                    !queue_stamp.no_history &&
                                    !camera_write_error[queue_stamp.camera];
  assign frame_next.width = regs_all_frame[queue_stamp.ctx].width;
  assign frame_next.height = regs_all_frame[queue_stamp.ctx].height;
  assign frame_next.base =
      regs_tnr_cfg[queue_stamp.ctx].ref_base[context_read_buffer[queue_stamp.ctx]];
  assign frame_next.stride = regs_tnr_cfg[queue_stamp.ctx].ref_stride;

  // WRITE ERRORS PER CAMERA
  // The next write_frame_done belongs to the frame that started last, because
  // a frame starts only with no writes pending.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading            <= 1'b0;
      writes_pending     <= '0;
      writing_camera     <= 1'b0;
      camera_write_error <= '0;
    end else if (ctrl_all_abort) begin
      reading            <= 1'b0;
      writes_pending     <= '0;
      camera_write_error <= '0;
    end else begin
      if (frame_start) begin
        reading        <= 1'b1;
        writing_camera <= queue_stamp.camera;
      end else if (col_done) begin
        reading <= 1'b0;
      end
      writes_pending <= writes_pending + pending_t'(frame_start) - pending_t'(frame_done);
      if (write_frame_done) camera_write_error[writing_camera] <= write_frame_error;
      if (scrub_write_error) camera_write_error[scrub_camera] <= 1'b1;
    end
  end

endmodule
