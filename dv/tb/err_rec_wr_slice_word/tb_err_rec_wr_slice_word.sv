// ============================================================================
// tb_err_rec_wr_slice_word.sv : lost picture record over a short slice word
// ============================================================================
module tb_err_rec_wr_slice_word;
    tb_top u_top ();
endmodule
