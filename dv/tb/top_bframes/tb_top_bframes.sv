// ============================================================================
// tb_top_bframes.sv : top-level test on B pyramids, 8x8, weighted and direct
// ============================================================================
module tb_top_bframes;
    tb_top u_top ();
endmodule
