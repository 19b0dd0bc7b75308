// ============================================================================
// tb_err_rec_wr_err_word.sv : lost picture record over a one-word error record
// ============================================================================
module tb_err_rec_wr_err_word;
    tb_top u_top ();
endmodule
