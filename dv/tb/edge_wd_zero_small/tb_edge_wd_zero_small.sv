// ============================================================================
// tb_edge_wd_zero_small.sv : zero watchdog limit and lost record on 1x2 pictures
// ============================================================================
module tb_edge_wd_zero_small;
    tb_top u_top ();
endmodule
