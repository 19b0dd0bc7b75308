// ============================================================================
// tb_random_state.sv : top-level test from a random initial state
// ============================================================================
module tb_random_state;
    tb_top u_top ();
endmodule
