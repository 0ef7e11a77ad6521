// AXI4 write master shared by the Y, UV and IR writers.
module da_out_axi
  import da_pkg::*;
  import da_out_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_abort,

    // WRITERS, INDEXED BY PLANE
    input logic [PLANES-1:0] burst_valid,
    input burst_t [PLANES-1:0] burst,
    output logic [PLANES-1:0] burst_ready,
    input logic [PLANES-1:0] word_valid,
    input word_t [PLANES-1:0] word,
    input ecc_status_t [PLANES-1:0][1:0] word_status,
    output logic [PLANES-1:0] word_ready,

    // FRAMES WHOSE LAST BEAT HAS ENTERED
    input logic frame_end_valid,
    input logic frame_end_ir,  // the frame writes an IR plane

    // WRITE ADDRESS
    output logic  [3:0] m_out_awid,
    output addr_t       m_out_awaddr,
    output logic  [7:0] m_out_awlen,
    output logic  [2:0] m_out_awsize,
    output logic  [1:0] m_out_awburst,
    output logic        m_out_awlock,
    output logic  [3:0] m_out_awcache,
    output logic  [2:0] m_out_awprot,
    output logic  [3:0] m_out_awqos,
    output logic        m_out_awvalid,
    input  logic        m_out_awready,

    // WRITE DATA
    output logic [DATA_W-1:0] m_out_wdata,
    output logic [STRB_W-1:0] m_out_wstrb,
    output logic              m_out_wlast,
    output logic              m_out_wvalid,
    input  logic              m_out_wready,

    // WRITE RESPONSE
    input  logic [3:0] m_out_bid,
    input  logic [1:0] m_out_bresp,
    input  logic       m_out_bvalid,
    output logic       m_out_bready,

    // FRAME EVENTS
    output logic           out_ctrl_frame_done,
    output fault_t         out_ctrl_fault,
    output buffer_events_t out_regs_buffer,
    output logic           axi_idle
);

  localparam int unsigned OUT_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int unsigned CONTAINER_W = DATA_W / SAMPLES_PER_WORD;
  localparam int unsigned FINAL_W = 2;  // at most two frames in flight

  typedef logic [OUT_W-1:0] out_count_t;
  typedef logic [FINAL_W-1:0] final_count_t;

  typedef struct packed {
    plane_e plane;
    logic [BURST_LEN_W-1:0] len;
  } data_job_t;

  typedef struct packed {
    plane_e plane;
    row_t   line;
    logic   frame_last;
  } response_job_t;

  out_count_t outstanding;
  logic issue;
  plane_e grant;
  plane_e last_grant;
  logic response;

  data_job_t data_job;
  data_job_t data_head;
  logic data_head_valid;
  logic data_pop;
  response_job_t response_job;
  response_job_t response_head;
  logic response_head_valid;

  logic beat_load;
  logic beat_ready;
  logic beat_last;
  plane_e beat_plane;
  logic burst_open;
  plane_e open_plane;
  logic [BURST_LEN_W-1:0] beats_left;
  logic [DATA_W-1:0] beat_data;
  ecc_status_t [1:0] beat_status;
  logic beat_word_valid;
  burst_t granted;
  word_t beat_word;
  logic beat_flagged;
  logic word_taken;

  final_count_t [PLANES-1:0] finals;
  logic [PLANES-1:0] final_seen;
  logic [PLANES-1:0] final_taken;
  logic frame_ir_valid;
  logic frame_ir;
  logic frame_complete;
  logic frame_done_q;

  /* verilator lint_off UNUSEDSIGNAL */
  logic data_in_ready;  // the outstanding limit keeps both queues from filling
  logic response_in_ready;
  logic [$clog2(MAX_OUTSTANDING+1)-1:0] data_count;
  logic [$clog2(MAX_OUTSTANDING+1)-1:0] response_count;
  logic frame_in_ready;  // at most two frames in flight
  logic [1:0] frame_count;
  logic [3:0] bid_unused;  // every burst uses ID 0
  logic okay_bit_unused;  // SLVERR and DECERR both have bit 1 set
  /* verilator lint_on UNUSEDSIGNAL */

  assign bid_unused      = m_out_bid;
  assign okay_bit_unused = m_out_bresp[0];

  // FIXED ADDRESS FIELDS
  assign m_out_awid      = '0;
  assign m_out_awsize    = 3'($clog2(DATA_W / 8));
  assign m_out_awburst   = 2'b01;
  assign m_out_awlock    = 1'b0;
  assign m_out_awcache   = 4'b0011;
  assign m_out_awprot    = '0;
  assign m_out_awqos     = '0;

  // ADDRESS ISSUE
  // An address goes out only when its burst is whole in the writer, and an
  // address already presented stays through an abort until awready.
  // Round robin from the plane after the last grant, written out per plane so that no read
  // passes the end of the plane arrays.
  always_comb begin
    case (last_grant)
      PLANE_Y: begin
        if (burst_valid[PLANE_UV]) grant = PLANE_UV;
        else if (burst_valid[PLANE_IR]) grant = PLANE_IR;
        else grant = PLANE_Y;
      end
      PLANE_UV: begin
        if (burst_valid[PLANE_IR]) grant = PLANE_IR;
        else if (burst_valid[PLANE_Y]) grant = PLANE_Y;
        else grant = PLANE_UV;
      end
      default: begin
        if (burst_valid[PLANE_Y]) grant = PLANE_Y;
        else if (burst_valid[PLANE_UV]) grant = PLANE_UV;
        else grant = PLANE_IR;
      end
    endcase
  end

  assign issue = !ctrl_all_abort && (|burst_valid) &&
                 (!m_out_awvalid || m_out_awready) &&
                 (outstanding != out_count_t'(MAX_OUTSTANDING));

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_grant
    assign burst_ready[plane] = issue && (grant == plane_e'(plane));
    assign word_ready[plane]  = word_taken && (beat_plane == plane_e'(plane));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_out_awvalid <= 1'b0;
      last_grant    <= PLANE_IR;
    end else if (issue) begin
      m_out_awvalid <= 1'b1;
      last_grant    <= grant;
    end else if (m_out_awready) begin
      m_out_awvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      m_out_awaddr <= granted.addr;
      m_out_awlen  <= 8'(granted.len);
    end
  end

  // QUEUES OF ISSUED BURSTS
  // Grant code 3 never occurs and selects Y, so that no read passes the end of the burst array.
  always_comb begin
    case (grant)
      PLANE_UV: granted = burst[PLANE_UV];
      PLANE_IR: granted = burst[PLANE_IR];
      default:  granted = burst[PLANE_Y];
    endcase
  end

  assign data_job.plane          = grant;
  assign data_job.len            = granted.len;
  assign response_job.plane      = grant;
  assign response_job.line       = granted.line;
  assign response_job.frame_last = granted.frame_last;

  da_fifo #(
      .WIDTH($bits(data_job_t)),
      .DEPTH(MAX_OUTSTANDING)
  ) u_data_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (issue),
      .in_ready (data_in_ready),
      .in_data  (data_job),
      .out_valid(data_head_valid),
      .out_ready(data_pop),
      .out_data (data_head),
      .count    (data_count)
  );

  da_fifo #(
      .WIDTH($bits(response_job_t)),
      .DEPTH(MAX_OUTSTANDING)
  ) u_response_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (issue),
      .in_ready (response_in_ready),
      .in_data  (response_job),
      .out_valid(response_head_valid),
      .out_ready(response),
      .out_data (response_head),
      .count    (response_count)
  );

  // WRITE DATA
  // During an abort the words are gone, so the remaining beats of every
  // issued burst go out with zero strobes. A beat already presented keeps
  // its payload until wready. A word that decodes uncorrectable also goes
  // out with zero strobes, so its bad samples never reach memory.
  assign beat_plane = burst_open ? open_plane : data_head.plane;
  assign beat_last  = burst_open ? (beats_left == '0) : (data_head.len == '0);
  assign beat_ready = (burst_open || data_head_valid) && (ctrl_all_abort || beat_word_valid);
  assign beat_load  = beat_ready && (!m_out_wvalid || m_out_wready);
  assign data_pop   = beat_load && !burst_open;

  assign word_taken = beat_load && !ctrl_all_abort;

  // Plane code 3 never occurs. It selects Y, so that no read passes the end of the plane arrays.
  always_comb begin
    case (beat_plane)
      PLANE_UV: begin
        beat_word_valid = word_valid[PLANE_UV];
        beat_word = word[PLANE_UV];
        beat_status = word_status[PLANE_UV];
      end
      PLANE_IR: begin
        beat_word_valid = word_valid[PLANE_IR];
        beat_word = word[PLANE_IR];
        beat_status = word_status[PLANE_IR];
      end
      default: begin
        beat_word_valid = word_valid[PLANE_Y];
        beat_word = word[PLANE_Y];
        beat_status = word_status[PLANE_Y];
      end
    endcase
  end
  assign beat_flagged = beat_status[0].uncorrectable || beat_status[1].uncorrectable;

  always_comb begin
    for (int unsigned sample = 0; sample < SAMPLES_PER_WORD; sample ++) begin
      beat_data[sample*CONTAINER_W+:CONTAINER_W] = {
        beat_word.sample[sample], (CONTAINER_W - YUV_W)'(0)
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_out_wvalid <= 1'b0;
      burst_open   <= 1'b0;
      open_plane   <= PLANE_Y;
      beats_left   <= '0;
    end else begin
      if (beat_load) begin
        m_out_wvalid <= 1'b1;
        burst_open   <= !beat_last;
        open_plane   <= beat_plane;
        beats_left   <= burst_open ? beats_left - 1'b1 : data_head.len - 1'b1;
      end else if (m_out_wready) begin
        m_out_wvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_load) begin
      m_out_wdata <= (ctrl_all_abort || beat_flagged) ? '0 : beat_data;
      m_out_wstrb <= (ctrl_all_abort || beat_flagged) ? '0 : '1;
      m_out_wlast <= beat_last;
    end
  end

  // BURST BUFFER EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_regs_buffer <= '0;
    end else begin
      out_regs_buffer.corrected <= word_taken ?
          event_count_t'(beat_status[0].corrected) + event_count_t'(beat_status[1].corrected) : '0;
      out_regs_buffer.uncorrectable <= word_taken && beat_flagged;
    end
  end

  // RESPONSES
  assign response = m_out_bvalid && m_out_bready && response_head_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_out_bready <= 1'b0;
    end else begin
      m_out_bready <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else if (issue && !response) begin
      outstanding <= outstanding + 1'b1;
    end else if (response && !issue) begin
      outstanding <= outstanding - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_ctrl_fault <= '0;
    end else begin
      out_ctrl_fault.valid    <= response && m_out_bresp[1];
      out_ctrl_fault.cause    <= CAUSE_OUT_WRITE;
      out_ctrl_fault.exposure <= '0;
      out_ctrl_fault.line     <= response_head.line;
    end
  end

  // FRAME COMPLETION
  // The planes end their frames in any order, so each plane counts its final
  // responses. A frame is done once Y and UV have one, and IR too when the
  // frame writes an IR plane, as its entry in the frame queue tells.
  da_fifo #(
      .WIDTH(1),
      .DEPTH(2)
  ) u_frames (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctrl_all_abort),
      .in_valid (frame_end_valid && !ctrl_all_abort),
      .in_ready (frame_in_ready),
      .in_data  (frame_end_ir),
      .out_valid(frame_ir_valid),
      .out_ready(frame_complete),
      .out_data (frame_ir),
      .count    (frame_count)
  );

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_final
    assign final_seen[plane] = response && response_head.frame_last &&
                               (response_head.plane == plane_e'(plane));
  end

  assign frame_complete = frame_ir_valid && (finals[PLANE_Y] != '0) && (finals[PLANE_UV] != '0) &&
                          (!frame_ir || (finals[PLANE_IR] != '0));
  assign final_taken[PLANE_Y] = frame_complete;
  assign final_taken[PLANE_UV] = frame_complete;
  assign final_taken[PLANE_IR] = frame_complete && frame_ir;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finals       <= '0;
      frame_done_q <= 1'b0;
    end else if (ctrl_all_abort) begin
      finals       <= '0;
      frame_done_q <= 1'b0;
    end else begin
      for (int unsigned plane = 0; plane < PLANES; plane++) begin
        finals[plane] <= finals[plane] + final_count_t'(final_seen[plane]) -
                         final_count_t'(final_taken[plane]);
      end
      frame_done_q <= frame_complete;
    end
  end

  assign out_ctrl_frame_done = frame_done_q;

  assign axi_idle = (outstanding == '0) && !m_out_wvalid;

endmodule
