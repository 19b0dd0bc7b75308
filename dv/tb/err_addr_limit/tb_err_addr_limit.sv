// ============================================================================
// tb_err_addr_limit.sv : buffers, bitstreams and rings ending at 2^40
// ============================================================================
module tb_err_addr_limit;
    tb_top u_top ();
endmodule
