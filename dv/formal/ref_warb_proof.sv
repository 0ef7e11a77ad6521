// The reference write arbiter with free frame and scrub requests and a legal slave.
module ref_warb_proof
  import da_pkg::*;
  import da_ref_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        ctrl_all_abort,
    input logic        write_aw_valid,
    input burst_t      write_aw,
    input logic        write_w_valid,
    input data_t       write_w_data,
    input logic        scrub_aw_valid,
    input burst_t      scrub_aw,
    input logic        scrub_w_valid,
    input scrub_beat_t scrub_w_beat,
    input logic        m_ref_awready,
    input logic        m_ref_wready,
    input logic        m_ref_bvalid
);

  localparam int unsigned MODEL_DEPTH = 8;  // bursts the model tracks
  localparam int unsigned LEN_MAX = 3;  // beats per burst minus one, to keep the depth short

  typedef logic [$clog2(MODEL_DEPTH)-1:0] index_t;
  typedef logic [$clog2(MODEL_DEPTH+1)-1:0] model_count_t;

  logic               write_aw_grant;
  logic               write_w_take;
  logic               write_response;
  logic               scrub_aw_grant;
  logic               scrub_w_take;
  logic               scrub_response;
  addr_t              m_ref_awaddr;
  logic         [7:0] m_ref_awlen;
  logic               m_ref_awvalid;
  data_t              m_ref_wdata;
  logic  [STRB_W-1:0] m_ref_wstrb;
  logic               m_ref_wlast;
  logic               m_ref_wvalid;
  logic               m_ref_bready;
  event_count_t       scrub_corrected;
  logic               warb_idle;

  da_ref_warb u_dut (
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
      .scrub_corrected(scrub_corrected),
      .warb_idle      (warb_idle)
  );

`ifdef FORMAL
  // RESET AT THE START
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // MODEL OF THE GRANTED BURSTS
  // Owner and length of every granted burst in grant order. The W pointer
  // names the burst whose beats go out, the B pointer the oldest burst
  // without its response.
  logic   [MODEL_DEPTH-1:0]                  owner;
  logic   [MODEL_DEPTH-1:0][BURST_LEN_W-1:0] len;
  index_t                                    grant_ptr;
  index_t                                    w_ptr;
  index_t                                    b_ptr;
  model_count_t                              granted;  // bursts without their B response
  model_count_t                              w_done;  // bursts with their last W beat and no B response
  model_count_t                              w_pending;  // granted bursts without their last W beat
  logic   [BURST_LEN_W-1:0]                  beat;
  logic                                      aw_waiting;
  logic                                      grant;
  logic                                      w_handshake;
  logic                                      response;

  assign grant       = write_aw_grant || scrub_aw_grant;
  assign w_handshake = m_ref_wvalid && m_ref_wready;
  assign response    = m_ref_bvalid && m_ref_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_ptr  <= '0;
      w_ptr      <= '0;
      b_ptr      <= '0;
      granted    <= '0;
      w_done     <= '0;
      w_pending  <= '0;
      beat       <= '0;
      aw_waiting <= 1'b0;
    end else begin
      aw_waiting <= m_ref_awvalid && !m_ref_awready;
      if (grant) begin
        owner[grant_ptr] <= scrub_aw_grant;
        len[grant_ptr]   <= scrub_aw_grant ? scrub_aw.len : write_aw.len;
        grant_ptr        <= grant_ptr + 1'b1;
      end
      if (w_handshake) begin
        beat <= m_ref_wlast ? '0 : beat + 1'b1;
        if (m_ref_wlast) w_ptr <= w_ptr + 1'b1;
      end
      if (response) b_ptr <= b_ptr + 1'b1;
      granted   <= granted + model_count_t'(grant) - model_count_t'(response);
      w_pending <= w_pending + model_count_t'(grant) - model_count_t'(w_handshake && m_ref_wlast);
      w_done    <= w_done + model_count_t'(w_handshake && m_ref_wlast) - model_count_t'(response);
    end
  end

  // ENVIRONMENT
  // Requests of at most four beats, at most eight bursts outstanding in all
  // (the model's depth), a response only for a burst with its address taken
  // and its last W beat sent, and requests that drop during an abort, as the
  // write side and the scrub engine do.
  always_comb begin
    if (started && rst_n) begin
      assume (32'(write_aw.len) <= LEN_MAX);
      assume (32'(scrub_aw.len) <= LEN_MAX);
      if (granted == model_count_t'(MODEL_DEPTH)) assume (!write_aw_valid && !scrub_aw_valid);
      if (ctrl_all_abort) assume (!write_aw_valid && !scrub_aw_valid);
      if (m_ref_bvalid) assume (w_done != '0 && !(aw_waiting && granted == w_pending));
    end
  end

  // PROPERTIES
  always_comb begin
    if (started && rst_n) begin
      assert (!(write_aw_grant && scrub_aw_grant));
      if (scrub_aw_grant) assert (!write_aw_valid);
      if (ctrl_all_abort) assert (!grant);
      // beats of the oldest burst without its last beat, from its owner only, never ahead of its address
      if (m_ref_wvalid) assert (w_pending != '0);
      if (m_ref_wvalid) assert (u_dut.w_owner == owner[w_ptr]);
      if (m_ref_wvalid) assert (m_ref_wlast == (beat == len[w_ptr]));
      if (write_w_take) assert (!u_dut.burst_open || u_dut.open_owner == OWNER_FRAME);
      if (scrub_w_take) assert (!u_dut.burst_open || u_dut.open_owner == OWNER_SCRUB);
      if (m_ref_wvalid && u_dut.w_owner == OWNER_FRAME) assert (m_ref_wstrb == '1 || m_ref_wstrb == '0);
      // responses go to the owner of the oldest burst without one
      if (response) assert (write_response == !owner[b_ptr] && scrub_response == owner[b_ptr]);
      if (!response) assert (!write_response && !scrub_response);
      if (warb_idle) assert (w_pending == '0);
    end
  end

  // AXI STABILITY
  logic  aw_hold;
  addr_t aw_addr_q;
  logic [7:0] aw_len_q;
  logic  w_hold;
  data_t w_data_q;
  logic [STRB_W-1:0] w_strb_q;
  logic  w_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_hold <= 1'b0;
      w_hold  <= 1'b0;
    end else begin
      aw_hold <= m_ref_awvalid && !m_ref_awready;
      w_hold  <= m_ref_wvalid && !m_ref_wready;
    end
  end

  always_ff @(posedge clk) begin
    aw_addr_q <= m_ref_awaddr;
    aw_len_q  <= m_ref_awlen;
    w_data_q  <= m_ref_wdata;
    w_strb_q  <= m_ref_wstrb;
    w_last_q  <= m_ref_wlast;
  end

  always_comb begin
    if (started && rst_n) begin
      if (aw_hold) assert (m_ref_awvalid && m_ref_awaddr == aw_addr_q && m_ref_awlen == aw_len_q);
      if (w_hold) assert (m_ref_wvalid && m_ref_wdata == w_data_q && m_ref_wstrb == w_strb_q);
      if (w_hold) assert (m_ref_wlast == w_last_q);
    end
  end
`endif

  wire unused_proof = ^{scrub_corrected, write_w_valid, scrub_w_valid, write_w_data, scrub_w_beat};

endmodule
