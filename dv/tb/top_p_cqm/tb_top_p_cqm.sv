// ============================================================================
// tb_top_p_cqm.sv : top-level test on P pictures with scaling matrices
// ============================================================================
module tb_top_p_cqm;
    tb_top u_top ();
endmodule
