// ============================================================================
// tb_err_flags_rare.sv : ERRF_PPS_ID and ERRF_COLOCATED in status entries
// ============================================================================
module tb_err_flags_rare;
    tb_top u_top ();
endmodule
