// ============================================================================
// tb_top_odd_size.sv : top-level test on odd picture sizes in MBs
// ============================================================================
module tb_top_odd_size;
    tb_top u_top ();
endmodule
