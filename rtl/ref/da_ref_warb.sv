// Write arbiter: whole frame and scrub bursts at AW, their W beats in address order, B routed back.
module da_ref_warb
  import da_pkg::*;
  import da_ref_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctrl_all_abort,

    // FRAME BURSTS
    input  logic   write_aw_valid,
    input  burst_t write_aw,
    output logic   write_aw_grant,
    input  logic   write_w_valid,
    input  data_t  write_w_data,
    output logic   write_w_take,
    output logic   write_response,

    // SCRUB BURSTS
    input  logic        scrub_aw_valid,
    input  burst_t      scrub_aw,
    output logic        scrub_aw_grant,
    input  logic        scrub_w_valid,
    input  scrub_beat_t scrub_w_beat,
    output logic        scrub_w_take,
    output logic        scrub_response,

    // WRITE ADDRESS
    output addr_t       m_ref_awaddr,
    output logic  [7:0] m_ref_awlen,
    output logic        m_ref_awvalid,
    input  logic        m_ref_awready,

    // WRITE DATA
    output data_t              m_ref_wdata,
    output logic  [STRB_W-1:0] m_ref_wstrb,
    output logic               m_ref_wlast,
    output logic               m_ref_wvalid,
    input  logic               m_ref_wready,

    // WRITE RESPONSE
    input  logic m_ref_bvalid,
    output logic m_ref_bready,

    // EVENTS
    output event_count_t scrub_corrected,
    output logic         warb_idle
);

  localparam int unsigned WORD_BYTES = REF_W / 8;

  typedef struct packed {
    owner_e     owner;
    burst_len_t len;
  } job_t;

  logic aw_free;
  job_t job_in;
  logic job_push;  // the grant, one cycle later
  job_t job_next;
  logic job_valid;
  job_t job;
  logic response;
  logic response_owner;
  logic beat_ready;
  logic beat_load;
  logic beat_last;
  logic source_valid;
  owner_e beat_owner;
  owner_e open_owner;
  owner_e w_owner;
  logic burst_open;
  burst_len_t beats_left;
  logic [STRB_W-1:0] scrub_strb;
  event_count_t beat_corrected;

  /* verilator lint_off UNUSEDSIGNAL */
  logic job_in_ready;  // the outstanding limits of both owners keep the queues from filling
  logic order_in_ready;
  logic order_valid;
  owner_e aw_owner;  // for the bound checker
  logic [$clog2(WRITE_ORDER_MAX+1)-1:0] job_count;
  logic [$clog2(WRITE_ORDER_MAX+1)-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ADDRESS ARBITER
  // Frame bursts win. A frame burst is queued at most once per 16 beats of the
  // denoiser, so the scrub bursts still find free cycles.
  assign aw_free = !m_ref_awvalid || m_ref_awready;
  assign write_aw_grant = write_aw_valid && aw_free && !ctrl_all_abort;
  assign scrub_aw_grant = scrub_aw_valid && aw_free && !write_aw_valid && !ctrl_all_abort;

  assign job_in.owner = write_aw_valid ? OWNER_FRAME : OWNER_SCRUB;
  assign job_in.len = write_aw_valid ? write_aw.len : scrub_aw.len;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_ref_awvalid <= 1'b0;
    end else if (write_aw_grant || scrub_aw_grant) begin
      m_ref_awvalid <= 1'b1;
    end else if (m_ref_awready) begin
      m_ref_awvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (write_aw_grant || scrub_aw_grant) begin
      m_ref_awaddr <= write_aw_valid ? write_aw.addr : scrub_aw.addr;
      m_ref_awlen  <= 8'(job_in.len);
      aw_owner     <= job_in.owner;
    end
  end

  // W ORDER AND B ORDER
  // Both queues take every issued burst and are kept through an abort, because
  // the issued bursts still complete. They are written a cycle after the grant,
  // which keeps awready off their data pins. The first W beat and the first B
  // response of a burst come later than that.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_push <= 1'b0;
    end else begin
      job_push <= write_aw_grant || scrub_aw_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (write_aw_grant || scrub_aw_grant) job_next <= job_in;
  end

  da_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(WRITE_ORDER_MAX)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (job_push),
      .in_ready (job_in_ready),
      .in_data  (job_next),
      .out_valid(job_valid),
      .out_ready(beat_load && !burst_open),
      .out_data (job),
      .count    (job_count)
  );

  da_fifo #(
      .WIDTH(1),
      .DEPTH(WRITE_ORDER_MAX)
  ) u_responses (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (job_push),
      .in_ready (order_in_ready),
      .in_data  (job_next.owner),
      .out_valid(order_valid),
      .out_ready(response),
      .out_data (response_owner),
      .count    (order_count)
  );

  // WRITE DATA
  // The first beat of a burst is loaded no earlier than the cycle after its
  // address, and beats never wait for awready. During an abort the rest of
  // every issued burst goes out with zero strobes.
  assign beat_owner   = burst_open ? open_owner : job.owner;
  assign source_valid = (beat_owner == OWNER_SCRUB) ? scrub_w_valid : write_w_valid;
  assign beat_last    = burst_open ? (beats_left == '0) : (job.len == '0);
  assign beat_ready   = (burst_open || job_valid) && (ctrl_all_abort || source_valid);
  assign beat_load    = beat_ready && (!m_ref_wvalid || m_ref_wready);
  assign write_w_take = beat_load && !ctrl_all_abort && (beat_owner == OWNER_FRAME);
  assign scrub_w_take = beat_load && !ctrl_all_abort && (beat_owner == OWNER_SCRUB);

  for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : gen_strobe
    assign scrub_strb[word*WORD_BYTES+:WORD_BYTES] = {WORD_BYTES{scrub_w_beat.corrected[word]}};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_ref_wvalid <= 1'b0;
      burst_open   <= 1'b0;
      beats_left   <= '0;
      open_owner   <= OWNER_FRAME;
    end else if (beat_load) begin
      m_ref_wvalid <= 1'b1;
      burst_open   <= !beat_last;
      beats_left   <= burst_open ? beats_left - 1'b1 : job.len - 1'b1;
      open_owner   <= beat_owner;
    end else if (m_ref_wready) begin
      m_ref_wvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_load) begin
      w_owner <= beat_owner;
      if (ctrl_all_abort) begin
        m_ref_wdata <= '0;
        m_ref_wstrb <= '0;
      end else if (beat_owner == OWNER_SCRUB) begin
        m_ref_wdata <= scrub_w_beat.data;
        m_ref_wstrb <= scrub_strb;
      end else begin
        m_ref_wdata <= write_w_data;
        m_ref_wstrb <= '1;
      end
      m_ref_wlast <= beat_last;
    end
  end

  // CORRECTED WORDS SENT
  always_comb begin
    beat_corrected = '0;
    for (int unsigned word = 0; word < WORDS_PER_BEAT; word++) begin
      beat_corrected += event_count_t'(m_ref_wstrb[word*WORD_BYTES]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_corrected <= '0;
    end else if (m_ref_wvalid && m_ref_wready && (w_owner == OWNER_SCRUB) && !ctrl_all_abort) begin
      scrub_corrected <= beat_corrected;
    end else begin
      scrub_corrected <= '0;
    end
  end

  // RESPONSES
  assign response       = m_ref_bvalid && m_ref_bready;
  assign write_response = response && (response_owner == OWNER_FRAME);
  assign scrub_response = response && (response_owner == OWNER_SCRUB);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_ref_bready <= 1'b0;
    end else begin
      m_ref_bready <= 1'b1;
    end
  end

  assign warb_idle = !m_ref_awvalid && !m_ref_wvalid && !job_push && !job_valid && !burst_open;

endmodule
