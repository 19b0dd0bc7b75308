// ============================================================================
// lv_ed_chk.sv : bound checkers of the entropy decoder units
// ============================================================================
`include "lv_defs.vh"

// ----------------------------------------------------------------------------
// Bitstream reader
// ----------------------------------------------------------------------------
module lv_bsr_chk (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      job_start,
    input wire                      stop,
    input wire                      idle,
    input wire                      desc_valid,
    input wire                      desc_ready,
    input wire [   `LV_MEM_DW-1:0]  desc_data,
    input wire                      bw_valid,
    input wire                      bw_nal_valid,
    input wire [              5:0]  bw_consume,
    input wire                      bw_nal_next,
    input wire                      bw_end,
    input wire                      m_bs_arvalid,
    input wire                      m_bs_arready,
    input wire [   `LV_ADDR_W-1:0]  m_bs_araddr,
    input wire [`LV_MEM_LEN_W-1:0]  m_bs_arlen,
    input wire [`LV_MEM_LID_W-1:0]  m_bs_arid,
    input wire                      m_bs_rvalid,
    input wire [`LV_MEM_LID_W-1:0]  m_bs_rid,
    input wire [              3:0]  slot_busy_reg,
    input wire [`LV_ADDR_W-9:0]     first_block_reg,
    input wire [`LV_ADDR_W-9:0]     last_block_reg,
    // Bursts are checked at beat granularity, so the byte offsets stay unused
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [              7:0]  first_byte_reg,
    input wire [              7:0]  last_byte_reg,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [              8:0]  win_fill_reg,
    input wire                      win_end_reg,
    input wire                      tok_valid_reg
);

    // Address channel holds until taken
    a_ar_stable: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && m_bs_arvalid && !m_bs_arready) |=>
            (m_bs_arvalid && $stable(m_bs_araddr) && $stable(m_bs_arlen) && $stable(m_bs_arid)));

    // Bursts stay inside one 256-byte block and inside the job's beats
    a_ar_block: assert property (@(posedge clk) disable iff (!rst_n)
        m_bs_arvalid |-> ({1'b0, m_bs_araddr[7:5]} + {1'b0, m_bs_arlen}) <= 4'd7);
    a_ar_aligned: assert property (@(posedge clk) disable iff (!rst_n)
        m_bs_arvalid |-> (m_bs_araddr[4:0] == 5'd0));
    a_ar_inside: assert property (@(posedge clk) disable iff (!rst_n)
        m_bs_arvalid |->
            (m_bs_araddr[`LV_ADDR_W-1:8] >= first_block_reg) &&
            (m_bs_araddr[`LV_ADDR_W-1:8] <= last_block_reg) &&
            ((m_bs_araddr[`LV_ADDR_W-1:8] != first_block_reg) ||
             (m_bs_araddr[7:5] >= first_byte_reg[7:5])) &&
            ((m_bs_araddr[`LV_ADDR_W-1:8] != last_block_reg) ||
             ({1'b0, m_bs_araddr[7:5]} + {1'b0, m_bs_arlen} <= {1'b0, last_byte_reg[7:5]})));

    // Data arrives only on a local ID with a burst outstanding
    a_r_owned: assert property (@(posedge clk) disable iff (!rst_n)
        m_bs_rvalid |-> slot_busy_reg[m_bs_rid]);

    // A new job starts only with nothing in flight
    a_job_idle: assert property (@(posedge clk) disable iff (!rst_n)
        job_start |-> idle);

    // Descriptor beats hold until taken
    a_desc_stable: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && desc_valid && !desc_ready && !stop) |=> (desc_valid && $stable(desc_data)));

    // Window invariants
    a_fill_range: assert property (@(posedge clk) disable iff (!rst_n)
        win_fill_reg <= 9'd256);
    a_consume_range: assert property (@(posedge clk) disable iff (!rst_n)
        bw_consume <= 6'd32);
    a_valid_in_nal: assert property (@(posedge clk) disable iff (!rst_n)
        bw_valid |-> bw_nal_valid);
    a_end_no_nal: assert property (@(posedge clk) disable iff (!rst_n)
        bw_end |-> (!bw_nal_valid && !tok_valid_reg));
    a_end_stays: assert property (@(posedge clk) disable iff (!rst_n)
        (win_end_reg && !bw_nal_next && !job_start && !stop) |=> win_end_reg);

    c_outstanding_all: cover property (@(posedge clk) disable iff (!rst_n)
        slot_busy_reg == 4'hF);
    c_overrun: cover property (@(posedge clk) disable iff (!rst_n)
        win_end_reg && (bw_consume > win_fill_reg[5:0]) && (win_fill_reg < 9'd32));

endmodule

// ----------------------------------------------------------------------------
// Record writer
// ----------------------------------------------------------------------------
module lv_rec_wr_chk (
    input wire                      clk,
    input wire                      rst_n,
    input wire [   `LV_ADDR_W-1:0]  ring_base,
    input wire [              4:0]  ring_size_log2,
    input wire [    `LV_POS_W-1:0]  ring_release_pos,
    input wire [    `LV_POS_W-1:0]  ring_ack_pos,
    input wire                      ring_full,
    input wire                      rec_drop,
    input wire [`LV_MBADDR_W-1:0]   pic_mbs,
    input wire [`LV_MBADDR_W-1:0]   mb_count,
    input wire                      s_rw_valid,
    input wire                      s_rw_ready,
    input wire [`LV_REC_WORD_W-1:0] s_rw_data,
    input wire                      s_rw_last,
    input wire                      m_rec_awvalid,
    input wire                      m_rec_awready,
    input wire [   `LV_ADDR_W-1:0]  m_rec_awaddr,
    input wire [`LV_MEM_LEN_W-1:0]  m_rec_awlen,
    input wire                      m_rec_wvalid,
    input wire                      m_rec_wready,
    input wire                      m_rec_wlast,
    input wire [   `LV_MEM_DW-1:0]  m_rec_wdata,
    input wire [             28:0]  col_pos_reg,
    input wire [             28:0]  rd_pos_reg,
    input wire [             28:0]  commit_pos_reg,
    input wire [             28:0]  out_pos_reg,
    input wire [             28:0]  ack_pos_reg,
    input wire [              4:0]  b_count
);

    wire [`LV_POS_W-1:0] size_bytes = 32'd1 << ring_size_log2;
    wire [`LV_POS_W-1:0] out_bytes = {out_pos_reg, 3'd0};

    // Handshakes
    a_in_stable: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && s_rw_valid && !s_rw_ready) |=>
            (rec_drop || (s_rw_valid && $stable(s_rw_data) && $stable(s_rw_last))));
    a_aw_stable: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && m_rec_awvalid && !m_rec_awready) |=>
            (m_rec_awvalid && $stable(m_rec_awaddr) && $stable(m_rec_awlen)));
    a_w_stable: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && m_rec_wvalid && !m_rec_wready) |=>
            (m_rec_wvalid && $stable(m_rec_wdata) && $stable(m_rec_wlast)));

    // Writes stay in the ring and inside 256-byte blocks
    a_aw_block: assert property (@(posedge clk) disable iff (!rst_n)
        m_rec_awvalid |-> ({1'b0, m_rec_awaddr[7:5]} + {1'b0, m_rec_awlen}) <= 4'd7);
    a_aw_ring: assert property (@(posedge clk) disable iff (!rst_n)
        m_rec_awvalid |-> ((m_rec_awaddr & ~({8'd0, size_bytes} - 40'd1)) == ring_base));

    // Positions keep their order: acknowledged, issued, committed, collected
    a_room: assert property (@(posedge clk) disable iff (!rst_n)
        (out_bytes - ring_release_pos) <= size_bytes);
    a_issued_acked: assert property (@(posedge clk) disable iff (!rst_n)
        (out_pos_reg - ack_pos_reg) <= (size_bytes[31:3]));
    a_committed_issued: assert property (@(posedge clk) disable iff (!rst_n)
        (commit_pos_reg - out_pos_reg) <= 29'd512);
    a_buffer_bound: assert property (@(posedge clk) disable iff (!rst_n)
        (col_pos_reg - rd_pos_reg) <= 29'd512);
    a_beat_aligned: assert property (@(posedge clk) disable iff (!rst_n)
        (out_pos_reg[1:0] == 2'd0) && (rd_pos_reg[1:0] == 2'd0));
    a_ack_aligned: assert property (@(posedge clk) disable iff (!rst_n)
        ring_ack_pos[4:0] == 5'd0);
    a_ack_behind: assert property (@(posedge clk) disable iff (!rst_n)
        (out_bytes - ring_ack_pos) <= size_bytes);
    a_outstanding: assert property (@(posedge clk) disable iff (!rst_n)
        b_count <= 5'd16);

    // MB count never passes the picture size
    a_mb_count: assert property (@(posedge clk) disable iff (!rst_n)
        mb_count <= pic_mbs);

    c_ring_full: cover property (@(posedge clk) disable iff (!rst_n)
        ring_full && s_rw_valid);
    c_full_burst: cover property (@(posedge clk) disable iff (!rst_n)
        m_rec_awvalid && m_rec_awlen == 3'd7);

endmodule

// ----------------------------------------------------------------------------
// Slice header parser
// ----------------------------------------------------------------------------
module lv_slice_hdr_chk (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      hdr_start,
    input wire                      hdr_done,
    input wire                      hdr_error,
    input wire                      bw_valid,
    input wire [              5:0]  bw_consume,
    input wire                      m_rw_valid,
    input wire                      m_rw_ready,
    input wire [`LV_REC_WORD_W-1:0] m_rw_data,
    input wire                      m_rw_last,
    input wire                      sd_start,
    input wire [              1:0]  sd_slice_type,
    input wire [    `LV_QP_W-1:0]   sd_slice_qp,
    input wire [              1:0]  sd_cabac_init_idc,
    input wire [`LV_REFIDX_W-1:0]   sd_nref0,
    input wire [`LV_REFIDX_W-1:0]   sd_nref1,
    input wire [              5:0]  state_reg
);

    a_rw_stable: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && m_rw_valid && !m_rw_ready) |=>
            (m_rw_valid && $stable(m_rw_data) && $stable(m_rw_last)));
    a_consume_valid: assert property (@(posedge clk) disable iff (!rst_n)
        (bw_consume != 6'd0) |-> bw_valid);
    a_consume_range: assert property (@(posedge clk) disable iff (!rst_n)
        bw_consume <= 6'd32);
    a_start_idle: assert property (@(posedge clk) disable iff (!rst_n)
        hdr_start |-> (state_reg == 6'd0));
    a_done_pulse: assert property (@(posedge clk) disable iff (!rst_n)
        hdr_done |=> !hdr_done);
    a_start_with_done: assert property (@(posedge clk) disable iff (!rst_n)
        sd_start |-> (hdr_done && !hdr_error));

    // Parameters handed to the slice-data parser are in range
    a_sd_ranges: assert property (@(posedge clk) disable iff (!rst_n)
        sd_start |-> (sd_slice_qp <= 6'd51) && (sd_cabac_init_idc <= 2'd2) &&
            (sd_nref0 <= 5'd15) && (sd_nref1 <= 5'd15) && (sd_slice_type <= `LV_SLICE_I));

    c_error: cover property (@(posedge clk) disable iff (!rst_n)
        hdr_done && hdr_error);
    c_b_slice: cover property (@(posedge clk) disable iff (!rst_n)
        sd_start && sd_slice_type == `LV_SLICE_B);

endmodule

// ----------------------------------------------------------------------------
// Entropy decoder top
// ----------------------------------------------------------------------------
module lv_ed_chk (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    s_start_valid,
    input wire                    s_start_ready,
    input wire [   `LV_TAG_W-1:0] s_start_tag,
    input wire                    desc_wr_en,
    input wire [`LV_ED_DESC_BEAT_W-1:0] desc_wr_beat,
    input wire                    started_valid,
    input wire                    m_done_valid,
    input wire                    m_done_ready,
    input wire [   `LV_TAG_W-1:0] m_done_tag,
    input wire [ `LV_FLAGS_W-1:0] m_done_flags,
    input wire [`LV_MBADDR_W-1:0] m_done_mbs,
    input wire [   `LV_CYC_W-1:0] m_done_cycles,
    input wire                    m_done_timeout,
    input wire [   `LV_POS_W-1:0] ring_ack_pos,
    input wire [   `LV_POS_W-1:0] rec_pos,
    input wire [             5:0] hdr_consume,
    input wire [             5:0] cabac_consume,
    input wire [             5:0] cavlc_consume,
    input wire                    own_eop,
    input wire                    rw_take,
    input wire                    cabac,
    input wire                    cabac_done,
    input wire                    cabac_rw_valid,
    input wire                    cavlc_done,
    input wire                    cavlc_rw_valid,
    input wire                    hdr_done,
    input wire                    hdr_rw_valid
);

    // Start and done handshakes
    a_start_stable: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && s_start_valid && !s_start_ready) |=>
            (s_start_valid && $stable(s_start_tag)));
    a_done_stable: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && m_done_valid && !m_done_ready) |=>
            (m_done_valid && $stable(m_done_tag) && $stable(m_done_flags) &&
             $stable(m_done_mbs) && $stable(m_done_cycles) && $stable(m_done_timeout)));

    // The descriptor copy lands while the decoder is idle, every beat of it
    // before the start
    reg [`LV_ED_DESC_BEATS-1:0] desc_written_reg;
    always @(posedge clk) begin
        if (!rst_n || (s_start_valid && s_start_ready)) begin
            desc_written_reg <= {`LV_ED_DESC_BEATS{1'b0}};
        end else if (desc_wr_en) begin
            desc_written_reg[desc_wr_beat] <= 1'b1;
        end
    end
    a_desc_idle: assert property (@(posedge clk) disable iff (!rst_n)
        desc_wr_en |-> s_start_ready);
    a_desc_beat: assert property (@(posedge clk) disable iff (!rst_n)
        desc_wr_en |-> (desc_wr_beat < `LV_ED_DESC_BEATS));
    a_desc_written: assert property (@(posedge clk) disable iff (!rst_n)
        (s_start_valid && s_start_ready) |-> (&desc_written_reg));

    // One window consumer at a time
    a_one_consumer: assert property (@(posedge clk) disable iff (!rst_n)
        ((hdr_consume != 6'd0) + (cabac_consume != 6'd0) + (cavlc_consume != 6'd0)) <= 2'd1);

    // A parser reports done only once its last record word is out
    a_cabac_quiet: assert property (@(posedge clk) disable iff (!rst_n)
        (cabac && cabac_done) |-> !cabac_rw_valid);
    a_cavlc_quiet: assert property (@(posedge clk) disable iff (!rst_n)
        (!cabac && cavlc_done) |-> !cavlc_rw_valid);
    a_hdr_quiet: assert property (@(posedge clk) disable iff (!rst_n)
        hdr_done |-> !hdr_rw_valid);

    // A picture reports done only with its records all acknowledged
    a_done_acked: assert property (@(posedge clk) disable iff (!rst_n)
        m_done_valid |-> (ring_ack_pos == rec_pos) && (rec_pos[4:0] == 5'd0));
    a_timeout_flag: assert property (@(posedge clk) disable iff (!rst_n)
        m_done_valid |-> (m_done_timeout == m_done_flags[`LV_ERRF_WD_ED]));

    // Exactly one started pulse and one EOP record per picture
    reg [1:0] started_count_reg;
    reg [1:0] eop_count_reg;
    always @(posedge clk) begin
        if (!rst_n || (s_start_valid && s_start_ready)) begin
            started_count_reg <= 2'd0;
            eop_count_reg     <= 2'd0;
        end else begin
            if (started_valid && started_count_reg != 2'd3) begin
                started_count_reg <= started_count_reg + 1'b1;
            end
            if (own_eop && rw_take && eop_count_reg != 2'd3) begin
                eop_count_reg <= eop_count_reg + 1'b1;
            end
        end
    end
    a_one_started: assert property (@(posedge clk) disable iff (!rst_n)
        m_done_valid |-> (started_count_reg == 2'd1) && (eop_count_reg == 2'd1));

    c_timeout: cover property (@(posedge clk) disable iff (!rst_n)
        m_done_valid && m_done_timeout);
    c_done_wait: cover property (@(posedge clk) disable iff (!rst_n)
        m_done_valid && !m_done_ready);

endmodule

bind lv_bsr lv_bsr_chk u_lv_bsr_chk (.*);
bind lv_rec_wr lv_rec_wr_chk u_lv_rec_wr_chk (.*);
bind lv_slice_hdr lv_slice_hdr_chk u_lv_slice_hdr_chk (.*);
bind lv_ed lv_ed_chk u_lv_ed_chk (.*);
