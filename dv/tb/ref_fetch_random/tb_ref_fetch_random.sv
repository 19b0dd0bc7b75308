// ============================================================================
// tb_ref_fetch_random.sv : reference fetch with fills answered in random order
// ============================================================================
module tb_ref_fetch_random;
    tb_ref_fetch u_tb ();
endmodule
