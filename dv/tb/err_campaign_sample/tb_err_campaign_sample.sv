// ============================================================================
// tb_err_campaign_sample.sv : the first corruptions of the campaign
// ============================================================================
`include "lv_defs.vh"

module tb_err_campaign_sample;
    tb_top u_top ();

    lv_write_bounds_chk u_bounds (
        .clk           (u_top.clk),
        .rst_n         (u_top.rst_n),
        .s_axil_awvalid(u_top.s_axil_awvalid),
        .s_axil_awready(u_top.s_axil_awready),
        .s_axil_awaddr (u_top.s_axil_awaddr),
        .s_axil_wvalid (u_top.s_axil_wvalid),
        .s_axil_wready (u_top.s_axil_wready),
        .s_axil_wdata  (u_top.s_axil_wdata),
        .m_axi_arvalid (u_top.m_axi_arvalid),
        .m_axi_arready (u_top.m_axi_arready),
        .m_axi_arid    (u_top.m_axi_arid),
        .m_axi_araddr  (u_top.m_axi_araddr),
        .m_axi_arlen   (u_top.m_axi_arlen),
        .m_axi_rvalid  (u_top.m_axi_rvalid),
        .m_axi_rready  (u_top.m_axi_rready),
        .m_axi_rid     (u_top.m_axi_rid),
        .m_axi_rdata   (u_top.m_axi_rdata),
        .m_axi_rresp   (u_top.m_axi_rresp),
        .m_axi_awvalid (u_top.m_axi_awvalid),
        .m_axi_awready (u_top.m_axi_awready),
        .m_axi_awid    (u_top.m_axi_awid),
        .m_axi_awaddr  (u_top.m_axi_awaddr),
        .m_axi_awlen   (u_top.m_axi_awlen),
        .m_axi_wvalid  (u_top.m_axi_wvalid),
        .m_axi_wready  (u_top.m_axi_wready),
        .m_axi_wdata   (u_top.m_axi_wdata),
        .m_axi_wstrb   (u_top.m_axi_wstrb),
        .ed_desc_wr_en  (u_top.g_full.u_dut.u_core.ed_desc_wr_en),
        .ed_desc_wr_beat(u_top.g_full.u_dut.u_core.ed_desc_wr_beat)
    );

    tb_copy_check u_copies (
        .clk    (u_top.clk),
        .awvalid(u_top.m_axi_awvalid),
        .awready(u_top.m_axi_awready),
        .awaddr (u_top.m_axi_awaddr),
        .awid   (u_top.m_axi_awid)
    );
endmodule
