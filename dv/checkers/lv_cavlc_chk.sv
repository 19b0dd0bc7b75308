// ============================================================================
// lv_cavlc_chk.sv : bound checkers of the CAVLC slice-data parser
// ============================================================================
`include "lv_defs.vh"

module lv_cavlc_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        idle,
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
    input wire        resid_cmd_valid,
    input wire        resid_cmd_ready,
    input wire [65:0] resid_cmd_data,
    input wire        fsm_push,
    input wire        bank_claim,
    input wire [ 1:0] bank_sel,
    input wire [ 3:0] bank_free,
    input wire        bank_write,
    input wire [ 9:0] buf_wr_ptr,
    input wire [ 9:0] buf_commit_ptr,
    input wire [ 9:0] buf_rd_ptr,
    input wire        resid_busy,
    input wire        avail_settled
);

    // Bit window consumer
    a_consume_range: assert property (@(posedge clk) disable iff (!rst_n)
        bw_consume <= 6'd32);
    a_consume_valid: assert property (@(posedge clk) disable iff (!rst_n)
        (bw_consume != 6'd0) |-> bw_valid);
    a_consume_busy: assert property (@(posedge clk) disable iff (!rst_n)
        idle |-> (bw_consume == 6'd0));

    // Slice start and end
    a_start_idle: assert property (@(posedge clk) disable iff (!rst_n)
        sd_start |-> idle);
    a_done_pulse: assert property (@(posedge clk) disable iff (!rst_n)
        sd_done |=> !sd_done);
    a_done_code: assert property (@(posedge clk) disable iff (!rst_n)
        (sd_done && sd_done_error) |-> (sd_done_code != 16'd0));
    a_done_clean: assert property (@(posedge clk) disable iff (!rst_n)
        (sd_done && !sd_done_error) |-> (sd_done_code == 16'd0));
    a_idle_quiet: assert property (@(posedge clk) disable iff (!rst_n)
        idle |-> !m_rw_valid);

    // Record word stream
    a_rw_stable: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && m_rw_valid && !m_rw_ready) |=> (m_rw_valid && $stable(m_rw_data) && $stable(m_rw_last)));

    reg record_first_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            record_first_reg <= 1'b1;
        end else if (m_rw_valid && m_rw_ready) begin
            record_first_reg <= m_rw_last;
        end
    end

    a_record_type: assert property (@(posedge clk) disable iff (!rst_n)
        (m_rw_valid && record_first_reg) |->
        ((m_rw_data[`LV_REC_TYPE] == `LV_REC_MB) || (m_rw_data[`LV_REC_TYPE] == `LV_REC_ERR)));
    a_err_single: assert property (@(posedge clk) disable iff (!rst_n)
        (m_rw_valid && record_first_reg && (m_rw_data[`LV_REC_TYPE] == `LV_REC_ERR)) |->
        m_rw_last);
    a_records_closed: assert property (@(posedge clk) disable iff (!rst_n)
        sd_done |-> record_first_reg);

    // MB records of a slice in increasing address order, one apart
    reg        mb_seen_reg;
    reg [16:0] mb_last_reg;
    wire       mb_word = m_rw_valid && m_rw_ready && record_first_reg &&
        (m_rw_data[`LV_REC_TYPE] == `LV_REC_MB);

    always @(posedge clk) begin
        if (!rst_n || sd_start) begin
            mb_seen_reg <= 1'b0;
            mb_last_reg <= 17'd0;
        end else if (mb_word) begin
            mb_seen_reg <= 1'b1;
            mb_last_reg <= m_rw_data[`LV_MB_ADDR];
        end
    end

    a_mb_order: assert property (@(posedge clk) disable iff (!rst_n)
        (mb_word && mb_seen_reg) |-> (m_rw_data[`LV_MB_ADDR] == mb_last_reg + 17'd1));

    // Record buffer: reads stay below the committed end, writes within the depth
    a_buf_commit: assert property (@(posedge clk) disable iff (!rst_n)
        (buf_commit_ptr - buf_rd_ptr) <= (buf_wr_ptr - buf_rd_ptr));
    a_buf_depth: assert property (@(posedge clk) disable iff (!rst_n)
        (buf_wr_ptr - buf_rd_ptr) <= 10'd512);

    // Block commands and coefficient banks
    a_cmd_stable: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && resid_cmd_valid && !resid_cmd_ready) |=> (resid_cmd_valid && $stable(resid_cmd_data)));
    a_cmd_order: assert property (@(posedge clk) disable iff (!rst_n)
        resid_cmd_valid |-> !fsm_push);
    a_claim_free: assert property (@(posedge clk) disable iff (!rst_n)
        bank_claim |-> bank_free[bank_sel]);
    a_write_free: assert property (@(posedge clk) disable iff (!rst_n)
        bank_write |-> bank_free[bank_sel]);

    // Registered neighbor availability matches the address while blocks decode
    a_avail_settled: assert property (@(posedge clk) disable iff (!rst_n)
        resid_busy |-> avail_settled);

    c_error_done: cover property (@(posedge clk) disable iff (!rst_n)
        sd_done && sd_done_error);
    c_bank_wait: cover property (@(posedge clk) disable iff (!rst_n)
        bank_free == 4'b0000);

endmodule

bind lv_cavlc lv_cavlc_chk u_cavlc_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .idle           (state_reg == 5'd0),
    .bw_valid       (bw_valid),
    .bw_consume     (bw_consume),
    .sd_start       (sd_start),
    .sd_done        (sd_done),
    .sd_done_error  (sd_done_error),
    .sd_done_code   (sd_done_code),
    .m_rw_valid     (m_rw_valid),
    .m_rw_ready     (m_rw_ready),
    .m_rw_data      (m_rw_data),
    .m_rw_last      (m_rw_last),
    .resid_cmd_valid(resid_cmd_valid),
    .resid_cmd_ready(cmd_ready),
    .resid_cmd_data (resid_cmd_data),
    .fsm_push       (fsm_push),
    .bank_claim     (bank_claim),
    .bank_sel       (bank_sel),
    .bank_free      (bank_free),
    .bank_write     (run_wr_en || start_wr_en),
    .buf_wr_ptr     (u_emit.wr_ptr_reg),
    .buf_commit_ptr (u_emit.commit_ptr_reg),
    .buf_rd_ptr     (u_emit.rd_ptr_reg),
    .resid_busy     (resid_busy),
    .avail_settled  ((left_avail == left_avail_now) && (above_avail == above_avail_now))
);
