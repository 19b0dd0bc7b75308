// ============================================================================
// tb_top_buffer_reuse.sv : top-level test of output buffers reused in flight
// ============================================================================
module tb_top_buffer_reuse;
    tb_top u_top ();

    localparam int IW = `LV_AXI_ID_W;

    // ------------------------------------------------------------------------
    // One buffer written by both REs
    // ------------------------------------------------------------------------
    // Each buffer of this test is written by several pictures of its own
    // context, and buffers are 4,096-byte aligned and never shared between
    // contexts. A page that both REs write back to therefore shows a buffer
    // reused by a picture on the other RE. The test owes one error until that
    // is seen.
    bit [1:0] writers [longint];
    int       shared = 0;

    initial u_top.errors = u_top.errors + 1;

    always @(posedge u_top.clk) begin
        if (u_top.rst_n && u_top.m_axi_awvalid && u_top.m_axi_awready &&
            (u_top.m_axi_awid[IW-1:2] == `LV_WID_WB0 ||
             u_top.m_axi_awid[IW-1:2] == `LV_WID_WB0 + 4'd1)) begin
            longint page;
            int     engine;
            page = longint'(u_top.m_axi_awaddr) >> 12;
            engine = int'(u_top.m_axi_awid[IW-1:2] - `LV_WID_WB0);
            if (!writers.exists(page)) writers[page] = 2'b00;
            writers[page][engine] = 1'b1;
            if (writers[page] == 2'b11) begin
                shared = shared + 1;
                if (shared == 1) begin
                    $display("buffer_reuse: page %h written by both REs at cycle %0d",
                             page << 12, u_top.cycles);
                    u_top.errors = u_top.errors - 1;
                    u_top.checks = u_top.checks + 1;
                end
            end
        end
    end

    final begin
        if (shared == 0) $display("buffer_reuse: no buffer was written by both REs");
    end
endmodule
