// ============================================================================
// tb_top_i_cavlc.sv : top-level test on CAVLC I pictures, interrupt driven
// ============================================================================
module tb_top_i_cavlc;
    tb_top u_top ();
endmodule
