// ============================================================================
// lv_pixel_chk.sv : bound checkers of the pixel reconstruction units
// ============================================================================
`include "lv_defs.vh"

// ----------------------------------------------------------------------------
// Inverse quantization and transform
// ----------------------------------------------------------------------------
module lv_iqit_chk (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       s_mbi_valid,
    input wire                       s_mbi_ready,
    input wire [      `LV_MBI_W-1:0] s_mbi_data,
    input wire                       s_coef_valid,
    input wire                       s_coef_ready,
    input wire [`LV_COEF_BEAT_W-1:0] s_coef_data,
    input wire [      `LV_CAT_W-1:0] s_coef_cat,
    input wire                       s_coef_blk_last,
    input wire                       s_coef_mb_last,
    input wire                       m_res_valid,
    input wire                       m_res_ready,
    input wire [   16*`LV_RES_W-1:0] m_res_data,
    input wire [ `LV_PRED_BLK_W-1:0] m_res_blk,
    input wire                       m_res_zero,
    input wire                       m_res_pcm,
        input wire                       m_res_mb_last
);
    reg [4:0] expect_blk_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            expect_blk_reg <= 5'd0;
        end else if (m_res_valid && m_res_ready) begin
            expect_blk_reg <= (expect_blk_reg == 5'd23) ? 5'd0 : expect_blk_reg + 5'd1;
        end
    end

    // Handshakes
    a_mbi_in_stable: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && s_mbi_valid && !s_mbi_ready) |=> (s_mbi_valid && $stable(s_mbi_data)));
    a_coef_in_stable: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && s_coef_valid && !s_coef_ready) |=>
        (s_coef_valid && $stable(s_coef_data) && $stable(s_coef_cat) && $stable(s_coef_mb_last)));
    a_res_stable: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && m_res_valid && !m_res_ready) |=> (m_res_valid && $stable(m_res_data) &&
        $stable(m_res_blk) && $stable(m_res_zero) && $stable(m_res_pcm)));

    // Both chroma DC blocks come in one beat
    a_chroma_dc_beat: assert property (@(posedge clk) disable iff (!rst_n)
        (s_coef_valid && (s_coef_cat == `LV_CAT_CHROMA_DC)) |-> s_coef_blk_last);

    // Block order and markers
    a_res_order: assert property (@(posedge clk) disable iff (!rst_n)
        m_res_valid |-> (m_res_blk == expect_blk_reg));
    a_res_mb_last: assert property (@(posedge clk) disable iff (!rst_n)
        m_res_valid |-> (m_res_mb_last == (m_res_blk == 5'd23)));
    

    // Payload rules
    a_zero_data: assert property (@(posedge clk) disable iff (!rst_n)
        (m_res_valid && m_res_zero) |-> (m_res_data == {16 * `LV_RES_W{1'b0}}));
    a_pcm_not_zero: assert property (@(posedge clk) disable iff (!rst_n)
        (m_res_valid && m_res_pcm) |-> !m_res_zero);
    

    c_pcm: cover property (@(posedge clk) disable iff (!rst_n) m_res_valid && m_res_pcm);
    
    c_zero: cover property (@(posedge clk) disable iff (!rst_n) m_res_valid && m_res_zero);
    c_backpressure: cover property (@(posedge clk) disable iff (!rst_n)
        m_res_valid && !m_res_ready);
endmodule

// ----------------------------------------------------------------------------
// Inverse transform rate on fully coded MBs
// ----------------------------------------------------------------------------
// An MB is charged every cycle in which the walker moves on it: an item
// issued, a beat taken or a planned wait. Cycles spent waiting for a beat or
// for the output are not charged.
module lv_iqit_rate (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 s_mbi_valid,
    input wire                 s_mbi_ready,
    input wire [`LV_MBI_W-1:0] s_mbi_data,
    input wire                 advance,
    input wire                 coef_valid,
    input wire                 mb_done_reg,
    input wire [          3:0] state_reg
);
    localparam W_IDLE = 4'd0;
    localparam W_END = 4'd6;
    localparam W_PCM_EMIT = 4'd8;

    bit     full_reg;
    bit     open_reg;
    longint own;
    longint full_mbs;
    longint full_cycles;
    longint full_max;
    longint all_mbs;
    longint all_cycles;

    wire walking = (state_reg != W_IDLE) && (state_reg != W_END);
    wire moving = advance && walking && (coef_valid || mb_done_reg || (state_reg == W_PCM_EMIT));

    always @(posedge clk) begin
        if (!rst_n) begin
            open_reg    = 0;
            full_reg    = 0;
            own         = 0;
            full_mbs    = 0;
            full_cycles = 0;
            full_max    = 0;
            all_mbs     = 0;
            all_cycles  = 0;
        end else begin
            if (moving) own = own + 1;
            if (s_mbi_valid && s_mbi_ready) begin
                if (open_reg) begin
                    all_mbs    += 1;
                    all_cycles += own;
                    if (full_reg) begin
                        full_mbs    += 1;
                        full_cycles += own;
                        if (own > full_max) full_max = own;
                    end
                end
                open_reg = 1;
                own      = 0;
                full_reg = (s_mbi_data[`LV_MBI_CBP_LUMA] == 4'hF)
                    && (s_mbi_data[`LV_MBI_CBP_CHROMA] == 2'd2)
                    && (s_mbi_data[`LV_MBI_KIND] != `LV_KIND_I_PCM)
                    && !s_mbi_data[`LV_MBI_CONCEAL];
            end
        end
    end

    final begin
        if (all_mbs != 0)
            $display("RATE iqit %m: mbs=%0d cycles_per_mb=%0.1f full_mbs=%0d full_per_mb=%0.1f full_max=%0d",
                     all_mbs, real'(all_cycles) / all_mbs, full_mbs,
                     (full_mbs != 0) ? real'(full_cycles) / full_mbs : 0.0, full_max);
    end
endmodule

// ----------------------------------------------------------------------------
// Intra prediction and reconstruction
// ----------------------------------------------------------------------------
module lv_intra_chk (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       s_mbi_valid,
    input wire                       s_mbi_ready,
    input wire [      `LV_MBI_W-1:0] s_mbi_data,
    input wire                       s_res_valid,
    input wire                       s_res_ready,
    input wire [   16*`LV_RES_W-1:0] s_res_data,
    input wire [ `LV_PRED_BLK_W-1:0] s_res_blk,
    input wire                       s_res_mb_last,
    input wire                       s_pred_valid,
    input wire                       s_pred_ready,
    input wire [`LV_PRED_BEAT_W-1:0] s_pred_data,
    input wire [ `LV_PRED_BLK_W-1:0] s_pred_blk,
    input wire                       m_rec_valid,
    input wire                       m_rec_ready,
    input wire [`LV_PRED_BEAT_W-1:0] m_rec_data,
    input wire [ `LV_PRED_BLK_W-1:0] m_rec_blk,
    input wire                       m_rec_mb_last,
    input wire [      `LV_MBI_W-1:0] m_rec_mbi,
    input wire                       mbi_out_valid,
    input wire [                4:0] blk_reg,
    input wire                       use_stream,
    input wire [                3:0] state_reg,
    input wire [     `LV_KIND_W-1:0] kind_reg,
    input wire                       t8x8_reg,
    input wire                       out_ready
);
    localparam M_PRED = 4'd7;
    localparam M_RECON = 4'd8;
    localparam M_FILT8 = 4'd10;
    localparam M_PRED8 = 4'd11;

    reg [4:0] expect_blk_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            expect_blk_reg <= 5'd0;
        end else if (m_rec_valid && m_rec_ready) begin
            expect_blk_reg <= (expect_blk_reg == 5'd23) ? 5'd0 : expect_blk_reg + 5'd1;
        end
    end

    // Handshakes
    a_mbi_in_stable: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && s_mbi_valid && !s_mbi_ready) |=> (s_mbi_valid && $stable(s_mbi_data)));
    a_res_in_stable: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && s_res_valid && !s_res_ready) |=> (s_res_valid && $stable(s_res_data) &&
        $stable(s_res_blk)));
    a_pred_in_stable: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && s_pred_valid && !s_pred_ready) |=> (s_pred_valid && $stable(s_pred_data) &&
        $stable(s_pred_blk)));
    a_rec_stable: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && m_rec_valid && !m_rec_ready) |=> (m_rec_valid && $stable(m_rec_data) &&
        $stable(m_rec_blk) && $stable(m_rec_mbi)));

    // Streams line up with the block being reconstructed
    a_res_blk: assert property (@(posedge clk) disable iff (!rst_n)
        (s_res_valid && s_res_ready) |-> (s_res_blk == blk_reg));
    a_res_last: assert property (@(posedge clk) disable iff (!rst_n)
        (s_res_valid && s_res_ready) |-> (s_res_mb_last == (blk_reg == 5'd23)));
    a_pred_blk: assert property (@(posedge clk) disable iff (!rst_n)
        (s_pred_valid && s_pred_ready) |-> (s_pred_blk == blk_reg));
    a_pred_inter_only: assert property (@(posedge clk) disable iff (!rst_n)
        s_pred_ready |-> use_stream);

    // Output order and MB information
    a_rec_order: assert property (@(posedge clk) disable iff (!rst_n)
        m_rec_valid |-> (m_rec_blk == expect_blk_reg));
    a_rec_mb_last: assert property (@(posedge clk) disable iff (!rst_n)
        m_rec_valid |-> (m_rec_mb_last == (m_rec_blk == 5'd23)));
    a_rec_mbi_present: assert property (@(posedge clk) disable iff (!rst_n)
        m_rec_valid |-> mbi_out_valid);
    a_rec_mbi_held: assert property (@(posedge clk) disable iff (!rst_n)
        (m_rec_valid && m_rec_ready && !m_rec_mb_last) |=>
        (!m_rec_valid || $stable(m_rec_mbi)));

    // Own cycles of each 4x4 block: those spent predicting and reconstructing
    // it, less the cycles that wait for a residual block or for room in the
    // output queue
    reg  [3:0] block_own_reg;
    wire       block_state = (state_reg == M_PRED) || (state_reg == M_RECON) ||
        (state_reg == M_FILT8) || (state_reg == M_PRED8);
    wire       block_wait = (state_reg == M_RECON) && (!s_res_valid || !out_ready);
    wire       block_done = (state_reg == M_RECON) && s_res_valid && out_ready;
    wire       i4x4_luma = (kind_reg == `LV_KIND_I_NXN) && !t8x8_reg && !blk_reg[4];

    always @(posedge clk) begin
        if (!rst_n || block_done) begin
            block_own_reg <= 4'd0;
        end else if (block_state && !block_wait && block_own_reg != 4'd15) begin
            block_own_reg <= block_own_reg + 4'd1;
        end
    end

    // An I4x4 MB takes at most four own cycles a 4x4 block
    a_i4x4_block_cycles: assert property (@(posedge clk) disable iff (!rst_n)
        (block_done && i4x4_luma) |-> (block_own_reg < 4'd4));
    c_i4x4_block: cover property (@(posedge clk) disable iff (!rst_n) block_done && i4x4_luma);

    c_inter: cover property (@(posedge clk) disable iff (!rst_n) s_pred_valid && s_pred_ready);
    c_backpressure: cover property (@(posedge clk) disable iff (!rst_n)
        m_rec_valid && !m_rec_ready);
endmodule

// ----------------------------------------------------------------------------
// Deblocking
// ----------------------------------------------------------------------------
module lv_deblock_chk (
    input wire                       clk,
    input wire                       rst_n,
    input wire [      `LV_MBX_W-1:0] pic_width_mbs,
    input wire [      `LV_MBY_W-1:0] pic_height_mbs,
    input wire                       s_rec_valid,
    input wire                       s_rec_ready,
    input wire [`LV_PRED_BEAT_W-1:0] s_rec_data,
    input wire [ `LV_PRED_BLK_W-1:0] s_rec_blk,
    input wire                       s_mvi_valid,
    input wire                       s_mvi_ready,
    input wire [      `LV_MVI_W-1:0] s_mvi_data,
    input wire [                1:0] s_mvi_quad,
    input wire                       m_tile_valid,
    input wire                       m_tile_ready,
    input wire [`LV_TILE_BEAT_W-1:0] m_tile_data,
    input wire                       m_tile_plane,
    input wire [      `LV_MBX_W-1:0] m_tile_x,
    input wire [     `LV_TROW_W-1:0] m_tile_row,
    input wire                       m_tile_half,
    input wire                       m_tile_last,
    input wire [                3:0] state_reg,
    input wire [                1:0] cur_slot_reg,
    input wire [                1:0] lines_we,
    input wire                       rec_we,
    input wire                       out_busy,
    input wire [                1:0] out_busy_slot
);
    localparam F_IDLE = 4'd0;
    localparam F_OPS = 4'd3;
    localparam F_DRAIN = 4'd4;

    reg [1:0] expect_quad_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            expect_quad_reg <= 2'd0;
        end else if (s_mvi_valid && s_mvi_ready) begin
            expect_quad_reg <= expect_quad_reg + 2'd1;
        end
    end

    // Handshakes
    a_rec_in_stable: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && s_rec_valid && !s_rec_ready) |=> (s_rec_valid && $stable(s_rec_data) &&
        $stable(s_rec_blk)));
    a_mvi_in_stable: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && s_mvi_valid && !s_mvi_ready) |=> (s_mvi_valid && $stable(s_mvi_data) &&
        $stable(s_mvi_quad)));
    a_tile_stable: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && m_tile_valid && !m_tile_ready) |=> (m_tile_valid && $stable(m_tile_data) &&
        $stable(m_tile_plane) && $stable(m_tile_x) && $stable(m_tile_row) &&
        $stable(m_tile_half) && $stable(m_tile_last)));

    // Motion quadrants arrive in order
    a_mvi_order: assert property (@(posedge clk) disable iff (!rst_n)
        (s_mvi_valid && s_mvi_ready) |-> (s_mvi_quad == expect_quad_reg));

    // Tiles stay inside the picture and come as two halves
    a_tile_x: assert property (@(posedge clk) disable iff (!rst_n)
        m_tile_valid |-> (m_tile_x < pic_width_mbs));
    a_tile_row: assert property (@(posedge clk) disable iff (!rst_n)
        m_tile_valid |-> (m_tile_plane ? (m_tile_row < {1'b0, pic_height_mbs, 1'b0}) :
        (m_tile_row < {pic_height_mbs, 2'b00})));
    a_tile_halves: assert property (@(posedge clk) disable iff (!rst_n)
        (m_tile_valid && m_tile_ready && !m_tile_half) |=>
        (!m_tile_valid || (m_tile_half && $stable(m_tile_x) && $stable(m_tile_row) &&
        $stable(m_tile_plane))));
    a_tile_last_half: assert property (@(posedge clk) disable iff (!rst_n)
        (m_tile_valid && m_tile_last) |-> (m_tile_half && m_tile_plane));

    // Filter writes only while operations run
    a_filter_window: assert property (@(posedge clk) disable iff (!rst_n)
        (|lines_we) |-> (state_reg == F_OPS || state_reg == F_DRAIN));
    a_tile_from_job: assert property (@(posedge clk) disable iff (!rst_n)
        m_tile_valid |-> out_busy);

    // An output job holds one of the two slots before the current one, so
    // the input slot and the current slot are never read out
    a_job_slot: assert property (@(posedge clk) disable iff (!rst_n)
        (out_busy && state_reg != F_IDLE) |-> ((out_busy_slot == cur_slot_reg - 2'd1) ||
        (out_busy_slot == cur_slot_reg - 2'd2) || (out_busy_slot == cur_slot_reg)));
    a_input_slot_free: assert property (@(posedge clk) disable iff (!rst_n)
        (rec_we && out_busy) |-> (out_busy_slot != cur_slot_reg + 2'd1));

    c_tile_last: cover property (@(posedge clk) disable iff (!rst_n)
        m_tile_valid && m_tile_ready && m_tile_last);
    c_tile_backpressure: cover property (@(posedge clk) disable iff (!rst_n)
        m_tile_valid && !m_tile_ready);
endmodule

module lv_iqit_order_chk (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       m_res_valid,
    input wire [ `LV_PRED_BLK_W-1:0] m_res_blk,
    input wire                       from_idct8,
    input wire [ `LV_PRED_BLK_W-1:0] idct8_blk,
    input wire [ 16*`LV_RES_W+6:0]   queue_data,
    input wire [                3:0] queue_count
);
    // Each block comes from the transform its MB uses
    a_idct8_blk: assert property (@(posedge clk) disable iff (!rst_n)
        (m_res_valid && from_idct8) |-> (idct8_blk == m_res_blk));
    a_queue_blk: assert property (@(posedge clk) disable iff (!rst_n)
        (m_res_valid && !from_idct8) |-> (queue_data[16*`LV_RES_W+:5] == m_res_blk));
    a_idct8_luma: assert property (@(posedge clk) disable iff (!rst_n)
        (m_res_valid && from_idct8) |-> !m_res_blk[4]);
    a_queue_bound: assert property (@(posedge clk) disable iff (!rst_n)
        queue_count <= 4'd8);

    c_t8x8: cover property (@(posedge clk) disable iff (!rst_n) m_res_valid && from_idct8);
endmodule

// ----------------------------------------------------------------------------
// Write-back
// ----------------------------------------------------------------------------
module lv_writeback_chk (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       abort_request,
    input wire                       s_start_valid,
    input wire                       s_start_ready,
    input wire                       s_tile_valid,
    input wire                       s_tile_ready,
    input wire [`LV_TILE_BEAT_W-1:0] s_tile_data,
    input wire                       s_mrec_valid,
    input wire                       s_mrec_ready,
    input wire [     `LV_MEM_DW-1:0] s_mrec_data,
    input wire                       m_wb_awvalid,
    input wire                       m_wb_awready,
    input wire [     `LV_ADDR_W-1:0] m_wb_awaddr,
    input wire [  `LV_MEM_LEN_W-1:0] m_wb_awlen,
    input wire                       m_wb_wvalid,
    input wire                       m_wb_wready,
    input wire [     `LV_MEM_DW-1:0] m_wb_wdata,
    input wire [     `LV_MEM_SW-1:0] m_wb_wstrb,
    input wire                       m_wb_wlast,
    input wire                       m_wb_bvalid,
    input wire                       m_wb_bready,
    input wire                       m_rc_awvalid,
    input wire                       m_rc_awready,
    input wire [     `LV_ADDR_W-1:0] m_rc_awaddr,
    input wire [  `LV_MEM_LEN_W-1:0] m_rc_awlen,
    input wire                       m_rc_wvalid,
    input wire                       m_rc_wready,
    input wire [     `LV_MEM_SW-1:0] m_rc_wstrb,
    input wire [     `LV_TROW_W-1:0] progress,
    input wire                       m_done_valid,
    input wire                       m_done_ready,
    input wire [`LV_FLAGS_W-1:0]     m_done_flags,
    input wire [     `LV_ADDR_W-1:0] base_reg,
    input wire [       `LV_ADDR_W:0] end_reg,
    input wire [      `LV_MBY_W-1:0] height_reg,
    input wire [                2:0] state_reg
);
    localparam S_IDLE = 3'd0;
    localparam S_LAYOUT = 3'd1;

    // One bit wider than an address, so a burst at the top cannot wrap
    wire [`LV_ADDR_W:0] burst_end = {1'b0, m_wb_awaddr} + {{(`LV_ADDR_W - 8) {1'b0}},
        m_wb_awlen + 4'd1, 5'd0};
    wire [`LV_ADDR_W:0] burst_last = burst_end - 1'b1;

    // Handshakes
    a_tile_in_stable: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && !abort_request && s_tile_valid && !s_tile_ready) |=>
        (s_tile_valid && $stable(s_tile_data)));
    a_mrec_in_stable: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && !abort_request && s_mrec_valid && !s_mrec_ready) |=>
        (s_mrec_valid && $stable(s_mrec_data)));
    a_aw_stable: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && m_wb_awvalid && !m_wb_awready) |=> (m_wb_awvalid && $stable(m_wb_awaddr) &&
        $stable(m_wb_awlen)));
    a_w_stable: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && m_wb_wvalid && !m_wb_wready) |=> (m_wb_wvalid && $stable(m_wb_wdata) &&
        $stable(m_wb_wlast)));
    a_done_stable: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && m_done_valid && !m_done_ready) |=> (m_done_valid && $stable(m_done_flags)));

    // Every burst is aligned, inside one 256-byte block and inside the buffer
    a_aw_aligned: assert property (@(posedge clk) disable iff (!rst_n)
        m_wb_awvalid |-> (m_wb_awaddr[4:0] == 5'd0));
    a_aw_block: assert property (@(posedge clk) disable iff (!rst_n)
        m_wb_awvalid |-> (m_wb_awaddr[`LV_ADDR_W-1:8] == burst_last[`LV_ADDR_W-1:8]));
    a_aw_inside: assert property (@(posedge clk) disable iff (!rst_n)
        m_wb_awvalid |-> ((m_wb_awaddr >= base_reg) && (burst_end <= end_reg)));

    // Progress only grows within a picture and ends at the full height
    a_progress_monotonic: assert property (@(posedge clk) disable iff (!rst_n)
        (state_reg != S_IDLE && state_reg != S_LAYOUT && $past(state_reg) != S_IDLE) |->
        (progress >= $past(progress)));
    a_progress_bound: assert property (@(posedge clk) disable iff (!rst_n)
        (state_reg != S_IDLE) |-> (progress <= {height_reg, 2'b00}));
    a_done_full: assert property (@(posedge clk) disable iff (!rst_n)
        m_done_valid |-> (progress == {height_reg, 2'b00}));
    a_start_idle: assert property (@(posedge clk) disable iff (!rst_n)
        s_start_ready |-> (state_reg == S_IDLE));

    c_combined: cover property (@(posedge clk) disable iff (!rst_n)
        m_wb_awvalid && m_wb_awlen == 3'd7);
    c_bounds_flag: cover property (@(posedge clk) disable iff (!rst_n)
        m_done_valid && m_done_flags[`LV_ERRF_WR_BOUNDS]);

    // ------------------------------------------------------------------------
    // Every byte written at most once a picture, on both write ports
    // ------------------------------------------------------------------------
    // Bursts are paired with their data beats in order on each port. A burst
    // entry holds its address in bits 47:0 and its length above.
    localparam int BEAT_BYTES = `LV_MEM_DW / 8;

    longint                 burst_queue [2][$];
    logic [`LV_MEM_SW-1:0]  strobe_queue[2][$];
    logic [`LV_MEM_SW-1:0]  written     [longint];

    task automatic take_writes(input int port);
        while (burst_queue[port].size() != 0 &&
               strobe_queue[port].size() > (burst_queue[port][0] >> 48)) begin
            longint entry;
            longint address;
            entry   = burst_queue[port].pop_front();
            address = entry & 64'h0000_ffff_ffff_ffff;
            for (longint beat = 0; beat <= (entry >> 48); beat++) begin
                logic [`LV_MEM_SW-1:0] strobe;
                logic [`LV_MEM_SW-1:0] earlier;
                longint word;
                strobe = strobe_queue[port].pop_front();
                word   = address / BEAT_BYTES + beat;
                earlier = written.exists(word) ? written[word] : '0;
                a_write_once: assert ((earlier & strobe) == '0)
                else
                    $error("%s port writes bytes %h of the word at %h again in one picture",
                           port == 0 ? "raw" : "copy", earlier & strobe, word * BEAT_BYTES);
                written[word] = earlier | strobe;
            end
        end
    endtask

    always @(posedge clk) begin
        if (!rst_n) begin
            for (int port = 0; port < 2; port++) begin
                burst_queue[port].delete();
                strobe_queue[port].delete();
            end
            written.delete();
        end else begin
            if (s_start_valid && s_start_ready) begin
                written.delete();
            end
            if (m_wb_awvalid && m_wb_awready) begin
                burst_queue[0].push_back(longint'(m_wb_awaddr) | (longint'(m_wb_awlen) << 48));
            end
            if (m_wb_wvalid && m_wb_wready) begin
                strobe_queue[0].push_back(m_wb_wstrb);
            end
            if (m_rc_awvalid && m_rc_awready) begin
                burst_queue[1].push_back(longint'(m_rc_awaddr) | (longint'(m_rc_awlen) << 48));
            end
            if (m_rc_wvalid && m_rc_wready) begin
                strobe_queue[1].push_back(m_rc_wstrb);
            end
            take_writes(0);
            take_writes(1);
        end
    end
endmodule

// ----------------------------------------------------------------------------
// Write-back bursts
// ----------------------------------------------------------------------------
module lv_wb_burst_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       s_beat_valid,
    input wire       s_beat_ready,
    input wire       m_wb_wvalid,
    input wire       m_wb_bready,
    input wire       count_valid,
    input wire [1:0] count_kind,
    input wire [2:0] count_units,
    input wire       acct_valid,
    input wire       wlen_valid,
    input wire [4:0] wdata_count,
    input wire [6:0] acct_count
);
    // Data waits for its length, responses for their entry
    a_w_has_length: assert property (@(posedge clk) disable iff (!rst_n)
        m_wb_wvalid |-> wlen_valid);
    a_b_has_entry: assert property (@(posedge clk) disable iff (!rst_n)
        m_wb_bready |-> acct_valid);
    a_queue_bounds: assert property (@(posedge clk) disable iff (!rst_n)
        (wdata_count <= 5'd16) && (acct_count <= 7'd64));

    // A burst of a plane or of motion records ends at most four tiles or
    // records. It may end none, when it closes between the beats of one.
    // Only the fill's header and compressed bursts go uncounted.
    a_count_units: assert property (@(posedge clk) disable iff (!rst_n)
        (count_valid && count_kind != 2'd3) |-> (count_units <= 3'd4));

    c_beat_stall: cover property (@(posedge clk) disable iff (!rst_n)
        s_beat_valid && !s_beat_ready);
endmodule

// ----------------------------------------------------------------------------
// Write-back sources
// ----------------------------------------------------------------------------
module lv_wb_source_chk (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    start,
    input wire                    m_comp_valid,
    input wire                    m_comp_ready,
    input wire                    m_beat_valid,
    input wire                    m_beat_ready,
    input wire                    tile_valid,
    input wire                    tile_ready,
    input wire                    tile_plane,
    input wire [ `LV_MBX_W-1:0]   tile_x,
    input wire [`LV_TROW_W-1:0]   tile_row,
    input wire                    tile_half,
    input wire                    take_tile,
    input wire                    take_fill,
    input wire [           1:0]   m_beat_kind,
    input wire [           1:0]   m_beat_section,
    input wire                    m_beat_chroma,
    input wire [`LV_TROW_W-1:0]   m_beat_row,
    input wire [ `LV_MBX_W-1:0]   m_beat_x,
    input wire                    m_beat_upper,
    input wire [`LV_TROW_W-1:0]   luma_done,
    input wire [`LV_TROW_W-1:0]   chroma_done,
    input wire [`LV_MBADDR_W-1:0] m_beat_mb_addr,
    input wire [ `LV_MBX_W-1:0]   width_mbs,
    input wire [ `LV_MBY_W-1:0]   height_mbs,
    input wire                    fill_start,
    input wire                    fill_end,
    input wire                    fill_rows_valid,
    input wire [ `LV_MBY_W-1:0]   fill_first_row,
    input wire [ `LV_MBX_W-1:0]   fill_first_col
);
    localparam KIND_MOTION = 2'd2;
    localparam SEC_HDR = 2'd2;

    // A tile beat goes to the compressor only when it is also written raw
    a_comp_with_beat: assert property (@(posedge clk) disable iff (!rst_n)
        m_comp_valid |-> (m_comp_ready && m_beat_valid && m_beat_ready && tile_valid &&
                          tile_ready));

    // The fill never writes a tile row that progress may already have passed
    a_fill_row_open: assert property (@(posedge clk) disable iff (!rst_n)
        (take_fill && m_beat_kind != KIND_MOTION) |->
        (m_beat_row >= (m_beat_chroma ? chroma_done : luma_done)));

    // Every motion record that the fill writes lies at or after the count
    // boundary, so the engine may count the MBs before it as decoded
    a_fill_motion_mbs: assert property (@(posedge clk) disable iff (!rst_n)
        (take_fill && m_beat_kind == KIND_MOTION) |->
        (32'(m_beat_mb_addr) >= 32'(fill_first_row) * 32'(width_mbs) + 32'(fill_first_col)));

    // ------------------------------------------------------------------------
    // Tile order: columns 0 up in each tile row of a plane, halves in order
    // ------------------------------------------------------------------------
    int next_column[int];
    bit half_open;
    int open_row;
    int open_x;

    always @(posedge clk) begin
        if (!rst_n || start) begin
            next_column.delete();
            half_open = 1'b0;
        end else if (take_tile && m_beat_ready) begin
            int row;
            int expected;
            row = {tile_plane, tile_row};
            expected = next_column.exists(row) ? next_column[row] : 0;
            if (!tile_half) begin
                a_tile_whole: assert (!half_open)
                else $error("tile (%0d, %0d) of plane %0d starts before the second half of the last one",
                            tile_x, tile_row, tile_plane);
                a_tile_column: assert (int'(tile_x) == expected)
                else $error("tile row %0d of plane %0d takes column %0d where column %0d is next",
                            tile_row, tile_plane, tile_x, expected);
                half_open = 1'b1;
                open_row  = row;
                open_x    = tile_x;
            end else begin
                a_tile_half: assert (half_open && open_row == row && open_x == int'(tile_x))
                else $error("second half of tile (%0d, %0d) of plane %0d without its first half",
                            tile_x, tile_row, tile_plane);
                half_open = 1'b0;
                next_column[row] = int'(tile_x) + 1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // The fill writes a tile of exactly the MBs from the count boundary on
    // ------------------------------------------------------------------------
    bit filled[int];
    bit boundary_seen;
    bit fill_end_seen;

    always @(posedge clk) begin
        if (!rst_n || start) begin
            filled.delete();
            boundary_seen = 1'b0;
        end else begin
            if (fill_start) begin
                filled.delete();
                boundary_seen = 1'b0;
            end
            if (fill_rows_valid) begin
                boundary_seen = 1'b1;
            end
            if (take_fill && m_beat_ready && m_beat_kind != KIND_MOTION) begin
                int y;
                int first;
                y = m_beat_chroma ? int'(m_beat_row) / 2 : int'(m_beat_row) / 4;
                if (m_beat_section == SEC_HDR) begin
                    first = 8 * int'(m_beat_x) + (m_beat_upper ? 4 : 0);
                    for (int x = first; x < 8 * int'(m_beat_x) + 8 && x < int'(width_mbs); x++) begin
                        filled[y*int'(width_mbs)+x] = 1'b1;
                    end
                end else begin
                    filled[y*int'(width_mbs)+int'(m_beat_x)] = 1'b1;
                end
            end
            if (fill_end && !fill_end_seen) begin
                int boundary;
                int wrong;
                boundary = int'(fill_first_row) * int'(width_mbs) + int'(fill_first_col);
                wrong = -1;
                for (int mb = 0; mb < int'(width_mbs) * int'(height_mbs); mb++) begin
                    if (filled.exists(mb) != (mb >= boundary) && wrong < 0) wrong = mb;
                end
                a_fill_boundary_seen: assert (boundary_seen)
                else $error("the fill ended before its count boundary was given");
                a_fill_boundary: assert (wrong < 0)
                else $error("the fill %s MB %0d, with the count boundary at MB %0d",
                            filled.exists(wrong) ? "wrote" : "left out", wrong, boundary);
            end
        end
        fill_end_seen = rst_n && fill_end;
    end
endmodule

// ----------------------------------------------------------------------------
// Bindings
// ----------------------------------------------------------------------------
bind lv_iqit lv_iqit_chk u_lv_iqit_chk (.*);
bind lv_iqit lv_iqit_rate u_lv_iqit_rate (.*);
bind lv_iqit_order lv_iqit_order_chk u_lv_iqit_order_chk (.*);
bind lv_intra lv_intra_chk u_lv_intra_chk (.*);
bind lv_deblock lv_deblock_chk u_lv_deblock_chk (.*);
bind lv_writeback lv_writeback_chk u_lv_writeback_chk (.*);
bind lv_wb_burst lv_wb_burst_chk u_lv_wb_burst_chk (.*);
bind lv_wb_source lv_wb_source_chk u_lv_wb_source_chk (.*);
