// ============================================================================
// tb_top_abort_order.sv : RE abort with a stored record still open
// ============================================================================
`include "lv_defs.vh"

module tb_top_abort_order;
    tb_top u_top ();

    // ------------------------------------------------------------------------
    // Order under test
    // ------------------------------------------------------------------------
    // At the engine's flush the record reader is still inside the body of an
    // MB record it stored before the abort. The test fails when no abort
    // reaches this order, because it would then show nothing.
    localparam logic [2:0] MODE_DISCARD = 3'd4;
    localparam logic [1:0] PHASE_BODY = 2'd1;

    int orders = 0;

    always @(posedge u_top.clk) begin
        if (u_top.u_dut.u_core.g_re[0].u_engine.flush_reg
                && (u_top.u_dut.u_core.g_re[0].u_engine.u_rec_rd.mode_reg == MODE_DISCARD)
                && (u_top.u_dut.u_core.g_re[0].u_engine.u_rec_rd.phase_reg == PHASE_BODY)
                && u_top.u_dut.u_core.g_re[0].u_engine.u_rec_rd.rec_store_reg
                && (u_top.u_dut.u_core.g_re[0].u_engine.u_rec_rd.rec_type_reg == `LV_REC_MB)) begin
            orders <= orders + 1;
            $display("[%0d] flush inside a stored MB record", u_top.cycles);
        end
    end

    final begin
        $display("ABORT_ORDER flushes inside a stored MB record: %0d", orders);
        if (orders == 0) $error("no abort reached a flush inside a stored MB record");
    end
endmodule
