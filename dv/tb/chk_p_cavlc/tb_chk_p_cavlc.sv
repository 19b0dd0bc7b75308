// ============================================================================
// tb_chk_p_cavlc.sv : top_p_cavlc with every bound checker
// ============================================================================
module tb_chk_p_cavlc;
    tb_top u_top ();
endmodule
