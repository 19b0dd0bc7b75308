// ============================================================================
// tb_top_abort_drain.sv : top-level test of an RE abort draining its records
// ============================================================================
module tb_top_abort_drain;
    tb_top u_top ();
endmodule
