// ============================================================================
// tb_edge_abort_fill_held.sv : RE abort in mid-picture with write responses held, edge build
// ============================================================================
module tb_edge_abort_fill_held;
    tb_top u_top ();
endmodule
