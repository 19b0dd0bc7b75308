// ============================================================================
// tb_reset_mid.sv : top-level test of resets in mid-decode
// ============================================================================
module tb_reset_mid;
    tb_top u_top ();
endmodule
