// ============================================================================
// tb_edge_abort_count.sv : RE abort counts of a 5x3 MB picture, edge build
// ============================================================================
module tb_edge_abort_count;
    tb_top u_top ();
endmodule
