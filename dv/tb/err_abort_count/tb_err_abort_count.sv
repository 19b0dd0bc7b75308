// ============================================================================
// tb_err_abort_count.sv : RE abort counts of a one-MB-wide picture
// ============================================================================
module tb_err_abort_count;
    tb_top u_top ();
endmodule
