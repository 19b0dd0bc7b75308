// ============================================================================
// tb_reset_first_access.sv : top-level test of accesses in the first cycle after reset
// ============================================================================
module tb_reset_first_access;
    tb_top u_top ();
endmodule
