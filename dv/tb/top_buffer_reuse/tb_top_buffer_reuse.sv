// ============================================================================
// tb_top_buffer_reuse.sv : top-level test of output buffers reused in flight
// ============================================================================
module tb_top_buffer_reuse;
    tb_top u_top ();
endmodule
