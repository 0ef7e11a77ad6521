// Protocol checkers on the reference master of the top level.
// Scrub writes strobe whole reference words, and up to 8 of them join the
// frame's 16 outstanding bursts.
bind da_top da_axi_write_checker #(
    .ADDR_W         (AXI_ADDR_W),
    .DATA_W         (AXI_DATA_W),
    .MAX_OUTSTANDING(24),
    .STRB_GROUP     (4)
) u_ref_write_checker (
    .clk    (clk),
    .rst_n  (rst_sync_n),
    .awid   (m_ref_awid),
    .awaddr (m_ref_awaddr),
    .awlen  (m_ref_awlen),
    .awsize (m_ref_awsize),
    .awburst(m_ref_awburst),
    .awlock (m_ref_awlock),
    .awcache(m_ref_awcache),
    .awprot (m_ref_awprot),
    .awqos  (m_ref_awqos),
    .awvalid(m_ref_awvalid),
    .awready(m_ref_awready),
    .wdata  (m_ref_wdata),
    .wstrb  (m_ref_wstrb),
    .wlast  (m_ref_wlast),
    .wvalid (m_ref_wvalid),
    .wready (m_ref_wready),
    .bid    (m_ref_bid),
    .bvalid (m_ref_bvalid),
    .bready (m_ref_bready)
);

bind da_top da_axi_read_checker #(
    .ADDR_W(AXI_ADDR_W),
    .DATA_W(AXI_DATA_W)
) u_ref_read_checker (
    .clk    (clk),
    .rst_n  (rst_sync_n),
    .arid   (m_ref_arid),
    .araddr (m_ref_araddr),
    .arlen  (m_ref_arlen),
    .arsize (m_ref_arsize),
    .arburst(m_ref_arburst),
    .arlock (m_ref_arlock),
    .arcache(m_ref_arcache),
    .arprot (m_ref_arprot),
    .arqos  (m_ref_arqos),
    .arvalid(m_ref_arvalid),
    .arready(m_ref_arready),
    .rvalid (m_ref_rvalid),
    .rready (m_ref_rready),
    .rlast  (m_ref_rlast)
);
