// ============================================================================
// tb_err_trunc_cabac_sweep.sv : top-level test of CABAC slices cut across dense residual
// ============================================================================
module tb_err_trunc_cabac_sweep;
    tb_top u_top ();
endmodule
