// The output AXI master behind three abstract writers and a legal slave.
module out_axi_proof
  import da_pkg::*;
  import da_out_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         ctrl_all_abort,
    input logic   [PLANES-1:0]          burst_valid,
    input logic   [PLANES-1:0][BURST_LEN_W-1:0] burst_len,
    input logic   [PLANES-1:0]          burst_final,
    input logic   [PLANES-1:0]          word_valid,
    input logic                         frame_end_valid,
    input logic                         frame_end_ir,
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

  logic [PLANES-1:0]       burst_ready;
  burst_t [PLANES-1:0]     burst;
  logic [PLANES-1:0]       word_ready;
  word_t [PLANES-1:0]      word;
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
      .word               (word),
      .word_status        ('0),
      .word_ready         (word_ready),
      .frame_end_valid    (frame_end_valid),
      .frame_end_ir       (frame_end_ir),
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

  // ABSTRACT WRITERS
  // Each writer numbers its bursts and its words in the order it hands them
  // out, and the address and the first sample carry the plane and that
  // number, so the bus shows which burst and word of which plane it carries.
  localparam int unsigned SEQ_W = 6;

  typedef logic [SEQ_W-1:0] seq_t;

  seq_t [PLANES-1:0] burst_seq;
  seq_t [PLANES-1:0] word_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_seq <= '0;
      word_seq  <= '0;
    end else begin
      for (int unsigned plane = 0; plane < PLANES; plane++) begin
        if (burst_valid[plane] && burst_ready[plane]) burst_seq[plane] <= burst_seq[plane] + 1'b1;
        if (word_valid[plane] && word_ready[plane]) word_seq[plane] <= word_seq[plane] + 1'b1;
      end
    end
  end

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_burst
    assign burst[plane] = '{
        addr: addr_t'({plane[1:0], burst_seq[plane], 4'b0000}),
        len: burst_len[plane],
        line: '0,
        frame_last: burst_final[plane]
    };
    always_comb begin
      word[plane] = '0;
      word[plane].sample[0] = yuv_t'({plane[1:0], word_seq[plane]});
    end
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
  logic [PLANES-1:0] burst_waiting;
  burst_t [PLANES-1:0] burst_before;
  logic abort_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_waiting <= '0;
      abort_before  <= 1'b0;
    end else begin
      burst_waiting <= burst_valid & ~burst_ready & ~{PLANES{ctrl_all_abort}};
      abort_before  <= ctrl_all_abort;
    end
  end

  always_ff @(posedge clk) burst_before <= burst;

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_writer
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

  // PLANE ORDER MODEL
  // Each plane's addresses must come in the writer's order, and each W beat
  // with strobes must carry the plane's next word, from the plane of the
  // burst at the head of the W queue.
  logic [1:0] aw_plane;
  seq_t       aw_seq;
  logic [1:0] w_plane;
  seq_t       w_seq;
  seq_t [PLANES-1:0] aw_count;
  seq_t [PLANES-1:0] w_count;
  logic       w_data;

  assign aw_plane = m_out_awaddr[4+SEQ_W+:2];
  assign aw_seq   = m_out_awaddr[4+:SEQ_W];
  assign w_plane  = m_out_wdata[6+SEQ_W+:2];
  assign w_seq    = m_out_wdata[6+:SEQ_W];
  assign w_data   = w_take && (m_out_wstrb != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count <= '0;
      w_count  <= '0;
    end else begin
      if (aw_new) aw_count[aw_plane] <= aw_count[aw_plane] + 1'b1;
      if (w_data) w_count[w_plane] <= w_count[w_plane] + 1'b1;
    end
  end

  // ISSUE ORDER MODEL
  // Every presented address enters a queue, and its B response and its
  // last W beat leave from the head. Responses come in address order, so
  // the head of the response queue names the burst of every response.
  localparam int unsigned QUEUE_W = 5;

  typedef logic [QUEUE_W-1:0] queue_ptr_t;

  logic       [BURST_LEN_W-1:0] len_queue  [2**QUEUE_W];
  logic       [1:0]             plane_queue[2**QUEUE_W];
  queue_ptr_t                   len_head;
  queue_ptr_t                   len_tail;
  beats_t                       beat;
  logic       [PLANES-1:0]      final_queue[2**QUEUE_W];  // [plane] final flags of the burst
  queue_ptr_t                   final_head;
  queue_ptr_t                   final_tail;
  logic       [PLANES-1:0]      planes_at_issue;  // final flags of the burst presented next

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
    if (aw_new) plane_queue[len_tail] <= aw_plane;
    if (aw_new) final_queue[final_tail] <= planes_at_issue;
  end

  // FRAME MODEL
  // Frames are counted from the end of the last abort. A frame-done pulse
  // needs its frame ended and the final bursts of Y and UV answered, and of
  // IR too when the frame writes an IR plane.
  frames_t [PLANES-1:0] finals;
  frames_t [PLANES-1:0] answered;
  frames_t              dones;
  frames_t              ends;
  frames_t              ir_ends;
  frames_t              ir_dones;
  logic    [3:0]        frame_ir;  // IR flag of frame k in bit k mod 4
  logic    [PLANES-1:0] issue;
  logic                 end_taken;

  assign issue     = burst_ready & burst_valid;
  assign end_taken = frame_end_valid && !ctrl_all_abort;

  // At most two frames are in flight, and a writer ends a plane only for a
  // frame whose last beat has entered, IR only for a frame with an IR plane.
  always_comb begin
    if (end_taken) assume (frames_t'(ends - dones) < 2);
  end

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_finals
    always_comb begin
      if (issue[plane] && burst[plane].frame_last) begin
        if (plane == PLANE_IR) assume (finals[plane] < ir_ends);
        else assume (finals[plane] < ends);
      end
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
      dones    <= '0;
      ends     <= '0;
      ir_ends  <= '0;
      ir_dones <= '0;
    end else if (ctrl_all_abort) begin
      dones    <= '0;
      ends     <= '0;
      ir_ends  <= '0;
      ir_dones <= '0;
    end else begin
      if (out_ctrl_frame_done) dones <= dones + 1'b1;
      if (out_ctrl_frame_done && frame_ir[dones[1:0]]) ir_dones <= ir_dones + 1'b1;
      if (end_taken) ends <= ends + 1'b1;
      if (end_taken && frame_end_ir) ir_ends <= ir_ends + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (end_taken) frame_ir[ends[1:0]] <= frame_end_ir;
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
`elsif ORDER
      if (aw_new) assert (aw_plane != 2'd3 && aw_seq == aw_count[aw_plane]);
      if (w_data) assert (w_plane == plane_queue[len_head] && w_seq == w_count[w_plane]);
      assert ($countones(word_ready) <= 1);
`else
      if (out_ctrl_frame_done) begin
        assert (dones < ends);
        assert (dones < answered[PLANE_Y] && dones < answered[PLANE_UV]);
        if (frame_ir[dones[1:0]]) assert (ir_dones < answered[PLANE_IR]);
      end
`endif
    end
  end
`endif

endmodule
