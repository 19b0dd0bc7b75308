// ============================================================================
// tb_err_rec_cqm.sv : record read errors with per-picture scaling lists
// ============================================================================
module tb_err_rec_cqm;
    tb_top u_top ();
endmodule
