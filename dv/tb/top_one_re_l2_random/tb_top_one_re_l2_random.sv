// ============================================================================
// tb_top_one_re_l2_random.sv : one engine with the L2 from a random start state
// ============================================================================
module tb_top_one_re_l2_random;
    tb_top #(
        .NUM_RE(1)
    ) u_top ();
endmodule
