// ============================================================================
// tb_edge_max_width.sv : top-level test of the edge build refusing a 7,680-wide picture
// ============================================================================
module tb_edge_max_width;
    tb_top u_top ();
endmodule
