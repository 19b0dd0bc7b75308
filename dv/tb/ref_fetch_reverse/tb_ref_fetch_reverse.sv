// ============================================================================
// tb_ref_fetch_reverse.sv : reference fetch with fills answered in reverse order
// ============================================================================
module tb_ref_fetch_reverse;
    tb_ref_fetch u_tb ();
endmodule
