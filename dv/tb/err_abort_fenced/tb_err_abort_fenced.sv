// ============================================================================
// tb_err_abort_fenced.sv : abort fill of a picture that the other engine reads
// ============================================================================
module tb_err_abort_fenced;
    tb_top u_top ();
endmodule
