// ============================================================================
// tb_top_one_re_bypass_random.sv : one engine, L2 bypassed, random start state
// ============================================================================
module tb_top_one_re_bypass_random;
    tb_top #(
        .NUM_RE(1)
    ) u_top ();
endmodule
