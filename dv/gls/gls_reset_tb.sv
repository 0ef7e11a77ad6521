// Reset of the synthesized netlist from an unknown start state.
`timescale 1ns / 1ps
module gls_reset_tb;

  localparam int unsigned ID_W = 4;
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned DATA_W = 128;
  localparam int unsigned APB_ADDR_W = 17;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned CHECK_CYCLES = 200;

  logic clk = 1'b0;
  logic rst_n;

  // INPUTS HELD IDLE
  logic [31:0] s_axis_tdata = '0;
  logic [3:0] s_axis_tuser = '0;
  logic s_axis_tlast = 1'b0;
  logic s_axis_tvalid = 1'b0;
  logic m_out_awready = 1'b1;
  logic m_out_wready = 1'b1;
  logic [ID_W-1:0] m_out_bid = '0;
  logic [1:0] m_out_bresp = '0;
  logic m_out_bvalid = 1'b0;
  logic m_ref_awready = 1'b1;
  logic m_ref_wready = 1'b1;
  logic [ID_W-1:0] m_ref_bid = '0;
  logic [1:0] m_ref_bresp = '0;
  logic m_ref_bvalid = 1'b0;
  logic m_ref_arready = 1'b1;
  logic [ID_W-1:0] m_ref_rid = '0;
  logic [DATA_W-1:0] m_ref_rdata = '0;
  logic [1:0] m_ref_rresp = '0;
  logic m_ref_rlast = 1'b0;
  logic m_ref_rvalid = 1'b0;
  logic [APB_ADDR_W-1:0] apb_paddr = '0;
  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [31:0] apb_pwdata = '0;
  logic [3:0] apb_pstrb = '0;
  logic [2:0] apb_pprot = '0;

  // OUTPUTS
  logic s_axis_tready;
  logic [ID_W-1:0] m_out_awid;
  logic [ADDR_W-1:0] m_out_awaddr;
  logic [7:0] m_out_awlen;
  logic [2:0] m_out_awsize;
  logic [1:0] m_out_awburst;
  logic m_out_awlock;
  logic [3:0] m_out_awcache;
  logic [2:0] m_out_awprot;
  logic [3:0] m_out_awqos;
  logic m_out_awvalid;
  logic [DATA_W-1:0] m_out_wdata;
  logic [DATA_W/8-1:0] m_out_wstrb;
  logic m_out_wlast;
  logic m_out_wvalid;
  logic m_out_bready;
  logic [ID_W-1:0] m_ref_awid;
  logic [ADDR_W-1:0] m_ref_awaddr;
  logic [7:0] m_ref_awlen;
  logic [2:0] m_ref_awsize;
  logic [1:0] m_ref_awburst;
  logic m_ref_awlock;
  logic [3:0] m_ref_awcache;
  logic [2:0] m_ref_awprot;
  logic [3:0] m_ref_awqos;
  logic m_ref_awvalid;
  logic [DATA_W-1:0] m_ref_wdata;
  logic [DATA_W/8-1:0] m_ref_wstrb;
  logic m_ref_wlast;
  logic m_ref_wvalid;
  logic m_ref_bready;
  logic [ID_W-1:0] m_ref_arid;
  logic [ADDR_W-1:0] m_ref_araddr;
  logic [7:0] m_ref_arlen;
  logic [2:0] m_ref_arsize;
  logic [1:0] m_ref_arburst;
  logic m_ref_arlock;
  logic [3:0] m_ref_arcache;
  logic [2:0] m_ref_arprot;
  logic [3:0] m_ref_arqos;
  logic m_ref_arvalid;
  logic m_ref_rready;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  logic [11:0] controls;

  da_top u_dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tdata (s_axis_tdata),
    .s_axis_tuser (s_axis_tuser),
    .s_axis_tlast (s_axis_tlast),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .m_out_awid   (m_out_awid),
    .m_out_awaddr (m_out_awaddr),
    .m_out_awlen  (m_out_awlen),
    .m_out_awsize (m_out_awsize),
    .m_out_awburst(m_out_awburst),
    .m_out_awlock (m_out_awlock),
    .m_out_awcache(m_out_awcache),
    .m_out_awprot (m_out_awprot),
    .m_out_awqos  (m_out_awqos),
    .m_out_awvalid(m_out_awvalid),
    .m_out_awready(m_out_awready),
    .m_out_wdata  (m_out_wdata),
    .m_out_wstrb  (m_out_wstrb),
    .m_out_wlast  (m_out_wlast),
    .m_out_wvalid (m_out_wvalid),
    .m_out_wready (m_out_wready),
    .m_out_bid    (m_out_bid),
    .m_out_bresp  (m_out_bresp),
    .m_out_bvalid (m_out_bvalid),
    .m_out_bready (m_out_bready),
    .m_ref_awid   (m_ref_awid),
    .m_ref_awaddr (m_ref_awaddr),
    .m_ref_awlen  (m_ref_awlen),
    .m_ref_awsize (m_ref_awsize),
    .m_ref_awburst(m_ref_awburst),
    .m_ref_awlock (m_ref_awlock),
    .m_ref_awcache(m_ref_awcache),
    .m_ref_awprot (m_ref_awprot),
    .m_ref_awqos  (m_ref_awqos),
    .m_ref_awvalid(m_ref_awvalid),
    .m_ref_awready(m_ref_awready),
    .m_ref_wdata  (m_ref_wdata),
    .m_ref_wstrb  (m_ref_wstrb),
    .m_ref_wlast  (m_ref_wlast),
    .m_ref_wvalid (m_ref_wvalid),
    .m_ref_wready (m_ref_wready),
    .m_ref_bid    (m_ref_bid),
    .m_ref_bresp  (m_ref_bresp),
    .m_ref_bvalid (m_ref_bvalid),
    .m_ref_bready (m_ref_bready),
    .m_ref_arid   (m_ref_arid),
    .m_ref_araddr (m_ref_araddr),
    .m_ref_arlen  (m_ref_arlen),
    .m_ref_arsize (m_ref_arsize),
    .m_ref_arburst(m_ref_arburst),
    .m_ref_arlock (m_ref_arlock),
    .m_ref_arcache(m_ref_arcache),
    .m_ref_arprot (m_ref_arprot),
    .m_ref_arqos  (m_ref_arqos),
    .m_ref_arvalid(m_ref_arvalid),
    .m_ref_arready(m_ref_arready),
    .m_ref_rid    (m_ref_rid),
    .m_ref_rdata  (m_ref_rdata),
    .m_ref_rresp  (m_ref_rresp),
    .m_ref_rlast  (m_ref_rlast),
    .m_ref_rvalid (m_ref_rvalid),
    .m_ref_rready (m_ref_rready),
    .apb_paddr    (apb_paddr),
    .apb_psel     (apb_psel),
    .apb_penable  (apb_penable),
    .apb_pwrite   (apb_pwrite),
    .apb_pwdata   (apb_pwdata),
    .apb_pstrb    (apb_pstrb),
    .apb_pprot    (apb_pprot),
    .apb_prdata   (apb_prdata),
    .apb_pready   (apb_pready),
    .apb_pslverr  (apb_pslverr),
    .irq          (irq)
  );

  assign controls = {
    s_axis_tready,
    m_out_awvalid,
    m_out_wvalid,
    m_out_bready,
    m_ref_awvalid,
    m_ref_wvalid,
    m_ref_bready,
    m_ref_arvalid,
    m_ref_rready,
    apb_pready,
    apb_pslverr,
    irq
  };

  always #0.833 clk = ~clk;

  // RESET, THEN EVERY CONTROL OUTPUT KNOWN ON EVERY CYCLE
  int unsigned unknown_cycles = 0;

  initial begin
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("reset released at %0t, controls %b", $time, controls);
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      if ($isunknown(controls)) begin
        if (unknown_cycles == 0) $display("first unknown control at %0t: %b", $time, controls);
        unknown_cycles++;
      end
    end
    $display("write data unknown after reset (data registers have no reset): %0d", $isunknown(m_out_wdata));
    if (unknown_cycles != 0) begin
      $error("FAIL reset: control outputs unknown on %0d of %0d cycles after reset", unknown_cycles,
             CHECK_CYCLES);
    end else begin
      $display("PASS reset: control outputs known on all %0d cycles after reset, %b", CHECK_CYCLES,
               controls);
    end
    $finish;
  end

endmodule
