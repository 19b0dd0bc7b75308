// ============================================================================
// lv_top_chk.sv : bound checkers of the top-level modules
// ============================================================================
`include "lv_defs.vh"

// ----------------------------------------------------------------------------
// Register port
// ----------------------------------------------------------------------------
module lv_regs_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        s_axil_awvalid,
    input wire        s_axil_awready,
    input wire [15:0] s_axil_awaddr,
    input wire        s_axil_wvalid,
    input wire        s_axil_wready,
    input wire [31:0] s_axil_wdata,
    input wire        s_axil_bvalid,
    input wire        s_axil_bready,
    input wire [ 1:0] s_axil_bresp,
    input wire        s_axil_arvalid,
    input wire        s_axil_arready,
    input wire [15:0] s_axil_araddr,
    input wire        s_axil_rvalid,
    input wire        s_axil_rready,
    input wire [31:0] s_axil_rdata,
    input wire [ 1:0] s_axil_rresp,
    input wire        irq,
    input wire        aw_held_reg,
    input wire        w_held_reg,
    input wire        b_valid_reg,
    input wire        rd_busy_reg
);

    // Closed during reset
    a_reset_closed: assert property (@(posedge clk)
        !rst_n |-> (!s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
                    !s_axil_rvalid && !irq));

    // Responses held under backpressure
    a_b_hold: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && s_axil_bvalid && !s_axil_bready) |=> (s_axil_bvalid && $stable(s_axil_bresp)));
    a_r_hold: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && s_axil_rvalid && !s_axil_rready) |=>
            (s_axil_rvalid && $stable(s_axil_rdata) && $stable(s_axil_rresp)));

    // Legal response codes
    a_bresp_code: assert property (@(posedge clk) disable iff (!rst_n)
        s_axil_bvalid |-> ((s_axil_bresp == `LV_RESP_OKAY) || (s_axil_bresp == `LV_RESP_SLVERR)));
    a_rresp_code: assert property (@(posedge clk) disable iff (!rst_n)
        s_axil_rvalid |-> ((s_axil_rresp == `LV_RESP_OKAY) || (s_axil_rresp == `LV_RESP_SLVERR)));

    // One write and one read at a time
    a_aw_single: assert property (@(posedge clk) disable iff (!rst_n)
        aw_held_reg |-> !s_axil_awready);
    a_w_single: assert property (@(posedge clk) disable iff (!rst_n)
        w_held_reg |-> !s_axil_wready);
    a_b_after_both: assert property (@(posedge clk) disable iff (!rst_n)
        ($rose(b_valid_reg)) |-> $past(aw_held_reg && w_held_reg));
    a_r_single: assert property (@(posedge clk) disable iff (!rst_n)
        rd_busy_reg |-> !s_axil_arready);

    // Master side rules, assumed of the host
    a_host_aw_hold: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && s_axil_awvalid && !s_axil_awready) |=> (s_axil_awvalid && $stable(s_axil_awaddr)));
    a_host_w_hold: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && s_axil_wvalid && !s_axil_wready) |=> (s_axil_wvalid && $stable(s_axil_wdata)));
    a_host_ar_hold: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && s_axil_arvalid && !s_axil_arready) |=> (s_axil_arvalid && $stable(s_axil_araddr)));

    c_b_backpressure: cover property (@(posedge clk) disable iff (!rst_n)
        s_axil_bvalid && !s_axil_bready && s_axil_awvalid);
    c_w_first: cover property (@(posedge clk) disable iff (!rst_n)
        w_held_reg && !aw_held_reg);
    c_slverr: cover property (@(posedge clk) disable iff (!rst_n)
        s_axil_rvalid && (s_axil_rresp == `LV_RESP_SLVERR));

endmodule

