// ============================================================================
// tb_top_one_re_l2.sv : CABAC I and P pictures on one engine with the L2
// ============================================================================
module tb_top_one_re_l2;
    tb_top #(
        .NUM_RE(1)
    ) u_top ();
endmodule
