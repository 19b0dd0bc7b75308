// ============================================================================
// tb_edge_b_col_quadrant.sv : top-level test of edge build on temporal direct with a dropped co-located reference
// ============================================================================
module tb_edge_b_col_quadrant;
    tb_top u_top ();
endmodule
