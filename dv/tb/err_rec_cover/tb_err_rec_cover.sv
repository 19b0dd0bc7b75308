// ============================================================================
// tb_err_rec_cover.sv : error record covers around lost record writes
// ============================================================================
module tb_err_rec_cover;
    tb_top u_top ();
endmodule
