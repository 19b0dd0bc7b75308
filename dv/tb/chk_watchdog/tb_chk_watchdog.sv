// ============================================================================
// tb_chk_watchdog.sv : err_watchdog with every bound checker
// ============================================================================
module tb_chk_watchdog;
    tb_top u_top ();
endmodule
