// ============================================================================
// tb_top_rc_toggle.sv : recompression switched during decode
// ============================================================================
module tb_top_rc_toggle;
    tb_top u_top ();
endmodule
