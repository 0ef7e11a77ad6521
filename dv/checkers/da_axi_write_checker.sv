// AXI4 write-master rules on the output port.
module da_axi_write_checker #(
    parameter int unsigned ADDR_W = 40,
    parameter int unsigned DATA_W = 128,
    parameter int unsigned MAX_OUTSTANDING = 16,
    parameter int unsigned STRB_GROUP = DATA_W / 8  // bytes that share one strobe value
) (
    input logic                clk,
    input logic                rst_n,
    input logic [         3:0] awid,
    input logic [  ADDR_W-1:0] awaddr,
    input logic [         7:0] awlen,
    input logic [         2:0] awsize,
    input logic [         1:0] awburst,
    input logic                awlock,
    input logic [         3:0] awcache,
    input logic [         2:0] awprot,
    input logic [         3:0] awqos,
    input logic                awvalid,
    input logic                awready,
    input logic [  DATA_W-1:0] wdata,
    input logic [DATA_W/8-1:0] wstrb,
    input logic                wlast,
    input logic                wvalid,
    input logic                wready,
    input logic [         3:0] bid,
    input logic                bvalid,
    input logic                bready
);

  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned LEN_SLOTS = 64;  // more than any legal number of open bursts

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // BOOKKEEPING
  // An address counts as issued in the cycle it is first presented.
  logic              aw_waiting;
  logic              aw_new;
  logic              w_open;
  logic              w_start;
  int unsigned       aw_issued;
  int unsigned       w_started;
  int unsigned       responses;
  int unsigned       w_burst_index;
  int unsigned       w_beat;
  logic        [7:0] issued_len    [LEN_SLOTS];

  assign aw_new  = awvalid && !aw_waiting;
  assign w_start = wvalid && !w_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_waiting    <= 1'b0;
      w_open        <= 1'b0;
      aw_issued     <= 0;
      w_started     <= 0;
      responses     <= 0;
      w_burst_index <= 0;
      w_beat        <= 0;
    end else begin
      aw_waiting <= awvalid && !awready;
      if (aw_new) begin
        aw_issued <= aw_issued + 1;
        issued_len[aw_issued%LEN_SLOTS] <= awlen;
      end
      if (w_start) w_started <= w_started + 1;
      w_open <= (w_open || w_start) && !(wvalid && wready && wlast);
      if (wvalid && wready) begin
        if (wlast) begin
          w_beat        <= 0;
          w_burst_index <= w_burst_index + 1;
        end else begin
          w_beat <= w_beat + 1;
        end
      end
      if (bvalid && bready) responses <= responses + 1;
    end
  end

  // ADDRESS CHANNEL
  a_aw_held :
  assert property (awvalid && !awready |=> awvalid)
  else $error("awvalid dropped before awready");

  a_aw_stable :
  assert property (awvalid && !awready |=> $stable(
      {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos}
  ))
  else $error("address payload changed while waiting for awready");

  a_aw_fields :
  assert property (awvalid |-> awid == '0 && awsize == 3'($clog2(
      BEAT_BYTES
  )) && awburst == 2'b01 && awlock == 1'b0 && awcache == 4'b0011 && awprot == '0 && awqos == '0)
  else $error("fixed address field wrong");

  a_aw_aligned :
  assert property (awvalid |-> awaddr[$clog2(BEAT_BYTES)-1:0] == '0 && awlen < 8'd16)
  else $error("address 0x%0h not beat aligned or awlen %0d above 15", awaddr, awlen);

  a_aw_page :
  assert property (awvalid |-> 32'(awaddr[11:0]) + (32'(awlen) + 1) * BEAT_BYTES <= PAGE_BYTES)
  else $error("burst at 0x%0h of %0d beats crosses 4 KB", awaddr, awlen + 1);

  // DATA CHANNEL
  a_w_held :
  assert property (wvalid && !wready |=> wvalid)
  else $error("wvalid dropped before wready");

  a_w_stable :
  assert property (wvalid && !wready |=> $stable({wdata, wstrb, wlast}))
  else $error("write data changed while waiting for wready");

  a_w_after_aw :
  assert property (w_start |-> w_started < aw_issued + 32'(aw_new))
  else $error("W burst %0d started before its address", w_started);

  a_w_last :
  assert property (wvalid && wready |->
                   wlast == (w_beat == 32'(issued_len[w_burst_index%LEN_SLOTS])))
  else $error("wlast wrong on beat %0d of burst %0d", w_beat, w_burst_index);

  // Strobes come in whole groups, every byte of a group set or every byte clear
  function automatic logic strobes_grouped(input logic [DATA_W/8-1:0] strobes);
    for (int unsigned group = 0; group < DATA_W / 8 / STRB_GROUP; group++) begin
      if (strobes[group*STRB_GROUP+:STRB_GROUP] != '0 &&
          strobes[group*STRB_GROUP+:STRB_GROUP] != '1) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_w_strobes :
  assert property (wvalid |-> strobes_grouped(wstrb))
  else $error("partial strobes 0x%0h", wstrb);

  // RESPONSES AND OUTSTANDING WRITES
  a_outstanding_bound :
  assert property (aw_issued - responses <= MAX_OUTSTANDING)
  else $error("%0d bursts outstanding", aw_issued - responses);

  a_response_expected :
  assert property (bvalid && bready |-> responses < w_burst_index)
  else $error("B response with no completed burst");

  a_response_id :
  assert property (bvalid |-> bid == '0)
  else $error("B response with ID %0d, only ID 0 is issued", bid);

endmodule

bind da_out da_axi_write_checker #(
    .ADDR_W         (da_out_pkg::ADDR_W),
    .DATA_W         (da_out_pkg::DATA_W),
    .MAX_OUTSTANDING(da_out_pkg::MAX_OUTSTANDING)
) u_axi_write_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .awid   (m_out_awid),
    .awaddr (m_out_awaddr),
    .awlen  (m_out_awlen),
    .awsize (m_out_awsize),
    .awburst(m_out_awburst),
    .awlock (m_out_awlock),
    .awcache(m_out_awcache),
    .awprot (m_out_awprot),
    .awqos  (m_out_awqos),
    .awvalid(m_out_awvalid),
    .awready(m_out_awready),
    .wdata  (m_out_wdata),
    .wstrb  (m_out_wstrb),
    .wlast  (m_out_wlast),
    .wvalid (m_out_wvalid),
    .wready (m_out_wready),
    .bid    (m_out_bid),
    .bvalid (m_out_bvalid),
    .bready (m_out_bready)
);

// Final bursts of the output master answered before their frame-done pulse.
module da_axi_frame_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       ctrl_all_abort,
    input logic [2:0] burst_valid,
    input logic [2:0] burst_ready,
    input logic [2:0] burst_final,      // last burst of its plane in the frame
    input logic       frame_end_valid,
    input logic       frame_end_ir,     // the frame writes an IR plane
    input logic       m_out_bvalid,
    input logic       m_out_bready,
    input logic       out_ctrl_frame_done
);

  localparam int PLANES = 3;
  localparam int PLANE_IR = 2;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // RESPONSES IN ISSUE ORDER
  // Every issued burst keeps its final flags per plane until its response,
  // and each plane counts the final responses since the last abort. Frames
  // that write an IR plane also count their IR final among the done frames.
  logic [2:0] issued[$];
  logic       frame_ir[$];
  logic       response;
  int unsigned answered[PLANES];
  int unsigned dones;
  int unsigned ir_dones;
  logic        done_needs_ir;

  assign response = m_out_bvalid && m_out_bready;
  assign done_needs_ir = frame_ir.size() != 0 && frame_ir[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued.delete();
      frame_ir.delete();
      for (int plane = 0; plane < PLANES; plane++) answered[plane] <= 0;
      dones    <= 0;
      ir_dones <= 0;
    end else begin
      if (response && issued.size() != 0) begin
        for (int plane = 0; plane < PLANES; plane++) begin
          if (issued[0][plane] && !ctrl_all_abort) answered[plane] <= answered[plane] + 1;
        end
        void'(issued.pop_front());
      end
      for (int plane = 0; plane < PLANES; plane++) begin
        if (burst_valid[plane] && burst_ready[plane]) begin
          issued.push_back(burst_final[plane] ? 3'(1 << plane) : 3'b000);
        end
      end
      if (ctrl_all_abort) begin
        for (int plane = 0; plane < PLANES; plane++) answered[plane] <= 0;
        dones    <= 0;
        ir_dones <= 0;
        frame_ir.delete();
      end else begin
        if (out_ctrl_frame_done) begin
          dones <= dones + 1;
          if (done_needs_ir) ir_dones <= ir_dones + 1;
        end
        if (out_ctrl_frame_done && frame_ir.size() != 0) void'(frame_ir.pop_front());
        if (frame_end_valid) frame_ir.push_back(frame_end_ir);
      end
    end
  end

  a_response_owed :
  assert property (response |-> issued.size() != 0)
  else $error("write response with no burst issued");

  a_done_after_responses :
  assert property (out_ctrl_frame_done && !ctrl_all_abort |->
                   dones < answered[0] && dones < answered[1] &&
                   (!done_needs_ir || ir_dones < answered[PLANE_IR]))
  else $error("frame done before the final bursts of its planes were answered");

  a_done_of_ended_frame :
  assert property (out_ctrl_frame_done && !ctrl_all_abort |-> frame_ir.size() != 0)
  else $error("frame done for a frame whose last beat never entered");

  a_no_done_in_abort :
  assert property (ctrl_all_abort && $past(ctrl_all_abort) |-> !out_ctrl_frame_done)
  else $error("frame done after the first cycle of an abort");

endmodule

bind da_out_axi da_axi_frame_checker u_axi_frame_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctrl_all_abort     (ctrl_all_abort),
    .burst_valid        (burst_valid),
    .burst_ready        (burst_ready),
    .burst_final        ({burst[2].frame_last, burst[1].frame_last, burst[0].frame_last}),
    .frame_end_valid    (frame_end_valid),
    .frame_end_ir       (frame_end_ir),
    .m_out_bvalid       (m_out_bvalid),
    .m_out_bready       (m_out_bready),
    .out_ctrl_frame_done(out_ctrl_frame_done)
);
