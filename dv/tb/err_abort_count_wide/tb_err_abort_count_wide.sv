// ============================================================================
// tb_err_abort_count_wide.sv : RE abort counts of a 5x3 MB picture
// ============================================================================
module tb_err_abort_count_wide;
    tb_top u_top ();
endmodule
