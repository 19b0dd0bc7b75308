// ============================================================================
// tb_top_rc.sv : top-level test of the compressed reference copy
// ============================================================================
module tb_top_rc;
    tb_top u_top ();
endmodule
