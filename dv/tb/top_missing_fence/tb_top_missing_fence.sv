// ============================================================================
// tb_top_missing_fence.sv : concealed pictures read under a fence
// ============================================================================
module tb_top_missing_fence;
    tb_top u_top ();

    tb_fence_mon u_fence (
        .clk    (u_top.clk),
        .arvalid(u_top.m_axi_arvalid),
        .arready(u_top.m_axi_arready),
        .araddr (u_top.m_axi_araddr),
        .arlen  (u_top.m_axi_arlen),
        .awvalid(u_top.m_axi_awvalid),
        .awready(u_top.m_axi_awready),
        .awaddr (u_top.m_axi_awaddr),
        .awlen  (u_top.m_axi_awlen),
        .awid   (u_top.m_axi_awid),
        .bvalid (u_top.m_axi_bvalid),
        .bready (u_top.m_axi_bready),
        .bid    (u_top.m_axi_bid)
    );
endmodule
