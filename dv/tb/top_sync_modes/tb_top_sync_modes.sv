// ============================================================================
// tb_top_sync_modes.sv : top-level test of sync and async contexts side by side
// ============================================================================
module tb_top_sync_modes;
    tb_top u_top ();
endmodule
