// ============================================================================
// tb_err_flush_admit.sv : a flush while descriptors are being read
// ============================================================================
module tb_err_flush_admit;
    tb_top u_top ();
endmodule
