// ============================================================================
// tb_top_async_tags.sv : top-level test of decode tag reuse under live references
// ============================================================================
module tb_top_async_tags;
    tb_top u_top ();
endmodule
