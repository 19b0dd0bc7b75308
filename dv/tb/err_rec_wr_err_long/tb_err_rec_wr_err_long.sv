// ============================================================================
// tb_err_rec_wr_err_long.sv : lost picture record over an error word of length 407
// ============================================================================
module tb_err_rec_wr_err_long;
    tb_top u_top ();
endmodule
