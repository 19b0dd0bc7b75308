// ============================================================================
// tb_top_multi_ctx.sv : top-level test of every context decoding at once
// ============================================================================
module tb_top_multi_ctx;
    tb_top u_top ();
endmodule
