// ============================================================================
// tb_top_wd_short_slices.sv : one-MB slices at the reset watchdog limit
// ============================================================================
module tb_top_wd_short_slices;
    tb_top u_top ();
endmodule
