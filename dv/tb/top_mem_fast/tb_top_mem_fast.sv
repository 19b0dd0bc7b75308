// ============================================================================
// tb_top_mem_fast.sv : top-level test with fast memory and no reordering
// ============================================================================
module tb_top_mem_fast;
    tb_top u_top ();
endmodule
