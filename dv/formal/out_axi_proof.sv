// The output AXI master behind two abstract writers and a legal slave.
module out_axi_proof
  import da_pkg::*;
  import da_out_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         ctrl_all_abort,
    input logic   [1:0]                 burst_valid,
    input logic   [1:0][BURST_LEN_W-1:0] burst_len,
    input logic   [1:0]                 burst_final,
    input logic   [1:0]                 word_valid,
    input logic                         m_out_awready,
    input logic                         m_out_wready,
    input logic   [1:0]                 m_out_bresp,
    input logic                         m_out_bvalid
);

  localparam int unsigned BEATS_W = 9;
  localparam int unsigned BURSTS_W = 6;
  localparam int unsigned FRAMES_W = 3;

  typedef logic [BEATS_W-1:0] beats_t;
  typedef logic [BURSTS_W-1:0] bursts_t;
  typedef logic [FRAMES_W-1:0] frames_t;

  logic [1:0]              burst_ready;
  burst_t [1:0]            burst;
  logic [1:0]              word_ready;
  logic [3:0]              m_out_awid;
  addr_t                   m_out_awaddr;
  logic [7:0]              m_out_awlen;
  logic [2:0]              m_out_awsize;
  logic [1:0]              m_out_awburst;
  logic                    m_out_awlock;
  logic [3:0]              m_out_awcache;
  logic [2:0]              m_out_awprot;
  logic [3:0]              m_out_awqos;
  logic                    m_out_awvalid;
  logic [DATA_W-1:0]       m_out_wdata;
  logic [STRB_W-1:0]       m_out_wstrb;
  logic                    m_out_wlast;
  logic                    m_out_wvalid;
  logic                    m_out_bready;
  logic                    out_ctrl_frame_done;
  fault_t                  out_ctrl_fault;
  buffer_events_t          out_regs_buffer;
  logic                    axi_idle;

  da_out_axi u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctrl_all_abort     (ctrl_all_abort),
      .burst_valid        (burst_valid),
      .burst              (burst),
      .burst_ready        (burst_ready),
      .word_valid         (word_valid),
      .word               ('0),
      .word_status        ('0),
      .word_ready         (word_ready),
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
      .m_out_bid          ('0),
      .m_out_bresp        (m_out_bresp),
      .m_out_bvalid       (m_out_bvalid),
      .m_out_bready       (m_out_bready),
      .out_ctrl_frame_done(out_ctrl_frame_done),
      .out_ctrl_fault     (out_ctrl_fault),
      .out_regs_buffer    (out_regs_buffer),
      .axi_idle           (axi_idle)
  );

  // Addresses and data pass through unchanged and take no part here.
  for (genvar plane = 0; plane < 2; plane++) begin : g_burst
    assign burst[plane] = '{addr: '0, len: burst_len[plane], line: '0, frame_last: burst_final[plane]};
  end

`ifdef FORMAL
  // RESET AT THE START
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // WRITERS
  // A burst waits in its writer's FIFO until taken. An abort clears the
  // writers, and it ends only once the master is idle, as the sequencer does.
  logic [1:0] burst_waiting;
  burst_t [1:0] burst_before;
  logic abort_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_waiting <= '0;
      abort_before  <= 1'b0;
    end else begin
      burst_waiting <= burst_valid & ~burst_ready & ~{2{ctrl_all_abort}};
      abort_before  <= ctrl_all_abort;
    end
  end

  always_ff @(posedge clk) burst_before <= burst;

  for (genvar plane = 0; plane < 2; plane++) begin : g_writer
    always_comb begin
      if (burst_waiting[plane]) assume (burst_valid[plane] && burst[plane] == burst_before[plane]);
      if (ctrl_all_abort) assume (!burst_valid[plane]);
    end
  end

  always_comb begin
    if (abort_before && !ctrl_all_abort) assume (axi_idle);
  end

  // SLAVE
  // A response comes only for a burst with its address and last beat in.
  logic    aw_waiting;
  logic    aw_new;
  logic    w_take;
  logic    b_take;
  bursts_t addresses;
  bursts_t lasts;

  assign aw_new = m_out_awvalid && !aw_waiting;
  assign w_take = m_out_wvalid && m_out_wready;
  assign b_take = m_out_bvalid && m_out_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_waiting <= 1'b0;
      addresses  <= '0;
      lasts      <= '0;
    end else begin
      aw_waiting <= m_out_awvalid && !m_out_awready;
      addresses  <= addresses + bursts_t'(m_out_awvalid && m_out_awready) - bursts_t'(b_take);
      lasts      <= lasts + bursts_t'(w_take && m_out_wlast) - bursts_t'(b_take);
    end
  end

  // The limit task leaves the W side out of the slave to keep the proof
  // small, which only widens what the slave may do.
  always_comb begin
`ifdef LIMITS
    if (m_out_bvalid) assume (addresses != '0);
`else
    if (m_out_bvalid) assume (addresses != '0 && lasts != '0);
`endif
  end

  // ISSUED BURSTS AND OWED BEATS
  bursts_t issued;  // presented and not yet answered
  beats_t  beats_owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued     <= '0;
      beats_owed <= '0;
    end else begin
      issued     <= issued + bursts_t'(aw_new) - bursts_t'(b_take);
      beats_owed <= beats_owed + (aw_new ? beats_t'(m_out_awlen) + 1'b1 : '0) - beats_t'(w_take);
    end
  end

  // ISSUE ORDER MODEL
  // Every presented address enters a queue, and its B response and its
  // last W beat leave from the head. Responses come in address order, so
  // the head of the response queue names the burst of every response.
  localparam int unsigned QUEUE_W = 5;

  typedef logic [QUEUE_W-1:0] queue_ptr_t;

  logic       [BURST_LEN_W-1:0] len_queue  [2**QUEUE_W];
  queue_ptr_t                   len_head;
  queue_ptr_t                   len_tail;
  beats_t                       beat;
  logic       [1:0]             final_queue[2**QUEUE_W];  // [plane] final flags of the burst
  queue_ptr_t                   final_head;
  queue_ptr_t                   final_tail;
  logic       [1:0]             planes_at_issue;  // final flags of the burst presented next

  // The final flags of the burst taken now, kept until its address rises.
  always_ff @(posedge clk) begin
    if (|(burst_ready & burst_valid)) begin
      planes_at_issue <= burst_ready & burst_valid & burst_final;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      len_head   <= '0;
      len_tail   <= '0;
      beat       <= '0;
      final_head <= '0;
      final_tail <= '0;
    end else begin
      if (aw_new) len_tail <= len_tail + 1'b1;
      if (aw_new) final_tail <= final_tail + 1'b1;
      if (w_take) begin
        beat <= m_out_wlast ? '0 : beat + 1'b1;
        if (m_out_wlast) len_head <= len_head + 1'b1;
      end
      if (b_take) final_head <= final_head + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_new) len_queue[len_tail] <= BURST_LEN_W'(m_out_awlen);
    if (aw_new) final_queue[final_tail] <= planes_at_issue;
  end

  // FRAME MODEL
  // Frames are counted from the end of the last abort. A frame-done pulse
  // needs the final burst of both planes of its frame answered.
  frames_t [1:0] finals;
  frames_t [1:0] answered;
  frames_t       dones;
  logic    [1:0] issue;

  assign issue = burst_ready & burst_valid;

  // At most two frames are in flight, so a writer ends a plane at most two
  // frames ahead of the frame-done pulses.
  for (genvar plane = 0; plane < 2; plane++) begin : g_finals
    always_comb begin
      if (issue[plane] && burst[plane].frame_last) assume (frames_t'(finals[plane] - dones) < 2);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        finals[plane]   <= '0;
        answered[plane] <= '0;
      end else if (ctrl_all_abort) begin
        finals[plane]   <= '0;
        answered[plane] <= '0;
      end else begin
        if (issue[plane] && burst[plane].frame_last) finals[plane] <= finals[plane] + 1'b1;
        if (b_take && final_queue[final_head][plane]) answered[plane] <= answered[plane] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dones <= '0;
    end else if (ctrl_all_abort) begin
      dones <= '0;
    end else if (out_ctrl_frame_done) begin
      dones <= dones + 1'b1;
    end
  end

  // A done pulse may still land in the first cycle of an abort, where the
  // controller drops it.
  logic abort_held;

  always_ff @(posedge clk) abort_held <= rst_n && ctrl_all_abort;

  // PROPERTIES
  always_comb begin
    if (started && rst_n) begin
`ifdef LIMITS
      assert (32'(issued) <= MAX_OUTSTANDING);
      if (ctrl_all_abort && abort_held) assert (!out_ctrl_frame_done);
`elsif BEATS
      if (m_out_awvalid) assert (m_out_awlen < 8'd16);
      if (m_out_wvalid) assert (beats_owed != '0);
      if (w_take) assert (m_out_wlast == (beat == beats_t'(len_queue[len_head])));
`else
      if (out_ctrl_frame_done) assert (dones < answered[0] && dones < answered[1]);
`endif
    end
  end
`endif

endmodule
