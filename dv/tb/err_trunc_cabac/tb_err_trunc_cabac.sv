// ============================================================================
// tb_err_trunc_cabac.sv : top-level test of a CABAC slice cut mid-MB
// ============================================================================
module tb_err_trunc_cabac;
    tb_top u_top ();
endmodule
