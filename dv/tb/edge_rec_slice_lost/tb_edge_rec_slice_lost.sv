// ============================================================================
// tb_edge_rec_slice_lost.sv : lost slice record after a slice in error
// ============================================================================
module tb_edge_rec_slice_lost;
    tb_top u_top ();
endmodule
