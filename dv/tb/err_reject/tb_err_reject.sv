// ============================================================================
// tb_err_reject.sv : top-level test of every descriptor reject reason
// ============================================================================
module tb_err_reject;
    tb_top u_top ();
endmodule
