// ============================================================================
// tb_top_desc_reuse.sv : descriptor entries rewritten as soon as released
// ============================================================================
module tb_top_desc_reuse;
    tb_top u_top ();

    tb_desc_mon u_desc_mon (
        .clk         (u_top.clk),
        .rst_n       (u_top.rst_n),
        .lite_awvalid(u_top.s_axil_awvalid),
        .lite_awready(u_top.s_axil_awready),
        .lite_awaddr (u_top.s_axil_awaddr),
        .lite_wvalid (u_top.s_axil_wvalid),
        .lite_wready (u_top.s_axil_wready),
        .lite_wdata  (u_top.s_axil_wdata),
        .lite_bvalid (u_top.s_axil_bvalid),
        .lite_bready (u_top.s_axil_bready),
        .lite_arvalid(u_top.s_axil_arvalid),
        .lite_arready(u_top.s_axil_arready),
        .lite_araddr (u_top.s_axil_araddr),
        .lite_rvalid (u_top.s_axil_rvalid),
        .lite_rready (u_top.s_axil_rready),
        .lite_rdata  (u_top.s_axil_rdata),
        .arvalid     (u_top.m_axi_arvalid),
        .arready     (u_top.m_axi_arready),
        .arid        (u_top.m_axi_arid),
        .araddr      (u_top.m_axi_araddr)
    );
endmodule
