// ============================================================================
// tb_edge_redundant.sv : top-level test of edge build on redundant slices
// ============================================================================
module tb_edge_redundant;
    tb_top u_top ();
endmodule
