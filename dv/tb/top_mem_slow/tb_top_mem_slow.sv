// ============================================================================
// tb_top_mem_slow.sv : top-level test with slow, stalling memory
// ============================================================================
module tb_top_mem_slow;
    tb_top u_top ();
endmodule
