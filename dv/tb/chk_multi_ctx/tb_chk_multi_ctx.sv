// ============================================================================
// tb_chk_multi_ctx.sv : top_multi_ctx with every bound checker
// ============================================================================
module tb_chk_multi_ctx;
    tb_top u_top ();
endmodule
