// ============================================================================
// lv_motion_chk.sv : bound checkers of the motion and record units
// ============================================================================
`include "lv_defs.vh"

// ----------------------------------------------------------------------------
// Inter prediction
// ----------------------------------------------------------------------------
module lv_inter_chk (
    input wire         clk,
    input wire         rst_n,
    input wire         rw_valid,
    input wire         rw_ready,
    input wire [  1:0] rw_pred,
    input wire [255:0] rw_data0,
    input wire [255:0] rw_data1,
    input wire         rw_plane,
    input wire         rw_first,
    input wire         rw_last,
    input wire                s_pw_valid,
    input wire                s_pw_ready,
    input wire [`LV_PW_W-1:0] s_pw_data,
    input wire                pw_pop,
    input wire [`LV_PW_W-1:0] pw_data,
    input wire [         1:0] s2_pred_reg,
    input wire         pred_valid,
    input wire         pred_ready,
    input wire [127:0] pred_data,
    input wire [  4:0] pred_blk,
    input wire         pred_mb_last,
    input wire [  1:0] full_reg,
    input wire         wr_sel_reg,
    input wire         rd_sel_reg
);

    // A synchronous reset takes effect at the edge after it is seen, so
    // checks wait one more cycle.
    reg  rst_seen_reg;
    wire active = rst_n && rst_seen_reg;
    always @(posedge clk) begin
        rst_seen_reg <= rst_n;
    end

    // Handshakes
    a_rw_stable: assume property (@(posedge clk) disable iff (!active)
        (active && rw_valid && !rw_ready) |=> (rw_valid && $stable(rw_pred) && $stable(rw_plane)
        && $stable(rw_first) && $stable(rw_last)
        && (!rw_pred[`LV_JOB_PRED_L0] || $stable(rw_data0))
        && (!rw_pred[`LV_JOB_PRED_L1] || $stable(rw_data1))));
    a_rw_pred: assume property (@(posedge clk) disable iff (!active)
        rw_valid |-> (rw_pred != 2'b00));
    a_pw_stable: assume property (@(posedge clk) disable iff (!active)
        (active && s_pw_valid && !s_pw_ready) |=> (s_pw_valid && $stable(s_pw_data)));

    // The weights taken belong to the partition whose rows are weighted
    a_pw_lists: assert property (@(posedge clk) disable iff (!active)
        pw_pop |-> (pw_data[`LV_PW_PRED] == s2_pred_reg));
    a_pred_stable: assert property (@(posedge clk) disable iff (!active)
        (active && pred_valid && !pred_ready) |=> (pred_valid && $stable(pred_data) && $stable(pred_blk)));

    // Blocks leave in decoding order, the last one closing the MB
    reg [4:0] next_blk;
    always @(posedge clk) begin
        if (!rst_n) begin
            next_blk <= 5'd0;
        end else if (pred_valid && pred_ready) begin
            next_blk <= pred_mb_last ? 5'd0 : pred_blk + 5'd1;
        end
    end
    a_pred_order: assert property (@(posedge clk) disable iff (!active)
        pred_valid |-> (pred_blk == next_blk));
    a_pred_last: assert property (@(posedge clk) disable iff (!active)
        pred_valid |-> (pred_mb_last == (pred_blk == 5'd23)));

    // The writer never fills the buffer the reader still owns
    a_buffers: assert property (@(posedge clk) disable iff (!active)
        (full_reg == 2'b11) |-> (wr_sel_reg == rd_sel_reg));

endmodule

// ----------------------------------------------------------------------------
// Reference fetch
// ----------------------------------------------------------------------------
module lv_ref_fetch_chk (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  m_ref_arvalid,
    input wire                  m_ref_arready,
    input wire [`LV_ADDR_W-1:0] m_ref_araddr,
    input wire [  `LV_RT_W-1:0] m_ref_artile,
    input wire [`LV_REF_ID_W-1:0] m_ref_arid,
    input wire                  m_ref_rvalid,
    input wire                  m_ref_rready,
    input wire                  m_ref_rlast,
    input wire [`LV_REF_ID_W-1:0] m_ref_rid,
    input wire                  abort_request,
    input wire                  ar_hold_reg,
    input wire                  rw_valid,
    input wire                  rw_ready,
    input wire [         255:0] rw_data0,
    input wire [         255:0] rw_data1,
    input wire [           1:0] rw_pred,
    input wire                  s_job_valid,
    input wire                  s_job_ready,
    input wire [           1:0] s_job_pred,
    input wire                  pic_start,
    input wire                  ref_ids_idle,
    input wire [`LV_REF_MISS_W-1:0] misses
);

    // A synchronous reset takes effect at the edge after it is seen, so
    // checks wait one more cycle.
    reg  rst_seen_reg;
    wire active = rst_n && rst_seen_reg;
    always @(posedge clk) begin
        rst_seen_reg <= rst_n;
    end

    // Outstanding misses of both lanes
    a_misses: assert property (@(posedge clk) disable iff (!active)
        misses <= `LV_REF_MISSES);

    // Read address handshake, and no read issued during an abort
    a_ar_stable: assert property (@(posedge clk) disable iff (!active)
        (active && m_ref_arvalid && !m_ref_arready) |=> (m_ref_arvalid && $stable(m_ref_araddr)
        && $stable(m_ref_artile)));
    a_ar_abort: assert property (@(posedge clk) disable iff (!active)
        (abort_request && !ar_hold_reg) |-> !m_ref_arvalid);
    a_ar_aligned: assert property (@(posedge clk) disable iff (!active)
        m_ref_arvalid |-> (m_ref_araddr[5:0] == 6'd0));

    // Window rows and jobs
    a_rw_stable: assert property (@(posedge clk) disable iff (!active)
        (active && rw_valid && !rw_ready) |=> (rw_valid && $stable(rw_pred)
        && (!rw_pred[0] || $stable(rw_data0)) && (!rw_pred[1] || $stable(rw_data1))));
    a_rw_pred: assert property (@(posedge clk) disable iff (!active)
        rw_valid |-> (rw_pred != 2'b00));
    a_job_stable: assume property (@(posedge clk) disable iff (!active)
        (active && s_job_valid && !s_job_ready) |=> s_job_valid);
    a_job_pred: assume property (@(posedge clk) disable iff (!active)
        s_job_valid |-> (s_job_pred != 2'b00));

    // A picture starts only with every read ID back in the pool
    a_start_idle: assert property (@(posedge clk) disable iff (!active)
        pic_start |-> ref_ids_idle);

    // Read IDs: from the pool, never issued twice in flight, and every
    // answer names one in flight. Answers are always taken.
    reg [`LV_REF_MISSES-1:0] id_busy_reg;
    always @(posedge clk) begin
        if (!rst_n) begin
            id_busy_reg <= {`LV_REF_MISSES{1'b0}};
        end else begin
            if (m_ref_rvalid && m_ref_rlast) begin
                id_busy_reg[m_ref_rid] <= 1'b0;
            end
            if (m_ref_arvalid && m_ref_arready) begin
                id_busy_reg[m_ref_arid] <= 1'b1;
            end
        end
    end

    a_rready: assert property (@(posedge clk) disable iff (!active)
        m_ref_rready);
    a_arid_pool: assert property (@(posedge clk) disable iff (!active)
        m_ref_arvalid |-> (m_ref_arid < `LV_REF_MISSES));
    a_arid_unique: assert property (@(posedge clk) disable iff (!active)
        (m_ref_arvalid && m_ref_arready) |-> !id_busy_reg[m_ref_arid]);
    a_rid_busy: assert property (@(posedge clk) disable iff (!active)
        m_ref_rvalid |-> ((m_ref_rid < `LV_REF_MISSES) && id_busy_reg[m_ref_rid]));
    a_idle_none: assert property (@(posedge clk) disable iff (!active)
        ref_ids_idle |-> (id_busy_reg == {`LV_REF_MISSES{1'b0}}));

endmodule

// ----------------------------------------------------------------------------
// Reference fetch lane
// ----------------------------------------------------------------------------
module lv_ref_lane_chk (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   fence_active,
    input wire [`LV_MAX_DPB-1:0] ref_fenced,
    input wire [ `LV_TROW_W-1:0] partner_progress,
    input wire                   req_take,
    input wire [            3:0] iter_entry_reg,
    input wire                   iter_plane,
    input wire [           10:0] iter_tile_row_reg
);

    reg  rst_seen_reg;
    wire active = rst_n && rst_seen_reg;
    always @(posedge clk) begin
        rst_seen_reg <= rst_n;
    end

    // Fence: no tile request of a fenced entry passes beyond the partner's
    // progress, hit or miss
    a_fence_luma: assert property (@(posedge clk) disable iff (!active)
        (req_take && fence_active && ref_fenced[iter_entry_reg] && !iter_plane)
        |-> ({1'b0, partner_progress} > {1'b0, iter_tile_row_reg}));
    a_fence_chroma: assert property (@(posedge clk) disable iff (!active)
        (req_take && fence_active && ref_fenced[iter_entry_reg] && iter_plane)
        |-> ({1'b0, partner_progress} > {iter_tile_row_reg, 1'b1}));

    c_fence_wait: cover property (@(posedge clk) disable iff (!active)
        fence_active && !req_take && ref_fenced[iter_entry_reg]);

endmodule

// ----------------------------------------------------------------------------
// Shared reference L1
// ----------------------------------------------------------------------------
module lv_ref_l1_chk (
    input wire                      clk,
    input wire                      rst_n,
    input wire [               1:0] check_valid,
    input wire [               1:0] check_go,
    input wire [               1:0] check_hit,
    input wire [`LV_REF_MISS_W-1:0] misses_reg,
    input wire                      miss_any,
    input wire [`LV_REF_LINE_W-1:0] miss_id,
    input wire [               1:0] read_take,
    input wire [               1:0] read_valid,
    input wire [2*`LV_REF_LINE_W-1:0] read_id,
    input wire                      fill_write,
    input wire                      fill_done,
    input wire [`LV_REF_LINE_W-1:0] fill_line,
    input wire [              15:0] fill_clear_high,
    input wire [              15:0] fill_clear_low,
    input wire [             255:0] valid_reg,
    input wire [             255:0] pending_reg,
    input wire [             255:0] held_reg,
    input wire [               1:0] wait_slot,
    input wire [               1:0] go_reg,
    input wire [  `LV_REF_LINE_W-1:0] go_id_reg [0:1]
);

    reg  rst_seen_reg;
    wire active = rst_n && rst_seen_reg;
    always @(posedge clk) begin
        rst_seen_reg <= rst_n;
    end

    wire [`LV_REF_LINE_W-1:0] head0 = read_id[0+:`LV_REF_LINE_W];
    wire [`LV_REF_LINE_W-1:0] head1 = read_id[`LV_REF_LINE_W+:`LV_REF_LINE_W];

    // A line is read only while a queued read holds it and its fill has
    // landed. A miss takes a line that no queued read holds, and a fill
    // writes only a line whose miss is outstanding.
    a_read0_held: assert property (@(posedge clk) disable iff (!active)
        read_take[0] |-> (held_reg[head0] && valid_reg[head0] && !pending_reg[head0]));
    a_read1_held: assert property (@(posedge clk) disable iff (!active)
        read_take[1] |-> (held_reg[head1] && valid_reg[head1] && !pending_reg[head1]));
    a_miss_free: assert property (@(posedge clk) disable iff (!active)
        miss_any |-> (!held_reg[miss_id] && !pending_reg[miss_id]));
    a_fill_pending: assert property (@(posedge clk) disable iff (!active)
        fill_write |-> pending_reg[fill_line]);
    // The registered clear halves name the line of the fill done
    a_fill_clear_high: assert property (@(posedge clk) disable iff (!active)
        fill_clear_high == (fill_done ? (16'd1 << fill_line[7:4]) : 16'd0));
    a_fill_clear_low: assert property (@(posedge clk) disable iff (!active)
        fill_done |-> (fill_clear_low == (16'd1 << fill_line[3:0])));
    // A line's queued read is counted a cycle after its tag check
    wire [255:0] counting = (go_reg[0] ? (256'd1 << go_id_reg[0]) : 256'd0)
        | (go_reg[1] ? (256'd1 << go_id_reg[1]) : 256'd0);
    a_pending_held: assert property (@(posedge clk) disable iff (!active)
        (pending_reg & ~held_reg & ~counting) == 256'd0);
    a_misses: assert property (@(posedge clk) disable iff (!active)
        misses_reg <= `LV_REF_MISSES);
    a_go_valid: assert property (@(posedge clk) disable iff (!active)
        (check_go & ~check_valid) == 2'b00);

    c_set_held: cover property (@(posedge clk) disable iff (!active)
        wait_slot != 2'b00);
    c_misses_full: cover property (@(posedge clk) disable iff (!active)
        misses_reg == `LV_REF_MISSES);
    c_two_reads: cover property (@(posedge clk) disable iff (!active)
        read_take == 2'b11);
    c_two_hits: cover property (@(posedge clk) disable iff (!active)
        (check_go & check_hit) == 2'b11);
    c_read_wait: cover property (@(posedge clk) disable iff (!active)
        read_valid[0] && pending_reg[head0]);

endmodule

// ----------------------------------------------------------------------------
// Reference read ID pool
// ----------------------------------------------------------------------------
module lv_ref_ids_chk (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      take,
    input wire                      give,
    input wire                      room_reg,
    input wire                      fresh,
    input wire                      queued_valid,
    input wire [`LV_REF_MISS_W-1:0] in_flight_reg
);

    reg  rst_seen_reg;
    wire active = rst_n && rst_seen_reg;
    always @(posedge clk) begin
        rst_seen_reg <= rst_n;
    end

    // The registered room stands for an ID in the pool, an ID is taken only
    // with room and given back only while out
    a_room: assert property (@(posedge clk) disable iff (!active)
        room_reg == (in_flight_reg < `LV_REF_MISSES));
    a_room_id: assert property (@(posedge clk) disable iff (!active)
        room_reg |-> (fresh || queued_valid));
    a_take_room: assert property (@(posedge clk) disable iff (!active)
        take |-> room_reg);
    a_give_out: assert property (@(posedge clk) disable iff (!active)
        give |-> (in_flight_reg != {`LV_REF_MISS_W{1'b0}}));

    c_pool_empty: cover property (@(posedge clk) disable iff (!active)
        !room_reg);

endmodule

// ----------------------------------------------------------------------------
// Window assembly
// ----------------------------------------------------------------------------
module lv_ref_asm_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        emit_go,
    input wire [ 1:0] emit_sel_reg,
    input wire [ 1:0] emit_next_sel,
    input wire [12:0] emit_clamped,
    input wire [12:0] clamped1,
    input wire [12:0] clamped2,
    input wire        cross1,
    input wire        cross2,
    input wire [10:0] stage_row_reg[0:2],
    input wire [ 2:0] stage_valid_reg,
    input wire        load_go,
    input wire [ 1:0] load_sel_reg,
    input wire        need_next,
    input wire [ 1:0] emit_count,
    input wire [ 1:0] emit_pack,
    input wire        window_end
);

    // A synchronous reset takes effect at the edge after it is seen, so
    // checks wait one more cycle.
    reg  rst_seen_reg;
    wire active = rst_n && rst_seen_reg;
    always @(posedge clk) begin
        rst_seen_reg <= rst_n;
    end

    // Every emitted row comes from the tile row held in its staging buffer
    a_row_staged: assert property (@(posedge clk) disable iff (!active)
        emit_go |-> (stage_row_reg[emit_sel_reg] == emit_clamped[12:2]));

    // A beat that crosses a tile row finds the next tile row in the next
    // buffer, and every beat but a window's last carries the full row count
    a_next_staged: assert property (@(posedge clk) disable iff (!active)
        (emit_go && need_next) |-> (stage_valid_reg[emit_next_sel]
        && (stage_row_reg[emit_next_sel] == stage_row_reg[emit_sel_reg] + 11'd1)));
    // The crossings found without the clamps agree with the clamped rows
    a_cross1: assert property (@(posedge clk) disable iff (!active)
        emit_go |-> (cross1 == (clamped1[12:2] != emit_clamped[12:2])));
    a_cross2: assert property (@(posedge clk) disable iff (!active)
        emit_go |-> (cross2 == (clamped2[12:2] != emit_clamped[12:2])));
    a_beat_rows: assert property (@(posedge clk) disable iff (!active)
        emit_go |-> ((emit_count != 2'd0) && (emit_count <= emit_pack)
        && (window_end || (emit_count == emit_pack))));

    // The loader writes only a free staging buffer, and both pointers stay
    // on the three buffers
    a_load_free: assert property (@(posedge clk) disable iff (!active)
        load_go |-> !stage_valid_reg[load_sel_reg]);
    a_stage_ptrs: assert property (@(posedge clk) disable iff (!active)
        (load_sel_reg != 2'd3) && (emit_sel_reg != 2'd3));

endmodule

// ----------------------------------------------------------------------------
// Motion vector derivation
// ----------------------------------------------------------------------------
module lv_mvd_chk (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  m_job_valid,
    input wire                  m_job_ready,
    input wire                  m_mvi_valid,
    input wire                  m_mvi_ready,
    input wire [ `LV_MVI_W-1:0] m_mvi_data,
    input wire [           1:0] m_mvi_quad,
    input wire                  m_mrec_valid,
    input wire                  m_mrec_ready,
    input wire [`LV_MEM_DW-1:0] m_mrec_data,
    input wire [           1:0] m_mrec_beat,
    input wire                  s_mbi_valid,
    input wire                  s_mbi_ready,
    input wire                  s_mvs_valid,
    input wire                  s_mvs_ready,
    input wire [           3:0] state_reg
);

    // A synchronous reset takes effect at the edge after it is seen, so
    // checks wait one more cycle.
    reg  rst_seen_reg;
    wire active = rst_n && rst_seen_reg;
    always @(posedge clk) begin
        rst_seen_reg <= rst_n;
    end

    a_mvi_stable: assert property (@(posedge clk) disable iff (!active)
        (active && m_mvi_valid && !m_mvi_ready) |=> (m_mvi_valid && $stable(m_mvi_data)
        && $stable(m_mvi_quad)));
    a_mrec_stable: assert property (@(posedge clk) disable iff (!active)
        (active && m_mrec_valid && !m_mrec_ready) |=> (m_mrec_valid && $stable(m_mrec_data)
        && $stable(m_mrec_beat)));
    a_mvi_quads: assert property (@(posedge clk) disable iff (!active)
        (m_mvi_valid && m_mvi_ready && (m_mvi_quad != 2'd3)) |=>
        (m_mvi_quad == $past(m_mvi_quad) + 2'd1));
    a_job_hold: assert property (@(posedge clk) disable iff (!active)
        (active && m_job_valid && !m_job_ready) |=> m_job_valid);
    a_mbi_hold: assume property (@(posedge clk) disable iff (!active)
        (active && s_mbi_valid && !s_mbi_ready) |=> s_mbi_valid);
    a_mvs_hold: assume property (@(posedge clk) disable iff (!active)
        (active && s_mvs_valid && !s_mvs_ready) |=> s_mvs_valid);
    a_state: assert property (@(posedge clk) disable iff (!active)
        state_reg <= 4'd9);

endmodule

// ----------------------------------------------------------------------------
// Record reader
// ----------------------------------------------------------------------------
module lv_rec_rd_chk (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       m_mbi_valid,
    input wire                       m_mbi_ready,
    input wire [      `LV_MBI_W-1:0] m_mbi_data,
    input wire                       m_coef_valid,
    input wire                       m_coef_ready,
    input wire [`LV_COEF_BEAT_W-1:0] m_coef_data,
    input wire                       m_mvs_valid,
    input wire                       m_mvs_ready,
    input wire [ `LV_REC_WORD_W-1:0] m_mvs_data,
    input wire [                1:0] half_busy_reg,
    input wire                       job_push,
    input wire                       job_ready,
    input wire [                1:0] word_ptr_reg,
    input wire [                2:0] consumed,
    input wire                       header_go,
    input wire                       head_stores,
    input wire                       half_pick,
    input wire                       release_valid,
    input wire                       release_half,
    input wire [               16:0] expected_reg,
    input wire [               16:0] total_reg,
    input wire                       m_coef_mb_last,
    input wire                       m_coef_blk_last,
    input wire [      `LV_CAT_W-1:0] m_coef_cat,
    input wire [                3:0] m_coef_idx,
    input wire [                2:0] m_coef_beat,
    input wire [                5:0] list_count_reg,
    input wire                       flush
);

    // A synchronous reset takes effect at the edge after it is seen, so
    // checks wait one more cycle.
    reg  rst_seen_reg;
    // The output streams are also cleared by a flush after an abort.
    wire active = rst_n && rst_seen_reg;
    always @(posedge clk) begin
        rst_seen_reg <= rst_n && !flush;
    end

    a_mbi_stable: assert property (@(posedge clk) disable iff (!active)
        (active && m_mbi_valid && !m_mbi_ready) |=> (m_mbi_valid && $stable(m_mbi_data)));
    a_coef_stable: assert property (@(posedge clk) disable iff (!active)
        (active && m_coef_valid && !m_coef_ready) |=> (m_coef_valid && $stable(m_coef_data)
        && $stable(m_coef_cat) && $stable(m_coef_idx) && $stable(m_coef_beat)
        && $stable(m_coef_blk_last) && $stable(m_coef_mb_last)));
    a_mvs_stable: assert property (@(posedge clk) disable iff (!active)
        (active && m_mvs_valid && !m_mvs_ready) |=> (m_mvs_valid && $stable(m_mvs_data)));
    a_job_room: assert property (@(posedge clk) disable iff (!active)
        job_push |-> job_ready);
    a_beat_words: assert property (@(posedge clk) disable iff (!active)
        ({1'b0, word_ptr_reg} + consumed) <= 3'd4);

    // Record buffer halves: stored only when free, released only when held
    a_half_free: assert property (@(posedge clk) disable iff (!active)
        (header_go && head_stores) |-> !half_busy_reg[half_pick]);
    a_half_release: assert property (@(posedge clk) disable iff (!active)
        release_valid |-> half_busy_reg[release_half]);

    // Never more MBs than the picture holds
    a_mb_count: assert property (@(posedge clk) disable iff (!active)
        expected_reg <= total_reg);

    // The last beat of an MB closes a block
    a_mb_last_block: assert property (@(posedge clk) disable iff (!active)
        (m_coef_valid && m_coef_mb_last) |-> m_coef_blk_last);

    // Beats of a block: one for both chroma DC blocks and for an empty MB,
    // eight for an 8x8 block, two for every other block
    a_single_beat: assert property (@(posedge clk) disable iff (!active)
        (m_coef_valid && ((m_coef_cat == `LV_CAT_CHROMA_DC) || (m_coef_cat == `LV_CAT_NONE)))
        |-> (m_coef_blk_last && (m_coef_beat == 3'd0) && (m_coef_idx == 4'd0)));
    a_none_alone: assert property (@(posedge clk) disable iff (!active)
        (m_coef_valid && (m_coef_cat == `LV_CAT_NONE)) |-> m_coef_mb_last);
    a_block_beats: assert property (@(posedge clk) disable iff (!active)
        (m_coef_valid && (m_coef_cat != `LV_CAT_CHROMA_DC) && (m_coef_cat != `LV_CAT_NONE)
        && (m_coef_cat != `LV_CAT_PCM) && (m_coef_cat != `LV_CAT_LUMA_8X8))
        |-> ((m_coef_beat <= 3'd1) && (m_coef_blk_last == (m_coef_beat == 3'd1))));
    a_8x8_beats: assert property (@(posedge clk) disable iff (!active)
        (m_coef_valid && (m_coef_cat == `LV_CAT_LUMA_8X8))
        |-> (m_coef_blk_last == (m_coef_beat == 3'd7)));
    a_dc_split: assert property (@(posedge clk) disable iff (!active)
        m_coef_valid |-> ((m_coef_cat != `LV_CAT_CB_DC) && (m_coef_cat != `LV_CAT_CR_DC)));

    // The block list of a record stays within its entries
    a_list_count: assert property (@(posedge clk) disable iff (!active)
        list_count_reg <= `LV_BLK_LIST_MAX);

    c_chroma_dc: cover property (@(posedge clk) disable iff (!active)
        m_coef_valid && m_coef_ready && (m_coef_cat == `LV_CAT_CHROMA_DC));

endmodule

// ----------------------------------------------------------------------------
// Record reader jobs and covers
// ----------------------------------------------------------------------------
module lv_rec_job_chk (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    decoded,
    input wire                    cover_open_reg,
    input wire                    cover_close,
    input wire [            16:0] cover_end_reg,
    input wire [`LV_MBADDR_W-1:0] expected
);

    // A synchronous reset takes effect at the edge after it is seen, so
    // checks wait one more cycle.
    reg  rst_seen_reg;
    wire active = rst_n && rst_seen_reg;
    always @(posedge clk) begin
        rst_seen_reg <= rst_n;
    end

    // No cover of an error record outlives its slice into the MBs of the
    // next slice taken from their records
    a_cover_decode: assert property (@(posedge clk) disable iff (!active)
        decoded |-> (!cover_open_reg && (cover_end_reg <= expected)));

    c_cover_close: cover property (@(posedge clk) disable iff (!active)
        cover_close && cover_open_reg);
endmodule

// ----------------------------------------------------------------------------
// Record reader rate on fully coded MBs
// ----------------------------------------------------------------------------
// An MB is charged the cycles from the last coefficient beat of the MB
// before it, or from its own MB information when no MB was open, to its own
// last coefficient beat. Cycles in which the coefficient output is held by
// its consumer are not charged, nor those in which no coefficient is offered
// while the ring has no beat or the MB information or motion syntax output is
// held.
module lv_rec_rd_rate (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 m_mbi_valid,
    input wire                 m_mbi_ready,
    input wire [`LV_MBI_W-1:0] m_mbi_data,
    input wire                 m_mvs_valid,
    input wire                 m_mvs_ready,
    input wire                 m_coef_valid,
    input wire                 m_coef_ready,
    input wire                 m_coef_mb_last,
    input wire                 beat_valid
);
    bit     full_queue[$];
    longint own;
    longint full_mbs;
    longint full_cycles;
    longint full_max;
    longint all_mbs;
    longint all_cycles;

    function automatic bit fully_coded(logic [`LV_MBI_W-1:0] mbi);
        return (mbi[`LV_MBI_CBP_LUMA] == 4'hF) && (mbi[`LV_MBI_CBP_CHROMA] == 2'd2)
            && (mbi[`LV_MBI_KIND] != `LV_KIND_I_PCM) && !mbi[`LV_MBI_CONCEAL];
    endfunction

    always @(posedge clk) begin
        bit full;
        bit held;
        if (!rst_n) begin
            full_queue.delete();
            own         = 0;
            full_mbs    = 0;
            full_cycles = 0;
            full_max    = 0;
            all_mbs     = 0;
            all_cycles  = 0;
        end else begin
            held = (m_coef_valid && !m_coef_ready) || (!m_coef_valid && (!beat_valid
                || (m_mbi_valid && !m_mbi_ready) || (m_mvs_valid && !m_mvs_ready)));
            if (!held) own = own + 1;
            if (m_mbi_valid && m_mbi_ready) begin
                if (full_queue.size() == 0) own = 1;
                full_queue.push_back(fully_coded(m_mbi_data));
            end
            if (m_coef_valid && m_coef_ready && m_coef_mb_last) begin
                full = (full_queue.size() != 0) ? full_queue.pop_front() : 1'b0;
                all_mbs    += 1;
                all_cycles += own;
                if (full) begin
                    full_mbs    += 1;
                    full_cycles += own;
                    if (own > full_max) full_max = own;
                end
                own = 0;
            end
        end
    end

    final begin
        if (all_mbs != 0)
            $display("RATE rec_rd %m: mbs=%0d cycles_per_mb=%0.1f full_mbs=%0d full_per_mb=%0.1f full_max=%0d",
                     all_mbs, real'(all_cycles) / all_mbs, full_mbs,
                     (full_mbs != 0) ? real'(full_cycles) / full_mbs : 0.0, full_max);
    end
endmodule

// ----------------------------------------------------------------------------
// Coefficient unpack of the record reader
// ----------------------------------------------------------------------------
module lv_rec_unpack_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       start,
    input wire       walk_reg,
    input wire       last_issue,
    input wire       read_go,
    input wire [8:0] read_index,
    input wire [8:0] length_reg,
    input wire       scatter_valid_reg,
    input wire       scatter_sel_reg,
    input wire       scatter_pair_reg,
    input wire [1:0] dense_full_reg,
    input wire       pcm_go,
    input wire       issue,
    input wire       join_cr,
    input wire       pair
);

    // A synchronous reset takes effect at the edge after it is seen, so
    // checks wait one more cycle.
    reg  rst_seen_reg;
    wire active = rst_n && rst_seen_reg;
    always @(posedge clk) begin
        rst_seen_reg <= rst_n;
    end

    // Levels land only in a dense block that no beat is leaving from
    a_scatter_free: assert property (@(posedge clk) disable iff (!active)
        scatter_valid_reg |-> !dense_full_reg[scatter_sel_reg]);

    // Reads start inside the record, and a walk starts only as the one
    // before ends
    a_read_inside: assert property (@(posedge clk) disable iff (!active)
        read_go |-> (read_index < length_reg));
    a_start_after: assert property (@(posedge clk) disable iff (!active)
        start |-> (!walk_reg || last_issue));

    // I_PCM beats follow every block before them
    a_pcm_alone: assert property (@(posedge clk) disable iff (!active)
        pcm_go |-> (!walk_reg && !scatter_valid_reg && (dense_full_reg == 2'b00)));

    c_dc_pair: cover property (@(posedge clk) disable iff (!active)
        scatter_valid_reg && scatter_pair_reg);
    c_dc_two_reads: cover property (@(posedge clk) disable iff (!active)
        issue && join_cr && !pair);
    c_restart: cover property (@(posedge clk) disable iff (!active)
        start && last_issue);
endmodule

// ----------------------------------------------------------------------------
// Record ring prefetch
// ----------------------------------------------------------------------------
module lv_rec_ring_chk (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  m_rec_arvalid,
    input wire                  m_rec_arready,
    input wire [`LV_ADDR_W-1:0] m_rec_araddr,
    input wire [           2:0] m_rec_arlen,
    input wire [ `LV_POS_W-1:0] ring_ack_pos,
    input wire [ `LV_POS_W-1:0] fetch_pos_reg,
    input wire                  form,
    input wire [           3:0] burst_beats,
    input wire [           6:0] used
);

    // A synchronous reset takes effect at the edge after it is seen, so
    // checks wait one more cycle.
    reg  rst_seen_reg;
    wire active = rst_n && rst_seen_reg;
    always @(posedge clk) begin
        rst_seen_reg <= rst_n;
    end

    // Reads stay below the acknowledged position and inside one 256-byte block
    wire [`LV_POS_W-1:0] gap = ring_ack_pos - fetch_pos_reg;
    a_below_ack: assert property (@(posedge clk) disable iff (!active)
        form |-> (!gap[31] && (gap >= {23'd0, burst_beats, 5'd0})));
    a_block: assert property (@(posedge clk) disable iff (!active)
        m_rec_arvalid |-> (({1'b0, m_rec_araddr[7:5]} + {1'b0, m_rec_arlen}) <= 4'd7));
    a_ar_stable: assert property (@(posedge clk) disable iff (!active)
        (active && m_rec_arvalid && !m_rec_arready) |=> (m_rec_arvalid && $stable(m_rec_araddr)
        && $stable(m_rec_arlen)));
    a_credits: assert property (@(posedge clk) disable iff (!active)
        used <= 7'd64);

endmodule

// ----------------------------------------------------------------------------
// Engine
// ----------------------------------------------------------------------------
module lv_engine_chk (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    m_done_valid,
    input wire                    m_done_ready,
    input wire [`LV_RESULT_W-1:0] m_done_result,
    input wire [ `LV_FLAGS_W-1:0] m_done_flags,
    input wire                    s_start_valid,
    input wire                    s_start_ready,
    input wire [  `LV_TROW_W-1:0] progress,
    input wire [   `LV_MBY_W-1:0] height_reg,
    input wire                    fence_active_reg,
    input wire                    fence_clear,
    input wire                    aborted_reg,
    input wire                    flush_reg,
    input wire                    m_ref_arvalid,
    input wire                    m_ref_rvalid
);

    // A synchronous reset takes effect at the edge after it is seen, so
    // checks wait one more cycle.
    reg  rst_seen_reg;
    wire active = rst_n && rst_seen_reg;
    always @(posedge clk) begin
        rst_seen_reg <= rst_n;
    end

    a_done_stable: assert property (@(posedge clk) disable iff (!active)
        (active && m_done_valid && !m_done_ready) |=> (m_done_valid && $stable(m_done_result)
        && $stable(m_done_flags)));

    // Every picture ends with full progress, whatever its result
    a_done_progress: assert property (@(posedge clk) disable iff (!active)
        m_done_valid |-> (progress == {height_reg, 2'b00}));

    // A timeout carries its flag
    a_timeout_flag: assert property (@(posedge clk) disable iff (!active)
        (m_done_valid && (m_done_result == `LV_RESULT_TIMEOUT)) |->
        m_done_flags[`LV_ERRF_WD_RE]);

    a_fence_clear: assert property (@(posedge clk) disable iff (!active)
        (fence_clear && !(s_start_valid && s_start_ready)) |=> !fence_active_reg);

    // The pipeline is cleared only with no reference read presented or due
    a_flush_idle: assert property (@(posedge clk) disable iff (!active)
        flush_reg |-> (!m_ref_arvalid && !m_ref_rvalid));

    a_abort_result: assert property (@(posedge clk) disable iff (!active)
        (m_done_valid && aborted_reg) |-> (m_done_result == `LV_RESULT_TIMEOUT));

endmodule

// ----------------------------------------------------------------------------
// Decoded MBs ahead of the abort fill
// ----------------------------------------------------------------------------
module lv_engine_rows_chk #(
    parameter DEPTH = 16
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   held_reg,
    input wire [  `LV_MBY_W-1:0] follow_row_reg,
    input wire [  `LV_MBY_W-1:0] fill_row_reg,
    input wire [$clog2(DEPTH):0] count_reg,
    input wire                   ones_valid_reg,
    input wire [            6:0] ones_reg
);

    // A synchronous reset takes effect at the edge after it is seen, so
    // checks wait one more cycle.
    reg  rst_seen_reg;
    wire active = rst_n && rst_seen_reg;
    always @(posedge clk) begin
        rst_seen_reg <= rst_n;
    end

    // The boundary row is never passed, so its bits stay in their slot
    a_boundary_kept: assert property (@(posedge clk) disable iff (!active)
        held_reg |-> (follow_row_reg <= fill_row_reg));
    a_rows_held: assert property (@(posedge clk) disable iff (!active)
        count_reg <= DEPTH);

    c_partial_row: cover property (@(posedge clk) disable iff (!active)
        ones_valid_reg && (ones_reg != 7'd0));
endmodule

// ----------------------------------------------------------------------------
// FIFO in a RAM
// ----------------------------------------------------------------------------
module lv_deep_fifo_chk #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input wire             clk,
    input wire             rst_n,
    input wire             s_valid,
    input wire             s_ready,
    input wire [WIDTH-1:0] s_data,
    input wire             m_valid,
    input wire             m_ready,
    input wire [WIDTH-1:0] m_data,
    input wire [ ADDR_W:0] stored
);

    // A synchronous reset takes effect at the edge after it is seen, so
    // checks wait one more cycle.
    reg  rst_seen_reg;
    wire active = rst_n && rst_seen_reg;
    always @(posedge clk) begin
        rst_seen_reg <= rst_n;
    end

    // The pointers wrap by their width, so the depth is a power of two
    initial begin
        if ((1 << ADDR_W) != DEPTH) begin
            $error("lv_deep_fifo depth %0d is not a power of two", DEPTH);
        end
    end

    a_stored: assert property (@(posedge clk) disable iff (!active)
        stored <= DEPTH);
    a_full: assert property (@(posedge clk) disable iff (!active)
        (stored == DEPTH) |-> !s_ready);
    a_ready: assert property (@(posedge clk) disable iff (!active)
        (stored != DEPTH) |-> s_ready);
    a_in_stable: assume property (@(posedge clk) disable iff (!active)
        (active && s_valid && !s_ready) |=> (s_valid && $stable(s_data)));
    a_out_stable: assert property (@(posedge clk) disable iff (!active)
        (active && m_valid && !m_ready) |=> (m_valid && $stable(m_data)));

    c_full: cover property (@(posedge clk) disable iff (!active)
        stored == DEPTH);

endmodule

// ----------------------------------------------------------------------------
// Binds
// ----------------------------------------------------------------------------
bind lv_inter lv_inter_chk u_lv_inter_chk (.*);
bind lv_ref_fetch lv_ref_fetch_chk u_lv_ref_fetch_chk (.*);
bind lv_ref_lane lv_ref_lane_chk u_lv_ref_lane_chk (.*);
bind lv_ref_l1 lv_ref_l1_chk u_lv_ref_l1_chk (.*);
bind lv_ref_asm lv_ref_asm_chk u_lv_ref_asm_chk (.*);
bind lv_ref_ids lv_ref_ids_chk u_lv_ref_ids_chk (.*);
bind lv_mvd lv_mvd_chk u_lv_mvd_chk (.*);
bind lv_rec_rd lv_rec_rd_chk u_lv_rec_rd_chk (.*);
bind lv_rec_rd lv_rec_rd_rate u_lv_rec_rd_rate (.*);
bind lv_rec_job lv_rec_job_chk u_lv_rec_job_chk (.*);
bind lv_rec_unpack lv_rec_unpack_chk u_lv_rec_unpack_chk (.*);
bind lv_rec_ring lv_rec_ring_chk u_lv_rec_ring_chk (.*);
bind lv_engine lv_engine_chk u_lv_engine_chk (.*);
bind lv_engine_rows lv_engine_rows_chk #(.DEPTH(DEPTH)) u_lv_engine_rows_chk (.*);
bind lv_deep_fifo lv_deep_fifo_chk #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_lv_deep_fifo_chk (.*);
