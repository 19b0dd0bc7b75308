// ============================================================================
// tb_top_sync_pairs.sv : top-level test of sync pairs that cannot form
// ============================================================================
module tb_top_sync_pairs;
    tb_top u_top ();
endmodule
