// ============================================================================
// tb_top_b_col_quadrant.sv : top-level test of temporal direct with a dropped co-located reference
// ============================================================================
module tb_top_b_col_quadrant;
    tb_top u_top ();
endmodule
