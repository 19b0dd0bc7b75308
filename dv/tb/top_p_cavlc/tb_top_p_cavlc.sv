// ============================================================================
// tb_top_p_cavlc.sv : top-level test on CAVLC I and P pictures
// ============================================================================
module tb_top_p_cavlc;
    tb_top u_top ();
endmodule