// ----------------------------------------------------------------------------
// Scheduler
// ----------------------------------------------------------------------------
module lv_sched_chk #(
    parameter NUM_ED  = 4,
    parameter NUM_RE  = 2,
    parameter NUM_CTX = 32
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire [    NUM_ED-1:0] ed_start_valid,
    input wire [    NUM_ED-1:0] ed_start_ready,
    input wire [           3:0] ed_start_tag,
    input wire [          39:0] ed_start_desc_addr,
    input wire [    NUM_RE-1:0] re_start_valid,
    input wire [    NUM_RE-1:0] re_start_ready,
    input wire [           3:0] re_start_tag,
    input wire [          39:0] re_start_out_base,
    input wire                  re_start_fence_active,
    input wire [    NUM_RE-1:0] re_ref_wr_valid,
    input wire                  re_ref_wr_fenced,
    input wire                  re_ref_wr_present,
    input wire [    NUM_RE-1:0] re_fence_clear,
    input wire                  m_stat_awvalid,
    input wire                  m_stat_awready,
    input wire [          39:0] m_stat_awaddr,
    input wire [           2:0] m_stat_awlen,
    input wire                  m_stat_wvalid,
    input wire                  m_stat_wready,
    input wire                  m_stat_bvalid,
    input wire                  m_stat_bready,
    input wire                  stat_adv_valid,
    input wire [           4:0] stat_adv_ctx,
    input wire                  order_valid,
    input wire                  order_ready,
    input wire [           4:0] order_ctx,
    input wire [          15:0] order_index,
    input wire [          15:0] stat_adv_index,
    input wire [          15:0] tag_used_reg,
    input wire [          15:0] t_started_reg,
    input wire [           1:0] re_busy_reg,
    input wire [           7:0] re_tag_reg,
    input wire [           9:0] re_ctx_reg,
    input wire [           9:0] re_slot_reg,
    input wire [           1:0] sync_count_reg,
    input wire                  l2_inval_valid,
    input wire                  rws_active
);

    // Start handshakes hold their payload
    a_ed_start_hold: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && |(ed_start_valid & ~ed_start_ready)) |=>
            ((ed_start_valid == $past(ed_start_valid)) && $stable(ed_start_tag) &&
             $stable(ed_start_desc_addr)));
    a_ed_start_one: assert property (@(posedge clk) disable iff (!rst_n)
        $onehot0(ed_start_valid));
    a_re_start_hold: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && |(re_start_valid & ~re_start_ready)) |=>
            ((re_start_valid == $past(re_start_valid)) && $stable(re_start_tag) &&
             $stable(re_start_out_base) && $stable(re_start_fence_active)));
    a_re_start_one: assert property (@(posedge clk) disable iff (!rst_n)
        $onehot0(re_start_valid));
    a_ref_wr_one: assert property (@(posedge clk) disable iff (!rst_n)
        $onehot0(re_ref_wr_valid));

    // Tags
    a_ed_tag_in_use: assert property (@(posedge clk) disable iff (!rst_n)
        (|ed_start_valid) |-> tag_used_reg[ed_start_tag]);
    a_re_tag_started: assert property (@(posedge clk) disable iff (!rst_n)
        (|re_start_valid) |-> (tag_used_reg[re_start_tag] && t_started_reg[re_start_tag]));
    a_re_tags_differ: assert property (@(posedge clk) disable iff (!rst_n)
        (re_busy_reg == 2'b11) |-> (re_tag_reg[3:0] != re_tag_reg[7:4]));

    // No two pictures write one buffer at once
    a_one_writer: assert property (@(posedge clk) disable iff (!rst_n)
        (re_busy_reg == 2'b11) |->
            !((re_ctx_reg[4:0] == re_ctx_reg[9:5]) && (re_slot_reg[4:0] == re_slot_reg[9:5])));

    // A fence only names a busy partner, and only on a used entry
    a_fence_partner: assert property (@(posedge clk) disable iff (!rst_n)
        (|re_ref_wr_valid && re_ref_wr_fenced) |->
            (re_ref_wr_present && (re_busy_reg != 2'b00) && (NUM_RE > 1)));

    // A partner's completion clears the flag, or a start replaces it
    generate
        if (NUM_RE > 1) begin : g_fence_clear
            // The busy flag falls in the cycle after the completion, so a start
            // without fences taken in the completion's own cycle has already
            // replaced the flag and needs no clear. A fenced start there still
            // does, because the finished picture must fence nothing.
            wire [1:0] start_unfenced = {2{!re_start_fence_active}} &
                                        re_start_valid[1:0] & re_start_ready[1:0];

            a_fence_clear_done0: assert property (@(posedge clk) disable iff (!rst_n)
                ($fell(re_busy_reg[1]) && !$past(start_unfenced[0])) |->
                    ##[0:2] (re_fence_clear[0] || (re_start_valid[0] && re_start_ready[0])));
            a_fence_clear_done1: assert property (@(posedge clk) disable iff (!rst_n)
                ($fell(re_busy_reg[0]) && !$past(start_unfenced[1])) |->
                    ##[0:2] (re_fence_clear[1] || (re_start_valid[1] && re_start_ready[1])));
        end
    endgenerate

    // Start waits for the invalidation
    a_inval_before_start: assert property (@(posedge clk) disable iff (!rst_n)
        l2_inval_valid |-> (re_start_valid == {NUM_RE{1'b0}}));

    // Window synchronization only while both engines run a pair
    a_rws_pair: assert property (@(posedge clk) disable iff (!rst_n)
        rws_active |-> ((re_busy_reg == 2'b11) && (sync_count_reg == 2'd2)));

    // Sync units never exceed the engines
    a_sync_count: assert property (@(posedge clk) disable iff (!rst_n)
        sync_count_reg <= NUM_RE);

    // Status write: one burst of two beats, address and data held
    a_stat_aw_hold: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && m_stat_awvalid && !m_stat_awready) |=> (m_stat_awvalid && $stable(m_stat_awaddr)));
    a_stat_len: assert property (@(posedge clk) disable iff (!rst_n)
        m_stat_awvalid |-> ((m_stat_awlen == 3'd1) && (m_stat_awaddr[5:0] == 6'd0)));
    a_stat_w_hold: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && m_stat_wvalid && !m_stat_wready) |=> m_stat_wvalid);
    a_stat_after_b: assert property (@(posedge clk) disable iff (!rst_n)
        stat_adv_valid |-> $past(m_stat_bvalid && m_stat_bready, 1));

    // Status entries in descriptor order, exactly one per consumed descriptor
    int unsigned      owed_q[NUM_CTX][$];
    logic      [15:0] expect_index;
    logic             expect_valid;

    always @(*) begin
        expect_valid = (owed_q[stat_adv_ctx].size() != 0);
        expect_index = expect_valid ? owed_q[stat_adv_ctx][0][15:0] : 16'd0;
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            for (int c = 0; c < NUM_CTX; c++) begin
                owed_q[c].delete();
            end
        end else begin
            if (stat_adv_valid && expect_valid) begin
                void'(owed_q[stat_adv_ctx].pop_front());
            end
            if (order_valid) begin
                owed_q[order_ctx].push_back({16'd0, order_index});
            end
        end
    end

    a_status_owed: assert property (@(posedge clk) disable iff (!rst_n)
        stat_adv_valid |-> expect_valid);
    a_status_order: assert property (@(posedge clk) disable iff (!rst_n)
        stat_adv_valid |-> (stat_adv_index == expect_index));
    a_order_room: assert property (@(posedge clk) disable iff (!rst_n)
        order_valid |-> order_ready);

    c_two_engines: cover property (@(posedge clk) disable iff (!rst_n)
        re_busy_reg == 2'b11);
    c_fenced_start: cover property (@(posedge clk) disable iff (!rst_n)
        |re_start_valid && re_start_fence_active);
    c_sync_pair: cover property (@(posedge clk) disable iff (!rst_n)
        sync_count_reg == 2'd2);

endmodule

// ----------------------------------------------------------------------------
// Descriptor admission
// ----------------------------------------------------------------------------
module lv_sched_admit_chk #(
    parameter NUM_CTX = 32
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   m_desc_arvalid,
    input wire                   m_desc_arready,
    input wire [           39:0] m_desc_araddr,
    input wire [            2:0] m_desc_arlen,
    input wire                   m_desc_rvalid,
    input wire                   m_desc_rready,
    input wire                   m_desc_rlast,
    input wire [            4:0] beat_reg,
    input wire [NUM_CTX*6-1:0]   outstanding_reg,
    input wire                   stat_adv_valid,
    input wire [            4:0] stat_adv_ctx,
    input wire                   tag_claim,
    input wire [           15:0] tag_free,
    input wire [            3:0] tag_claim_id,
    input wire                   bt_done_valid,
    input wire                   bt_done_ready,
    input wire                   pic_valid,
    input wire                   tag_release
);

    a_ar_hold: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && m_desc_arvalid && !m_desc_arready) |=> (m_desc_arvalid && $stable(m_desc_araddr)));
    a_ar_shape: assert property (@(posedge clk) disable iff (!rst_n)
        m_desc_arvalid |-> ((m_desc_arlen == 3'd7) && (m_desc_araddr[7:0] == 8'd0)));
    a_rlast_place: assert property (@(posedge clk) disable iff (!rst_n)
        (m_desc_rvalid && m_desc_rready) |-> (m_desc_rlast == (beat_reg[2:0] == 3'd7)));

    wire unused_beat = &{1'b0, beat_reg[4:3]};
    a_owed_nonzero: assert property (@(posedge clk) disable iff (!rst_n)
        stat_adv_valid |-> (outstanding_reg[stat_adv_ctx*6+:6] != 6'd0));
    a_claim_free: assert property (@(posedge clk) disable iff (!rst_n)
        tag_claim |-> tag_free[tag_claim_id]);
    a_one_outcome: assert property (@(posedge clk) disable iff (!rst_n)
        !(pic_valid && tag_release));
    a_bt_hold: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && bt_done_valid && !bt_done_ready) |=> bt_done_valid);

endmodule

// ----------------------------------------------------------------------------
// AXI fabric
// ----------------------------------------------------------------------------
module lv_axi_fabric_chk #(
    parameter AXI_DW = 256,
    parameter RD_N   = 12,
    parameter WR_N   = 9,
    parameter OST_W  = 7
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   m_axi_awvalid,
    input wire                   m_axi_awready,
    input wire [            5:0] m_axi_awid,
    input wire [           39:0] m_axi_awaddr,
    input wire [            7:0] m_axi_awlen,
    input wire                   m_axi_wvalid,
    input wire                   m_axi_wready,
    input wire                   m_axi_wlast,
    input wire [   AXI_DW-1:0]   m_axi_wdata,
    input wire                   m_axi_bready,
    input wire                   m_axi_arvalid,
    input wire                   m_axi_arready,
    input wire [            5:0] m_axi_arid,
    input wire [           39:0] m_axi_araddr,
    input wire [            7:0] m_axi_arlen,
    input wire                   m_axi_rvalid,
    input wire                   m_axi_rready,
    input wire [     RD_N-1:0]   s_rd_rvalid,
    input wire [     WR_N-1:0]   s_wr_bvalid,
    input wire [     WR_N-1:0]   s_wr_wready,
    input wire [RD_N*OST_W-1:0]  rd_outstanding_reg,
    input wire [RD_N*OST_W-1:0]  s_rd_limit
);

    localparam BEAT_BYTES = AXI_DW / 8;

    // Handshakes at the master port
    a_ar_hold: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && m_axi_arvalid && !m_axi_arready) |=>
            (m_axi_arvalid && $stable(m_axi_araddr) && $stable(m_axi_arlen) &&
             $stable(m_axi_arid)));
    a_aw_hold: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && m_axi_awvalid && !m_axi_awready) |=>
            (m_axi_awvalid && $stable(m_axi_awaddr) && $stable(m_axi_awlen) &&
             $stable(m_axi_awid)));
    a_w_hold: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && m_axi_wvalid && !m_axi_wready) |=>
            (m_axi_wvalid && $stable(m_axi_wdata) && $stable(m_axi_wlast)));
    a_reset_quiet: assert property (@(posedge clk)
        !rst_n |-> (!m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready &&
                    !m_axi_bready));

    // Burst shapes
    a_ar_len: assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_arvalid |-> (m_axi_arlen <= 8'd15));
    a_aw_len: assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_awvalid |-> (m_axi_awlen <= 8'd15));
    a_ar_4k: assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_arvalid |->
            (({20'd0, m_axi_araddr[11:0]} + ({24'd0, m_axi_arlen} + 32'd1) * BEAT_BYTES) <=
             32'd4096));
    a_aw_4k: assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_awvalid |->
            (({20'd0, m_axi_awaddr[11:0]} + ({24'd0, m_axi_awlen} + 32'd1) * BEAT_BYTES) <=
             32'd4096));

    // Write data follows the address order with the granted length. Data may
    // run ahead of its address, as AXI allows, so the burst lengths seen on W
    // and on AW are queued apart and compared in order.
    int unsigned aw_len_q[$];
    int unsigned w_len_q[$];
    int unsigned w_beats;
    logic        len_mismatch;

    always @(posedge clk) begin
        len_mismatch <= 1'b0;
        if (!rst_n) begin
            aw_len_q.delete();
            w_len_q.delete();
            w_beats <= 0;
        end else begin
            if (m_axi_wvalid && m_axi_wready) begin
                if (m_axi_wlast) begin
                    w_len_q.push_back(w_beats);
                    w_beats <= 0;
                end else begin
                    w_beats <= w_beats + 1;
                end
            end
            if (m_axi_awvalid && m_axi_awready) begin
                aw_len_q.push_back({24'd0, m_axi_awlen});
            end
            if (aw_len_q.size() != 0 && w_len_q.size() != 0) begin
                len_mismatch <= (aw_len_q[0] != w_len_q[0]);
                void'(aw_len_q.pop_front());
                void'(w_len_q.pop_front());
            end
        end
    end

    a_wlast_place: assert property (@(posedge clk) disable iff (!rst_n)
        !len_mismatch);

    // Routing and limits
    a_one_r: assert property (@(posedge clk) disable iff (!rst_n)
        $onehot0(s_rd_rvalid));
    a_one_b: assert property (@(posedge clk) disable iff (!rst_n)
        $onehot0(s_wr_bvalid));
    a_one_w: assert property (@(posedge clk) disable iff (!rst_n)
        $onehot0(s_wr_wready));

    genvar g;
    generate
        for (g = 0; g < RD_N; g = g + 1) begin : g_limit
            a_limit: assert property (@(posedge clk) disable iff (!rst_n)
                rd_outstanding_reg[g*OST_W+:OST_W] <= s_rd_limit[g*OST_W+:OST_W]);
        end
    endgenerate

    c_r_backpressure: cover property (@(posedge clk) disable iff (!rst_n)
        m_axi_rvalid && !m_axi_rready);
    c_w_backpressure: cover property (@(posedge clk) disable iff (!rst_n)
        m_axi_wvalid && !m_axi_wready);

endmodule

// ----------------------------------------------------------------------------
// Record ring release
// ----------------------------------------------------------------------------
module lv_ring_release_chk #(
    parameter NUM_ED = 4,
    parameter DEPTH  = 4
) (
    input wire                clk,
    input wire                rst_n,
    input wire [NUM_ED*32-1:0] release_reg,
    input wire [NUM_ED*3-1:0]  q_count_reg,
    input wire [   NUM_ED-1:0] ed_start,
    input wire [   NUM_ED-1:0] ring_room
);

    reg [NUM_ED*32-1:0] last_release_reg;

    always @(posedge clk) begin
        last_release_reg <= release_reg;
    end

    genvar g;
    generate
        for (g = 0; g < NUM_ED; g = g + 1) begin : g_ring
            wire [31:0] advance = release_reg[g*32+:32] - last_release_reg[g*32+:32];

            a_forward: assert property (@(posedge clk) disable iff (!rst_n)
                $past(rst_n) |-> (advance < 32'h8000_0000));
            a_count: assert property (@(posedge clk) disable iff (!rst_n)
                q_count_reg[g*3+:3] <= DEPTH);
            a_push_room: assert property (@(posedge clk) disable iff (!rst_n)
                ed_start[g] |-> ring_room[g]);
        end
    endgenerate

endmodule

// ----------------------------------------------------------------------------
// Bindings
// ----------------------------------------------------------------------------
bind lv_regs lv_regs_chk u_lv_regs_chk (.*);

bind lv_sched lv_sched_chk #(
    .NUM_ED (NUM_ED),
    .NUM_RE (NUM_RE),
    .NUM_CTX(NUM_CTX)
) u_lv_sched_chk (.*);

bind lv_sched_admit lv_sched_admit_chk #(
    .NUM_CTX(NUM_CTX)
) u_lv_sched_admit_chk (.*);

bind lv_axi_fabric lv_axi_fabric_chk #(
    .AXI_DW(AXI_DW),
    .RD_N  (RD_N),
    .WR_N  (WR_N),
    .OST_W (OST_W)
) u_lv_axi_fabric_chk (.*);

bind lv_ring_release lv_ring_release_chk #(
    .NUM_ED(NUM_ED),
    .DEPTH (DEPTH)
) u_lv_ring_release_chk (.*);
