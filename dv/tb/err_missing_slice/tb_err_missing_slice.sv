// ============================================================================
// tb_err_missing_slice.sv : top-level test of a missing slice
// ============================================================================
module tb_err_missing_slice;
    tb_top u_top ();
endmodule
