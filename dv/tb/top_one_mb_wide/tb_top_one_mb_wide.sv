// ============================================================================
// tb_top_one_mb_wide.sv : top-level test on a one-MB-wide picture
// ============================================================================
module tb_top_one_mb_wide;
    tb_top u_top ();
endmodule
