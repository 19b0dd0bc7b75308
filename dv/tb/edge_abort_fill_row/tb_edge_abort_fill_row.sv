// ============================================================================
// tb_edge_abort_fill_row.sv : RE abort with a tile row written in part, edge build
// ============================================================================
module tb_edge_abort_fill_row;
    tb_top u_top ();
endmodule
