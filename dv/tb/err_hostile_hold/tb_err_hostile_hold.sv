// ============================================================================
// tb_err_hostile_hold.sv : hostile pictures holding both engines
// ============================================================================
module tb_err_hostile_hold;
    tb_top u_top ();
endmodule
