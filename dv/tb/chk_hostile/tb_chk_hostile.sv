// ============================================================================
// tb_chk_hostile.sv : err_hostile with every bound checker
// ============================================================================
module tb_chk_hostile;
    tb_top u_top ();
endmodule
