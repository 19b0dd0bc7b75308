// ============================================================================
// lv_cabac_chk.sv : bound checkers of the CABAC parser
// ============================================================================
`include "lv_cabac_ops.vh"

module lv_cabac_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        bw_valid,
    input wire [ 5:0] bw_consume,
    input wire        sd_start,
    input wire        sd_done,
    input wire        sd_done_error,
    input wire [15:0] sd_done_code,
    input wire        m_rw_valid,
    input wire        m_rw_ready,
    input wire [63:0] m_rw_data,
    input wire        m_rw_last,
    input wire [ 1:0] bins_count,
    input wire        advance,
    input wire [ 2:0] op_mode_reg,
    input wire [ 9:0] ctx_idx,
    // Only the state index is checked, the MPS bit is free.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ 6:0] ctx_state,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire        mb_push_valid,
    input wire        mb_push_end,
    input wire        mb_push_drop,
    input wire        resid_header_valid,
    input wire        resid_entry_valid,
    input wire        mb_needs_slot,
    input wire        rec_slot_free,
    input wire        start_pending_reg,
    input wire        init_busy,
    input wire        resid_selected,
    input wire        resid_running
);

    // Bit window
    a_consume_max: assert property (@(posedge clk) disable iff (!rst_n)
        bw_consume <= 6'd32);
    a_consume_valid: assert property (@(posedge clk) disable iff (!rst_n)
        (bw_consume != 6'd0) |-> bw_valid);

    // Slice handshake
    a_done_pulse: assert property (@(posedge clk) disable iff (!rst_n)
        sd_done |=> !sd_done);
    a_start_idle: assert property (@(posedge clk) disable iff (!rst_n)
        sd_start |-> !start_pending_reg);
    a_error_code: assert property (@(posedge clk) disable iff (!rst_n)
        (sd_done && sd_done_error) |-> $onehot(sd_done_code));
    a_clean_code: assert property (@(posedge clk) disable iff (!rst_n)
        (sd_done && !sd_done_error) |-> (sd_done_code == 16'd0));

    // Record words hold until taken
    a_rw_stable: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && m_rw_valid && !m_rw_ready) |=> (m_rw_valid && $stable(m_rw_data) && $stable(m_rw_last)));
    a_one_writer: assert property (@(posedge clk) disable iff (!rst_n)
        !(mb_push_valid && (resid_header_valid || resid_entry_valid)));
    a_header_or_entry: assert property (@(posedge clk) disable iff (!rst_n)
        !(resid_header_valid && resid_entry_valid));
    a_end_alone: assert property (@(posedge clk) disable iff (!rst_n)
        mb_push_end |-> !(mb_push_valid || resid_header_valid || resid_entry_valid || mb_push_drop));
    a_slot_wait: assert property (@(posedge clk) disable iff (!rst_n)
        (mb_needs_slot && !rec_slot_free) |-> !advance);

    // Engine operations
    a_bins_advance: assert property (@(posedge clk) disable iff (!rst_n)
        (bins_count != 2'd0) |-> advance);
    a_regular_ctx: assert property (@(posedge clk) disable iff (!rst_n)
        (advance && (op_mode_reg == `LV_OP_REG)) |->
            ((ctx_idx != 10'd276) && (ctx_state[5:0] != 6'd63)));
    // The parsers leave the second bypass bin out of the next context, which
    // holds only while the bin after two bypass bins is never regular.
    a_bypass_pair_next: assert property (@(posedge clk) disable iff (!rst_n)
        (advance && (op_mode_reg == `LV_OP_BYP2)) |=> (op_mode_reg != `LV_OP_REG));
    a_no_bins_in_init: assert property (@(posedge clk) disable iff (!rst_n)
        init_busy |-> (op_mode_reg == `LV_OP_NONE));
    a_resid_owns_ops: assert property (@(posedge clk) disable iff (!rst_n)
        (advance && resid_running && resid_selected) |-> !mb_push_valid);

    c_two_bypass: cover property (@(posedge clk) disable iff (!rst_n)
        bins_count == 2'd2);
    c_error_done: cover property (@(posedge clk) disable iff (!rst_n)
        sd_done && sd_done_error);

endmodule

module lv_cabac_engine_chk (
    input wire       clk,
    input wire       rst_n,
    // Normalization shows in the top bit alone.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [8:0] range_reg,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [6:0] fill_reg,
    input wire       op_valid,
    input wire [2:0] op_mode,
    input wire       op_ready
);

    // A terminate bin of 1 leaves the range short until the engine restarts.
    a_range_norm: assert property (@(posedge clk) disable iff (!rst_n)
        (op_valid && ((op_mode == `LV_OP_REG) || (op_mode == `LV_OP_BYP1) ||
                      (op_mode == `LV_OP_BYP2) || (op_mode == `LV_OP_TERM))) |-> range_reg[8]);
    a_fill_max: assert property (@(posedge clk) disable iff (!rst_n)
        fill_reg <= 7'd64);
    a_valid_ready: assert property (@(posedge clk) disable iff (!rst_n)
        op_valid |-> op_ready);

endmodule

module lv_cabac_resid_chk (
    input wire       clk,
    input wire       rst_n,
    input wire [6:0] count_reg,
    input wire [4:0] seq_reg,
    input wire       active_reg
);

    a_count_max: assert property (@(posedge clk) disable iff (!rst_n)
        count_reg <= 7'd64);
    a_seq_range: assert property (@(posedge clk) disable iff (!rst_n)
        active_reg |-> (seq_reg < 5'd27));

endmodule

module lv_cabac_rec_buf_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       append_valid,
    input wire       entry_valid,
    input wire       record_end,
    input wire       record_drop,
    input wire       wr_slot_reg,
    input wire [7:0] wr_ptr_reg,
    input wire [7:0] entry_word,
    input wire [1:0] full_reg,
    input wire       rd_en,
    input wire       rd_slot_reg,
    input wire       rd_valid_reg,
    input wire       fifo_ready
);

    a_write_free_slot: assert property (@(posedge clk) disable iff (!rst_n)
        (append_valid || entry_valid || record_end) |-> !full_reg[wr_slot_reg]);
    a_entry_reserved: assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid |-> (entry_word < wr_ptr_reg));
    a_write_one_kind: assert property (@(posedge clk) disable iff (!rst_n)
        !(append_valid && entry_valid));
    a_end_or_drop: assert property (@(posedge clk) disable iff (!rst_n)
        !(record_end && record_drop));
    a_record_not_empty: assert property (@(posedge clk) disable iff (!rst_n)
        record_end |-> (wr_ptr_reg != 8'd0));
    a_read_full_slot: assert property (@(posedge clk) disable iff (!rst_n)
        rd_en |-> full_reg[rd_slot_reg]);
    a_fifo_room: assert property (@(posedge clk) disable iff (!rst_n)
        rd_valid_reg |-> fifo_ready);

    c_both_full: cover property (@(posedge clk) disable iff (!rst_n)
        full_reg == 2'b11);

endmodule

bind lv_cabac lv_cabac_chk u_lv_cabac_chk (.*);
bind lv_cabac_rec_buf lv_cabac_rec_buf_chk u_lv_cabac_rec_buf_chk (.*);
bind lv_cabac_engine lv_cabac_engine_chk u_lv_cabac_engine_chk (.*);
bind lv_cabac_resid lv_cabac_resid_chk u_lv_cabac_resid_chk (.*);
