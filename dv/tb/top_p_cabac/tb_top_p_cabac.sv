// ============================================================================
// tb_top_p_cabac.sv : top-level test on CABAC I and P pictures
// ============================================================================
module tb_top_p_cabac;
    tb_top u_top ();
endmodule
