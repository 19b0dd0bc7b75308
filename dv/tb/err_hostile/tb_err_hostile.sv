// ============================================================================
// tb_err_hostile.sv : top-level test of a hostile context beside an intact one
// ============================================================================
module tb_err_hostile;
    tb_top u_top ();
endmodule
