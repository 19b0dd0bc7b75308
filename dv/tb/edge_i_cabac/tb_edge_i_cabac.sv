// ============================================================================
// tb_edge_i_cabac.sv : top-level test of the edge build on CABAC I pictures
// ============================================================================
module tb_edge_i_cabac;
    tb_top u_top ();
endmodule
