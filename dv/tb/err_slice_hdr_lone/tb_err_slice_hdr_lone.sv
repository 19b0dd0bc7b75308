// ============================================================================
// tb_err_slice_hdr_lone.sv : slice dropped for its header against one missing
// ============================================================================
module tb_err_slice_hdr_lone;
    tb_top u_top ();
endmodule
