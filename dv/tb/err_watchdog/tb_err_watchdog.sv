// ============================================================================
// tb_err_watchdog.sv : top-level test of a watchdog expiry
// ============================================================================
module tb_err_watchdog;
    tb_top u_top ();
endmodule
