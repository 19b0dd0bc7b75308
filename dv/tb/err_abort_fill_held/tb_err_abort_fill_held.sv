// ============================================================================
// tb_err_abort_fill_held.sv : RE abort in mid-picture with write responses held
// ============================================================================
module tb_err_abort_fill_held;
    tb_top u_top ();
endmodule
