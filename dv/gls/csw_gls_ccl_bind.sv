bind tb_ccl csw_gls_monitor u_gls_monitor (
    .clk(clk),
    .rst_n(rst_n),
    .m_axi_arvalid(dut.m_axi_arvalid),
    .m_axi_rready(dut.m_axi_rready),
    .m_axi_awvalid(dut.m_axi_awvalid),
    .m_axi_wvalid(dut.m_axi_wvalid),
    .m_axi_bready(dut.m_axi_bready),
    .s_axil_awready(dut.s_axil_awready),
    .s_axil_wready(dut.s_axil_wready),
    .s_axil_bvalid(dut.s_axil_bvalid),
    .s_axil_arready(dut.s_axil_arready),
    .s_axil_rvalid(dut.s_axil_rvalid),
    .irq(dut.irq)
);
