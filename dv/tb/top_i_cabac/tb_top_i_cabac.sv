// ============================================================================
// tb_top_i_cabac.sv : top-level test on CABAC I pictures
// ============================================================================
module tb_top_i_cabac;
    tb_top u_top ();
endmodule
