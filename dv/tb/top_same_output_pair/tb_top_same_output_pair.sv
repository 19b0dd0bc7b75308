// ============================================================================
// tb_top_same_output_pair.sv : top-level test of consecutive pictures on one buffer
// ============================================================================
module tb_top_same_output_pair;
    tb_top u_top ();
endmodule
