// ============================================================================
// tb_err_hostile_hold.sv : hostile pictures holding both engines
// ============================================================================
module tb_err_hostile_hold;
    tb_top u_top ();

    tb_ring_wait_mon u_ring_wait (
        .clk    (u_top.clk),
        .rst_n  (u_top.rst_n),
        .arvalid(u_top.m_axi_arvalid),
        .arready(u_top.m_axi_arready),
        .arid   (u_top.m_axi_arid),
        .araddr (u_top.m_axi_araddr),
        .awvalid(u_top.m_axi_awvalid),
        .awready(u_top.m_axi_awready),
        .awid   (u_top.m_axi_awid),
        .awaddr (u_top.m_axi_awaddr),
        .awlen  (u_top.m_axi_awlen),
        .wvalid (u_top.m_axi_wvalid),
        .wready (u_top.m_axi_wready),
        .wstrb  (u_top.m_axi_wstrb)
    );
endmodule
