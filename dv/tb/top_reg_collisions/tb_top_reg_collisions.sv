// ============================================================================
// tb_top_reg_collisions.sv : register accesses meeting in one cycle
// ============================================================================
module tb_top_reg_collisions;
    tb_top u_top ();
endmodule
