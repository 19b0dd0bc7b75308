// ============================================================================
// tb_top_one_re_bypass.sv : one engine with the L2 bypassed
// ============================================================================
module tb_top_one_re_bypass;
    tb_top #(
        .NUM_RE(1)
    ) u_top ();
endmodule
