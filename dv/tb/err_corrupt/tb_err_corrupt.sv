// ============================================================================
// tb_err_corrupt.sv : top-level test of seeded bitstream damage before an intact IDR
// ============================================================================
module tb_err_corrupt;
    tb_top u_top ();
endmodule
