// ============================================================================
// tb_err_flush.sv : top-level test of a flush with descriptors queued
// ============================================================================
module tb_err_flush;
    tb_top u_top ();
endmodule
