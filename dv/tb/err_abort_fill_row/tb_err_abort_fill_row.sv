// ============================================================================
// tb_err_abort_fill_row.sv : RE abort with a tile row written in part
// ============================================================================
module tb_err_abort_fill_row;
    tb_top u_top ();
endmodule
