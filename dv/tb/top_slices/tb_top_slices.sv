// ============================================================================
// tb_top_slices.sv : top-level test on three slices per picture
// ============================================================================
module tb_top_slices;
    tb_top u_top ();
endmodule
