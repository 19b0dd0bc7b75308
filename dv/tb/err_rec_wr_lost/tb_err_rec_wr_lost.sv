// ============================================================================
// tb_err_rec_wr_lost.sv : lost picture record write, then intact pictures
// ============================================================================
module tb_err_rec_wr_lost;
    tb_top u_top ();
endmodule
