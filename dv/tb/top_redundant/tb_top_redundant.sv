// ============================================================================
// tb_top_redundant.sv : top-level test of redundant slices skipped without a flag
// ============================================================================
module tb_top_redundant;
    tb_top u_top ();
endmodule
