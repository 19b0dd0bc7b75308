// ============================================================================
// tb_top_max_width.sv : top-level test at the maximum width of 7,680 samples
// ============================================================================
module tb_top_max_width;
    tb_top u_top ();
endmodule
