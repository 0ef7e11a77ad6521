// The reference frame queue against a model of the frames in flight, their cameras and sweeps.
module ref_frames_proof
  import da_pkg::*;
  import da_ref_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   ctrl_all_abort,
    input frame_cfg_t       [1:0] regs_all_frame,
    input tnr_cfg_t         [1:0] regs_tnr_cfg,
    input logic                   ctrl_ref_valid,
    input stamp_t                 ctrl_ref_stamp,
    input logic                   col_done,
    input logic                   write_frame_done,
    input logic                   write_frame_error,
    input logic                   sweep_request,
    input logic                   sweep_end,
    input logic                   scrub_write_error,
    input logic                   scrub_camera
);

  logic        queue_in_ready;
  logic        frame_start;
  read_frame_t frame_next;
  logic  [1:0] write_buffer;
  logic        queue_valid;
  logic        reading;
  pending_t    writes_pending;
  logic [CAMERAS-1:0] camera_write_error;
  logic        frame_done;
  logic        frames_open;

  da_ref_frames u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctrl_all_abort   (ctrl_all_abort),
      .regs_all_frame   (regs_all_frame),
      .regs_tnr_cfg     (regs_tnr_cfg),
      .ctrl_ref_valid   (ctrl_ref_valid),
      .ctrl_ref_stamp   (ctrl_ref_stamp),
      .queue_in_ready   (queue_in_ready),
      .frame_start      (frame_start),
      .frame_next       (frame_next),
      .col_done         (col_done),
      .write_buffer     (write_buffer),
      .write_frame_done (write_frame_done),
      .write_frame_error(write_frame_error),
      .sweep_request     (sweep_request),
      .sweep_end         (sweep_end),
      .scrub_write_error (scrub_write_error),
      .scrub_camera      (scrub_camera),
      .camera_write_error(camera_write_error),
      .frame_done        (frame_done),
      .queue_valid      (queue_valid),
      .reading          (reading),
      .frames_open      (frames_open),
      .writes_pending   (writes_pending)
  );

`ifdef FORMAL
  // RESET AT THE START
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // FRAMES IN FLIGHT
  // Entry 0 is the oldest frame not done. Its write_frame_done marks it
  // written, and its write error becomes its camera's record. A frame that
  // sweeps also waits for its sweep end, and it leaves at its frame_done.
  typedef struct packed {
    logic camera;
    logic ctx;
    logic ref_read;
    logic ref_write;
    logic no_history;
    logic started;
    logic written;
    logic sweeps;
    logic swept;
  } entry_t;

  entry_t [1:0]       entry;
  logic   [1:0]       count;
  logic               model_reading;
  logic [CAMERAS-1:0] camera_error;
  logic [CAMERAS-1:0] camera_fresh;  // no frame of the camera since reset or abort
  logic               accept;
  logic               done;
  logic               leave;
  logic               end_slot;  // entry whose sweep ends next
  logic               sweep_open;
  logic               head;  // the oldest frame not started
  entry_t             head_entry;
  entry_t             new_entry;

  assign accept = ctrl_ref_valid && !ctrl_all_abort;
  assign done   = write_frame_done && !ctrl_all_abort;
  assign leave  = frame_done && !ctrl_all_abort;
  assign end_slot = (count != '0 && entry[0].sweeps && !entry[0].swept) ? 1'b0 : 1'b1;
  assign sweep_open = entry[end_slot].sweeps && !entry[end_slot].swept &&
                      (count > {1'b0, end_slot});
  assign head   = (count != '0 && entry[0].started) ? 1'b1 : 1'b0;
  assign head_entry = entry[head];

  always_comb begin
    new_entry            = '0;
    new_entry.camera     = ctrl_ref_stamp.camera;
    new_entry.ctx        = ctrl_ref_stamp.ctx;
    new_entry.ref_read   = ctrl_ref_stamp.ref_read;
    new_entry.ref_write  = ctrl_ref_stamp.ref_write;
    new_entry.no_history = ctrl_ref_stamp.no_history;
    new_entry.sweeps     = sweep_request;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry         <= '0;
      count         <= '0;
      model_reading <= 1'b0;
      camera_error  <= '0;
      camera_fresh  <= '1;
    end else if (ctrl_all_abort) begin
      entry         <= '0;
      count         <= '0;
      model_reading <= 1'b0;
      camera_fresh  <= '1;
    end else begin
      entry_t [1:0] next;
      logic   [1:0] next_count;
      next       = entry;
      next_count = count;
      if (frame_start) next[head].started = 1'b1;
      if (done) begin
        camera_error[entry[0].camera] <= write_frame_error;
        next[0].written = 1'b1;
      end
      if (scrub_write_error) camera_error[scrub_camera] <= 1'b1;
      if (sweep_end) next[end_slot].swept = 1'b1;
      if (leave) begin
        next[0]    = next[1];
        next[1]    = '0;
        next_count = next_count - 1'b1;
      end
      if (accept) begin
        next[next_count[0]] = new_entry;
        next_count = next_count + 1'b1;
        camera_fresh[ctrl_ref_stamp.camera] <= 1'b0;
      end
      entry <= next;
      count <= next_count;
      if (frame_start) model_reading <= 1'b1;
      else if (col_done) model_reading <= 1'b0;
    end
  end

  // ENVIRONMENT
  // At most two frames are in flight and they hold different contexts. The
  // first frame of a camera after reset or an abort has no history. Columns
  // end only while a frame is read, and the writes of a frame end only after
  // its reads started, as the write side follows the denoiser's beats.
  always_comb begin
    if (started && rst_n) begin
      if (accept) begin
        assume (count < 2'd2);
        assume (count == '0 || ctrl_ref_stamp.ctx != entry[0].ctx);
        if (camera_fresh[ctrl_ref_stamp.camera]) assume (ctrl_ref_stamp.no_history);
      end
      if (col_done && !ctrl_all_abort) assume (model_reading);
      if (done) assume (count != '0 && entry[0].started && !entry[0].written);
      if (sweep_end) assume (sweep_open);
      if (sweep_request) assume (accept);
    end
  end

  // PROPERTIES
  logic expect_use;

  assign expect_use = regs_tnr_cfg[head_entry.ctx].enable && !head_entry.no_history &&
      !camera_error[head_entry.camera];

  always_comb begin
    if (started && rst_n) begin
      if (ctrl_all_abort) assert (!frame_start);
      if (accept) assert (queue_in_ready);
      if (frame_start) begin
        // a frame waits, and no earlier frame of its camera, or of either camera, has writes pending
        assert (count > {1'b0, head});
        assert (!(head && entry[0].camera == entry[1].camera));
        assert (!head);
        assert (frame_next.use_reference == expect_use);
        assert (frame_next.base == regs_tnr_cfg[head_entry.ctx].ref_base[head_entry.ref_read]);
        assert (frame_next.stride == regs_tnr_cfg[head_entry.ctx].ref_stride);
        assert (frame_next.width == regs_all_frame[head_entry.ctx].width);
        assert (frame_next.height == regs_all_frame[head_entry.ctx].height);
      end
      // a frame is done only once written and swept, and the read side waits for it
      if (leave) assert (count != '0 && entry[0].written && (!entry[0].sweeps || entry[0].swept));
      if (count != '0) assert (frames_open);
      if (count != '0) assert (write_buffer[entry[0].ctx] == entry[0].ref_write);
      if (count == 2'd2) assert (write_buffer[entry[1].ctx] == entry[1].ref_write);
    end
  end
`endif

endmodule
