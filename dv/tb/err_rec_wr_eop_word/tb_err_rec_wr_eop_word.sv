// ============================================================================
// tb_err_rec_wr_eop_word.sv : lost picture record over an older end-of-picture word
// ============================================================================
module tb_err_rec_wr_eop_word;
    tb_top u_top ();
endmodule
