// ============================================================================
// tb_top_slot_reuse.sv : top-level test of reference slots moved in flight
// ============================================================================
module tb_top_slot_reuse;
    tb_top u_top ();
endmodule
