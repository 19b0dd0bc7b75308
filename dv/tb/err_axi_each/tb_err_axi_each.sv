// ============================================================================
// tb_err_axi_each.sv : co-located read, compressed and record write errors
// ============================================================================
module tb_err_axi_each;
    tb_top u_top ();
endmodule
