// ============================================================================
// lv_sched_formal.sv : scheduler proof harness, wait order and dispatch bound
// ============================================================================
`include "lv_defs.vh"

module lv_sched_formal #(
    parameter NUM_ED         = 2,
    parameter NUM_RE         = 2,
    parameter NUM_CTX        = 2,
    parameter HAS_L2         = 1,
    parameter MAX_WIDTH_MBS  = 4,
    parameter MAX_HEIGHT_MBS = 3,
    // Environment bounds: engine done, invalidation ready
    parameter DONE_LIMIT     = 4,
    parameter INVAL_LIMIT    = 2
) (
    input wire  clk,
    input wire  rst_n,
    input wire  ctrl_enable,
    input wire  ctrl_rc_en,
    input wire  ctrl_l2_en,
    input wire  ctrl_rws_en,
    input wire [                        31:0] wd_limit,
    input wire [                 NUM_CTX-1:0] ctx_enable,
    input wire [                 NUM_CTX-1:0] ctx_flush,
    input wire [                 NUM_CTX-1:0] ctx_sync,
    input wire [                 NUM_CTX-1:0] ctx_rws_en,
    input wire [      NUM_CTX*`LV_ADDR_W-1:0] ctx_desc_base,
    input wire [NUM_CTX*`LV_RING_INDEX_W-1:0] ctx_desc_size,
    input wire [NUM_CTX*`LV_RING_INDEX_W-1:0] ctx_desc_prod,
    input wire [NUM_CTX*`LV_RING_INDEX_W-1:0] ctx_desc_cons,
    input wire [      NUM_CTX*`LV_ADDR_W-1:0] ctx_stat_base,
    input wire [NUM_CTX*`LV_RING_INDEX_W-1:0] ctx_stat_size,
    input wire [NUM_CTX*`LV_RING_INDEX_W-1:0] ctx_stat_wr,
    input wire [NUM_CTX*`LV_RING_INDEX_W-1:0] ctx_stat_rd,
    input wire  m_desc_arready,
    input wire  m_desc_rvalid,
    input wire  m_desc_rlast,
    input wire [   `LV_MEM_DW-1:0] m_desc_rdata,
    input wire [   `LV_RESP_W-1:0] m_desc_rresp,
    input wire [`LV_MEM_LID_W-1:0] m_desc_rid,
    input wire  m_stat_awready,
    input wire  m_stat_wready,
    input wire  m_stat_bvalid,
    input wire [   `LV_RESP_W-1:0] m_stat_bresp,
    input wire [`LV_MEM_LID_W-1:0] m_stat_bid,
    input wire [             NUM_ED-1:0] ed_start_ready,
    input wire [             NUM_ED-1:0] ed_started_valid,
    input wire [   NUM_ED*`LV_TAG_W-1:0] ed_started_tag,
    input wire [   NUM_ED*`LV_POS_W-1:0] ed_started_pos,
    input wire [             NUM_ED-1:0] ed_done_valid,
    input wire [   NUM_ED*`LV_TAG_W-1:0] ed_done_tag,
    input wire [ NUM_ED*`LV_FLAGS_W-1:0] ed_done_flags,
    input wire [NUM_ED*`LV_MBADDR_W-1:0] ed_done_mbs,
    input wire [   NUM_ED*`LV_CYC_W-1:0] ed_done_cycles,
    input wire [             NUM_ED-1:0] ed_done_timeout,
    input wire [             NUM_ED-1:0] ring_room,
    input wire [NUM_RE*`LV_RESULT_W-1:0] re_done_result,
    input wire [ NUM_RE*`LV_FLAGS_W-1:0] re_done_flags,
    input wire [NUM_RE*`LV_MBADDR_W-1:0] re_done_decoded,
    input wire [NUM_RE*`LV_MBADDR_W-1:0] re_done_concealed,
    input wire [   NUM_RE*`LV_CYC_W-1:0] re_done_cycles,
    input wire [NUM_RE*`LV_ERRMAP_W-1:0] re_done_errmap,
    input wire [             NUM_RE-1:0] done_choice,
    input wire                           inval_choice,
    input wire [               `LV_TAG_W-1:0] watch_a,
    input wire [               `LV_TAG_W-1:0] watch_b
);
    localparam TAGS = 1 << `LV_TAG_W;
    localparam TAG_W = `LV_TAG_W;

    // ------------------------------------------------------------------------
    // Unit under proof
    // ------------------------------------------------------------------------
    wire [NUM_RE-1:0] re_start_ready;
    wire [NUM_RE-1:0] re_done_valid;
    wire [NUM_RE*TAG_W-1:0] re_done_tag;
    wire l2_inval_ready;
    wire  cons_adv_valid;
    wire [`LV_CTX_W-1:0] cons_adv_ctx;
    wire  stat_adv_valid;
    wire [`LV_CTX_W-1:0] stat_adv_ctx;
    wire [  NUM_CTX-1:0] flush_done;
    wire [  NUM_CTX-1:0] ctx_active;
    wire  err_desc_axi;
    wire  err_status_axi;
    wire  sched_idle;
    wire  perf_pic;
    wire  m_desc_arvalid;
    wire [   `LV_ADDR_W-1:0] m_desc_araddr;
    wire [`LV_MEM_LEN_W-1:0] m_desc_arlen;
    wire [`LV_MEM_LID_W-1:0] m_desc_arid;
    wire  m_desc_rready;
    wire  m_stat_awvalid;
    wire [   `LV_ADDR_W-1:0] m_stat_awaddr;
    wire [`LV_MEM_LEN_W-1:0] m_stat_awlen;
    wire [`LV_MEM_LID_W-1:0] m_stat_awid;
    wire  m_stat_wvalid;
    wire  m_stat_wlast;
    wire [   `LV_MEM_DW-1:0] m_stat_wdata;
    wire [   `LV_MEM_SW-1:0] m_stat_wstrb;
    wire  m_stat_bready;
    wire [             NUM_ED-1:0] ed_start_valid;
    wire [          `LV_TAG_W-1:0] ed_start_tag;
    wire [           `LV_WD_W-1:0] ed_start_wd_limit;
    wire [             NUM_ED-1:0] ed_desc_wr_en;
    wire [ `LV_ED_DESC_BEAT_W-1:0] ed_desc_wr_beat;
    wire [         `LV_MEM_DW-1:0] ed_desc_wr_data;
    wire [             NUM_ED-1:0] ed_done_ready;
    wire [             NUM_RE-1:0] re_ref_wr_valid;
    wire [          `LV_DPB_W-1:0] re_ref_wr_index;
    wire [         `LV_ADDR_W-1:0] re_ref_wr_base;
    wire  re_ref_wr_present;
    wire  re_ref_wr_compressed;
    wire  re_ref_wr_fenced;
    wire  re_ref_wr_error;
    wire [             NUM_RE-1:0] re_start_valid;
    wire [          `LV_TAG_W-1:0] re_start_tag;
    wire [           `LV_ED_W-1:0] re_start_ring;
    wire [          `LV_POS_W-1:0] re_start_pos;
    wire [         `LV_ADDR_W-1:0] re_start_out_base;
    wire [          `LV_MBX_W-1:0] re_start_width_mbs;
    wire [          `LV_MBY_W-1:0] re_start_height_mbs;
    wire [           `LV_WD_W-1:0] re_start_wd_limit;
    wire  re_start_fence_active;
    wire [         `LV_SLOT_W-1:0] re_start_conceal_ref;
    wire [             NUM_RE-1:0] re_fence_clear;
    wire [             NUM_RE-1:0] re_done_ready;
    wire [             NUM_RE-1:0] re_busy;
    wire  l2_inval_valid;
    wire [`LV_ADDR_W-1:0] l2_inval_base;
    wire [          15:0] l2_inval_pages;
    wire  rws_active;

    lv_sched #(
        .NUM_ED        (NUM_ED),
        .NUM_RE        (NUM_RE),
        .NUM_CTX       (NUM_CTX),
        .HAS_L2        (HAS_L2),
        .MAX_WIDTH_MBS (MAX_WIDTH_MBS),
        .MAX_HEIGHT_MBS(MAX_HEIGHT_MBS)
    ) u_dut (
        .clk(clk),
        .rst_n(rst_n),
        .ctrl_enable(ctrl_enable),
        .ctrl_rc_en(ctrl_rc_en),
        .ctrl_l2_en(ctrl_l2_en),
        .ctrl_rws_en(ctrl_rws_en),
        .wd_limit(wd_limit),
        .ctx_enable(ctx_enable),
        .ctx_flush(ctx_flush),
        .ctx_sync(ctx_sync),
        .ctx_rws_en(ctx_rws_en),
        .ctx_desc_base(ctx_desc_base),
        .ctx_desc_size(ctx_desc_size),
        .ctx_desc_prod(ctx_desc_prod),
        .ctx_desc_cons(ctx_desc_cons),
        .ctx_stat_base(ctx_stat_base),
        .ctx_stat_size(ctx_stat_size),
        .ctx_stat_wr(ctx_stat_wr),
        .ctx_stat_rd(ctx_stat_rd),
        .m_desc_arready(m_desc_arready),
        .m_desc_rvalid(m_desc_rvalid),
        .m_desc_rlast(m_desc_rlast),
        .m_desc_rdata(m_desc_rdata),
        .m_desc_rresp(m_desc_rresp),
        .m_desc_rid(m_desc_rid),
        .m_stat_awready(m_stat_awready),
        .m_stat_wready(m_stat_wready),
        .m_stat_bvalid(m_stat_bvalid),
        .m_stat_bresp(m_stat_bresp),
        .m_stat_bid(m_stat_bid),
        .ed_start_ready(ed_start_ready),
        .ed_started_valid(ed_started_valid),
        .ed_started_tag(ed_started_tag),
        .ed_started_pos(ed_started_pos),
        .ed_done_valid(ed_done_valid),
        .ed_done_tag(ed_done_tag),
        .ed_done_flags(ed_done_flags),
        .ed_done_mbs(ed_done_mbs),
        .ed_done_cycles(ed_done_cycles),
        .ed_done_timeout(ed_done_timeout),
        .ring_room(ring_room),
        .re_start_ready(re_start_ready),
        .re_done_valid(re_done_valid),
        .re_done_tag(re_done_tag),
        .re_done_result(re_done_result),
        .re_done_flags(re_done_flags),
        .re_done_decoded(re_done_decoded),
        .re_done_concealed(re_done_concealed),
        .re_done_cycles(re_done_cycles),
        .re_done_errmap(re_done_errmap),
        .l2_inval_ready(l2_inval_ready),
        .cons_adv_valid(cons_adv_valid),
        .cons_adv_ctx(cons_adv_ctx),
        .stat_adv_valid(stat_adv_valid),
        .stat_adv_ctx(stat_adv_ctx),
        .flush_done(flush_done),
        .ctx_active(ctx_active),
        .err_desc_axi(err_desc_axi),
        .err_status_axi(err_status_axi),
        .sched_idle(sched_idle),
        .perf_pic(perf_pic),
        .m_desc_arvalid(m_desc_arvalid),
        .m_desc_araddr(m_desc_araddr),
        .m_desc_arlen(m_desc_arlen),
        .m_desc_arid(m_desc_arid),
        .m_desc_rready(m_desc_rready),
        .m_stat_awvalid(m_stat_awvalid),
        .m_stat_awaddr(m_stat_awaddr),
        .m_stat_awlen(m_stat_awlen),
        .m_stat_awid(m_stat_awid),
        .m_stat_wvalid(m_stat_wvalid),
        .m_stat_wlast(m_stat_wlast),
        .m_stat_wdata(m_stat_wdata),
        .m_stat_wstrb(m_stat_wstrb),
        .m_stat_bready(m_stat_bready),
        .ed_start_valid(ed_start_valid),
        .ed_start_tag(ed_start_tag),
        .ed_desc_wr_en(ed_desc_wr_en),
        .ed_desc_wr_beat(ed_desc_wr_beat),
        .ed_desc_wr_data(ed_desc_wr_data),
        .ed_start_wd_limit(ed_start_wd_limit),
        .ed_done_ready(ed_done_ready),
        .re_ref_wr_valid(re_ref_wr_valid),
        .re_ref_wr_index(re_ref_wr_index),
        .re_ref_wr_base(re_ref_wr_base),
        .re_ref_wr_present(re_ref_wr_present),
        .re_ref_wr_compressed(re_ref_wr_compressed),
        .re_ref_wr_fenced(re_ref_wr_fenced),
        .re_ref_wr_error(re_ref_wr_error),
        .re_start_valid(re_start_valid),
        .re_start_tag(re_start_tag),
        .re_start_ring(re_start_ring),
        .re_start_pos(re_start_pos),
        .re_start_out_base(re_start_out_base),
        .re_start_width_mbs(re_start_width_mbs),
        .re_start_height_mbs(re_start_height_mbs),
        .re_start_wd_limit(re_start_wd_limit),
        .re_start_fence_active(re_start_fence_active),
        .re_start_conceal_ref(re_start_conceal_ref),
        .re_fence_clear(re_fence_clear),
        .re_done_ready(re_done_ready),
        .re_busy(re_busy),
        .l2_inval_valid(l2_inval_valid),
        .l2_inval_base(l2_inval_base),
        .l2_inval_pages(l2_inval_pages),
        .rws_active(rws_active)
    );

    // Engine done and invalidation ready are driven here from free choices
    // within their bounds.

    // ------------------------------------------------------------------------
    // Reset in the first cycle only
    // ------------------------------------------------------------------------
    reg init_reg = 1'b0;
    always @(posedge clk) init_reg <= 1'b1;
    always @(*) assume (rst_n == init_reg);

    // ------------------------------------------------------------------------
    // Admission order of live pictures
    // ------------------------------------------------------------------------
    // older_reg[a*TAGS+b] is set when picture a was admitted before b.
    reg [TAGS*TAGS-1:0] older_reg;
    reg [TAGS-1:0] live_reg;
    wire admit = u_dut.pic_valid;
    wire [TAG_W-1:0] admit_tag = u_dut.pic_tag;
    integer a;
    integer b;

    // ------------------------------------------------------------------------
    // Engines as the scheduler sees them
    // ------------------------------------------------------------------------
    reg [NUM_RE-1:0] busy_reg;
    reg [NUM_RE*TAG_W-1:0] tag_reg;
    reg [NUM_RE*8-1:0] done_wait_reg;
    reg [7:0] inval_wait_reg;
    wire [NUM_RE-1:0] start_take = re_start_valid & re_start_ready;
    wire [NUM_RE-1:0] done_take = re_done_valid & re_done_ready;
    integer g;

    always @(posedge clk) begin
        if (!rst_n) begin
            older_reg <= {(TAGS * TAGS) {1'b0}};
            live_reg  <= {TAGS{1'b0}};
            busy_reg  <= {NUM_RE{1'b0}};
        end else begin
            if (admit) begin
                live_reg[admit_tag] <= 1'b1;
                for (a = 0; a < TAGS; a = a + 1) begin
                    older_reg[a*TAGS+admit_tag] <= (a != admit_tag);
                    older_reg[admit_tag*TAGS+a] <= 1'b0;
                end
            end
            for (g = 0; g < NUM_RE; g = g + 1) begin
                if (start_take[g]) begin
                    busy_reg[g] <= 1'b1;
                    tag_reg[g*TAG_W+:TAG_W] <= re_start_tag;
                end
                if (done_take[g]) begin
                    busy_reg[g] <= 1'b0;
                    live_reg[tag_reg[g*TAG_W+:TAG_W]] <= 1'b0;
                end
            end
        end
    end

    always @(posedge clk) begin
        for (g = 0; g < NUM_RE; g = g + 1) begin
            if (!rst_n || start_take[g] || done_take[g]) begin
                done_wait_reg[g*8+:8] <= 8'd0;
            end else if (busy_reg[g] && done_wait_reg[g*8+:8] != 8'hff) begin
                done_wait_reg[g*8+:8] <= done_wait_reg[g*8+:8] + 8'd1;
            end
        end
        if (!rst_n || !l2_inval_valid || l2_inval_ready) begin
            inval_wait_reg <= 8'd0;
        end else if (inval_wait_reg != 8'hff) begin
            inval_wait_reg <= inval_wait_reg + 8'd1;
        end
    end

    // An engine takes a start when idle, reports done within DONE_LIMIT
    // cycles with its own tag and holds it until taken.
    reg [NUM_RE-1:0] done_held_reg;
    always @(posedge clk) begin
        if (!rst_n) begin
            done_held_reg <= {NUM_RE{1'b0}};
        end else begin
            done_held_reg <= re_done_valid & ~re_done_ready;
        end
    end

    generate
        genvar e;
        for (e = 0; e < NUM_RE; e = e + 1) begin : g_engine
            assign re_start_ready[e] = !busy_reg[e];
            assign re_done_valid[e] = busy_reg[e] && (done_held_reg[e] || done_choice[e] ||
                (done_wait_reg[e*8+:8] >= DONE_LIMIT));
            assign re_done_tag[e*TAG_W+:TAG_W] = tag_reg[e*TAG_W+:TAG_W];
        end
    endgenerate

    assign l2_inval_ready = inval_choice || (inval_wait_reg >= INVAL_LIMIT);

`ifndef LV_FORMAL_TAGS
    // Admission presents a tag that is not in flight
    always @(*) begin
        if (rst_n && admit) begin
            assume (!live_reg[admit_tag]);
        end
    end
`endif

    // ------------------------------------------------------------------------
    // F2: a fence or a hold names only the other engine's earlier picture
    // ------------------------------------------------------------------------
    wire [TAG_W-1:0] rd_tag = u_dut.rd_tag_reg;
    wire rd_engine = u_dut.rd_re_reg;
    wire other_busy = busy_reg[!rd_engine] && !done_take[!rd_engine];
    wire [TAG_W-1:0] other_tag = tag_reg[(!rd_engine)*TAG_W+:TAG_W];
    wire fence_write = |(re_ref_wr_valid & {NUM_RE{re_ref_wr_fenced}});
    wire hold = (u_dut.rd_state_reg == 3'd1) && u_dut.hold_hit;

`ifdef LV_FORMAL_BUSY
    always @(*) begin
        if (rst_n && fence_write) begin
            f2_fence_busy: assert (other_busy);
        end
        if (rst_n && hold) begin
            f2_hold_busy: assert (other_busy);
        end
    end
`endif

`ifdef LV_FORMAL_FENCE
    // ------------------------------------------------------------------------
    // Fence-active flag of each engine, set by a start and cleared by a clear
    // ------------------------------------------------------------------------
    reg [NUM_RE-1:0] fence_flag_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            fence_flag_reg <= {NUM_RE{1'b0}};
        end else begin
            for (g = 0; g < NUM_RE; g = g + 1) begin
                if (start_take[g]) begin
                    fence_flag_reg[g] <= re_start_fence_active;
                end else if (re_fence_clear[g]) begin
                    fence_flag_reg[g] <= 1'b0;
                end
            end
        end
    end

    // A fenced picture whose partner finishes after the start
    always @(*) begin
        if (rst_n) begin
            c_fence_flag: cover ((fence_flag_reg[0] && done_take[1]) ||
                                 (fence_flag_reg[1] && done_take[0]));
        end
    end

    // An engine's progress falls only when it starts a picture, so the
    // other engine's flag must be clear by the cycle after that start.
    generate
        for (e = 0; e < NUM_RE; e = e + 1) begin : g_fence
            always @(*) begin
`ifdef LV_FENCE_ENGINE
                if (rst_n && start_take[1-e] && fence_flag_reg[e] && e == `LV_FENCE_ENGINE) begin
`else
                if (rst_n && start_take[1-e] && fence_flag_reg[e]) begin
`endif
`ifdef LV_FENCE_RUNNING
                    // Only while the fenced engine runs a picture, the part
                    // that its reads rely on
                    if (busy_reg[e] && !done_take[e]) begin
                        f7_start_unfenced_running: assert (re_fence_clear[e]);
                    end
`else
                    f7_start_unfenced: assert (re_fence_clear[e]);
`endif
                end
            end
        end
    endgenerate
`endif

`ifdef LV_FORMAL_TAGS
    // ------------------------------------------------------------------------
    // Admission never reuses a tag in flight
    // ------------------------------------------------------------------------
    // A tag is in flight from its admission until the status unit frees it.
    // The status unit is left free here and is assumed to free only tags in
    // flight, which the scheduler's bound checker holds in simulation.
    reg [TAGS-1:0] in_flight_reg;
    reg claimed_reg;
    wire st_free = u_dut.st_free;
    wire [TAG_W-1:0] st_free_tag = u_dut.st_free_tag;
    wire [TAGS-1:0] tag_used = u_dut.tag_used_reg;
    wire [TAG_W-1:0] admit_own_tag = u_dut.u_table.u_admit.tag_reg;
    wire [3:0] admit_state = u_dut.u_table.u_admit.state_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            in_flight_reg <= {TAGS{1'b0}};
            claimed_reg   <= 1'b0;
        end else begin
            if (st_free) begin
                in_flight_reg[st_free_tag] <= 1'b0;
            end
            if (admit) begin
                in_flight_reg[admit_tag] <= 1'b1;
            end
            if (u_dut.tag_claim) begin
                claimed_reg <= 1'b1;
            end else if (admit || u_dut.tag_release) begin
                claimed_reg <= 1'b0;
            end
        end
    end

    always @(*) begin
        if (rst_n && st_free) begin
            assume (in_flight_reg[st_free_tag]);
        end
    end

    always @(*) begin
        if (rst_n) begin
            f_admit_fresh_tag: assert (!admit || !in_flight_reg[admit_tag]);
            i_in_flight_used: assert ((in_flight_reg & ~tag_used) == {TAGS{1'b0}});
            if (u_dut.tag_claim) begin
                i_claim_free: assert (!tag_used[u_dut.tag_claim_id]);
            end
            if (claimed_reg) begin
                i_claimed_used: assert (tag_used[admit_own_tag] && !in_flight_reg[admit_own_tag]);
            end
            i_claimed_state: assert (claimed_reg == (admit_state >= 4'd1 && admit_state <= 4'd7 &&
                                                     !u_dut.u_table.u_admit.is_flush_reg));
            if (u_dut.u_table.u_admit.is_flush_reg) begin
                i_flush_short: assert (admit_state <= 4'd2 || admit_state == 4'd8);
            end
            i_admit_state: assert (admit_state <= 4'd8);
            if (admit || u_dut.tag_release) begin
                i_decide_claimed: assert (claimed_reg && admit_tag == admit_own_tag);
            end
            c_admit: cover (admit);
        end
    end
`endif

`ifdef LV_FORMAL_REGS_SIDE
    // ------------------------------------------------------------------------
    // What the register proof assumes of the scheduler: it leaves idle only
    // while CTRL_ENABLE is set, and marks a context active only while that
    // context is enabled
    // ------------------------------------------------------------------------
    reg              idle_seen_reg;
    reg              enable_seen_reg;
    reg [NUM_CTX-1:0] active_seen_reg;
    reg [NUM_CTX-1:0] ctx_enable_seen_reg;
    reg              running_reg = 1'b0;

    always @(posedge clk) begin
        idle_seen_reg       <= sched_idle;
        enable_seen_reg     <= ctrl_enable;
        active_seen_reg     <= ctx_active;
        ctx_enable_seen_reg <= ctx_enable;
        running_reg         <= rst_n;
    end

    // The status writer is cut, so its idle flag is tied to its order
    // queue: idle after reset, and busy only after an order entry
    reg status_idle_seen_reg;
    reg order_push_seen_reg;

    always @(posedge clk) begin
        status_idle_seen_reg <= u_dut.u_table.status_idle;
        order_push_seen_reg  <= u_dut.u_table.order_valid && u_dut.u_table.order_ready;
    end

    always @(*) begin
        if (rst_n && !running_reg) begin
            assume (u_dut.u_table.status_idle);
        end
        if (rst_n && running_reg && status_idle_seen_reg && !order_push_seen_reg) begin
            assume (u_dut.u_table.status_idle);
        end
    end

    // and advances a context's status only for an entry it owes
    wire [`LV_CTX_W-1:0] advance_ctx = u_dut.u_table.stat_adv_ctx;
    wire [          5:0] owed = u_dut.u_table.u_admit.outstanding_reg[advance_ctx[0]*6+:6];

    always @(*) begin
        if (rst_n && u_dut.u_table.stat_adv_valid) begin
            assume (owed != 6'd0 && advance_ctx[`LV_CTX_W-1:1] == 0);
        end
    end

    // The status writer pops an order entry in the cycle it advances that
    // entry's status, so no more entries are owed than its order queue
    // holds (32). Its stand-in would otherwise take entries without limit
    // and wrap the admission unit's 6-bit owed counts.
    wire [6:0] owed_total = {1'b0, u_dut.u_table.u_admit.outstanding_reg[5:0]} +
        {1'b0, u_dut.u_table.u_admit.outstanding_reg[11:6]};

    always @(*) begin
        if (rst_n && owed_total >= 7'd32) begin
            assume (!u_dut.u_table.order_ready);
        end
    end

    always @(*) begin
        if (rst_n && running_reg) begin
            f3_idle_kept: assert (!(idle_seen_reg && !enable_seen_reg && !sched_idle));
            f3_active_enabled: assert ((ctx_active & ~active_seen_reg & ~ctx_enable_seen_reg) ==
                                       {NUM_CTX{1'b0}});
        end
    end
`endif

`ifdef LV_QUEUE_FACTS
    // ------------------------------------------------------------------------
    // Strengthening invariants: the dispatch queue against the live tags
    // ------------------------------------------------------------------------
    // F2-order proves these facts. The dispatch bound takes them as
    // assumptions, which removes no reachable state.
`ifdef LV_QUEUE_FACTS_ASSUMED
`define LV_FACT assume
`else
`define LV_FACT assert
`endif
    wire [TAG_W:0] queued = u_dut.req_count_reg;
    reg  [TAG_W+2:0] live_count;
    integer bit_index;

    always @(*) begin
        live_count = {(TAG_W + 3) {1'b0}};
        for (bit_index = 0; bit_index < TAGS; bit_index = bit_index + 1) begin
            live_count = live_count + {{(TAG_W + 2) {1'b0}}, live_reg[bit_index]};
        end
    end
    wire [TAG_W-1:0] queue_head = u_dut.req_head_reg;

    always @(*) begin
        if (rst_n) begin
            i_count: `LV_FACT (queued <= TAGS);
            i_tail: `LV_FACT (u_dut.req_tail_reg == queue_head + queued[TAG_W-1:0]);
            i_busy: `LV_FACT (busy_reg == u_dut.re_busy_reg);
            if (u_dut.rd_state_reg != 3'd0) begin
                i_rd_head: `LV_FACT (queued != 0 && rd_tag == u_dut.head_tag);
                if (u_dut.rd_second_reg) begin
                    i_rd_pair: `LV_FACT (queued >= 2);
                end
            end
            if (u_dut.rd_scan_reg) begin
                i_scan: `LV_FACT (u_dut.rd_state_reg == 3'd4);
            end
            if (busy_reg[0] && busy_reg[1]) begin
                i_engines: `LV_FACT (tag_reg[0+:TAG_W] != tag_reg[TAG_W+:TAG_W]);
            end

            // Every live picture is queued or running, which bounds the
            // queue without a counting argument over distinct tags.
            i_live_count: `LV_FACT ({3'd0, queued} + {5'd0, busy_reg[0]} + {5'd0, busy_reg[1]} ==
                                    live_count);
        end
    end

    genvar slot;
    genvar slot2;
    genvar engine;
    generate
        for (e = 0; e < NUM_RE; e = e + 1) begin : g_engine_tag
            wire [TAG_W-1:0] engine_tag = tag_reg[e*TAG_W+:TAG_W];
            always @(*) begin
                if (rst_n && busy_reg[e]) begin
                    i_engine_tag: `LV_FACT (u_dut.re_tag_reg[e*TAG_W+:TAG_W] == engine_tag);
                    i_engine_live: `LV_FACT (live_reg[engine_tag]);
                end
            end
        end

        for (slot = 0; slot < TAGS; slot = slot + 1) begin : g_queue
            wire [TAG_W-1:0] rank = slot[TAG_W-1:0] - queue_head;
            wire held = ({1'b0, rank} < queued);
            wire [TAG_W-1:0] tag = u_dut.req_tags_reg[slot*TAG_W+:TAG_W];

            always @(*) begin
                if (rst_n && held) begin
                    i_queue_live: `LV_FACT (live_reg[tag]);
                end
            end

            for (engine = 0; engine < NUM_RE; engine = engine + 1) begin : g_busy
                wire [TAG_W-1:0] engine_tag = tag_reg[engine*TAG_W+:TAG_W];

                always @(*) begin
                    if (rst_n && held && busy_reg[engine]) begin
                        i_queue_not_busy: `LV_FACT (tag != engine_tag);
                    end
                end
            end

            for (slot2 = slot + 1; slot2 < TAGS; slot2 = slot2 + 1) begin : g_pair
                wire [TAG_W-1:0] rank2 = slot2[TAG_W-1:0] - queue_head;
                wire held2 = ({1'b0, rank2} < queued);
                wire [TAG_W-1:0] tag2 = u_dut.req_tags_reg[slot2*TAG_W+:TAG_W];

                always @(*) begin
                    if (rst_n && held && held2) begin
                        i_queue_unique: `LV_FACT (tag != tag2);
                    end
                end
            end
        end
    endgenerate
`undef LV_FACT
`endif

`ifdef LV_FORMAL_ORDER
    // ------------------------------------------------------------------------
    // Admission order of a watched pair of tags
    // ------------------------------------------------------------------------
    // Tags a and b, fixed over the trace, stand for every pair. earlier_reg
    // is set when the live picture of a was admitted before that of b.
    wire [TAG_W-1:0] tag_a;
    wire [TAG_W-1:0] tag_b;
    reg  [TAG_W-1:0] tag_a_reg;
    reg  [TAG_W-1:0] tag_b_reg;
    reg              earlier_reg;

    assign tag_a = watch_a;
    assign tag_b = watch_b;

    always @(posedge clk) begin
        tag_a_reg <= tag_a;
        tag_b_reg <= tag_b;
    end

    always @(*) begin
        assume (tag_a != tag_b);
        if (init_reg) begin
            assume (tag_a == tag_a_reg);
            assume (tag_b == tag_b_reg);
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            earlier_reg <= 1'b0;
        end else if (admit && admit_tag == tag_b) begin
            earlier_reg <= live_reg[tag_a];
        end else if (admit && admit_tag == tag_a) begin
            earlier_reg <= 1'b0;
        end
    end

    // F2: a fence or a hold for picture b against the other engine's picture
    // a only when a was admitted first
    always @(*) begin
        if (rst_n && (fence_write || hold) && other_busy && other_tag == tag_a &&
            rd_tag == tag_b) begin
            f2_earlier: assert (earlier_reg);
        end
    end

    always @(*) begin
        if (rst_n) begin
            c_fence: cover (fence_write && other_busy && other_tag == tag_a && rd_tag == tag_b);
        end
    end

    // ------------------------------------------------------------------------
    // Strengthening invariants: order of the watched pair in the queue
    // ------------------------------------------------------------------------
    generate
        for (slot = 0; slot < TAGS; slot = slot + 1) begin : g_queue_order
            wire [TAG_W-1:0] rank = slot[TAG_W-1:0] - queue_head;
            wire held = ({1'b0, rank} < queued);
            wire [TAG_W-1:0] tag = u_dut.req_tags_reg[slot*TAG_W+:TAG_W];

            for (engine = 0; engine < NUM_RE; engine = engine + 1) begin : g_busy
                wire [TAG_W-1:0] engine_tag = tag_reg[engine*TAG_W+:TAG_W];

                always @(*) begin
                    if (rst_n && held && busy_reg[engine] && tag == tag_b &&
                        engine_tag == tag_a) begin
                        i_busy_first: assert (earlier_reg);
                    end
                end
            end

            for (slot2 = 0; slot2 < TAGS; slot2 = slot2 + 1) begin : g_pair
                if (slot2 != slot) begin : g_other
                    wire [TAG_W-1:0] rank2 = slot2[TAG_W-1:0] - queue_head;
                    wire held2 = ({1'b0, rank2} < queued);
                    wire [TAG_W-1:0] tag2 = u_dut.req_tags_reg[slot2*TAG_W+:TAG_W];

                    always @(*) begin
                        if (rst_n && held && held2 && tag == tag_a && tag2 == tag_b &&
                            rank < rank2) begin
                            i_queue_order: assert (earlier_reg);
                        end
                    end
                end
            end
        end
    endgenerate
`endif

    // ------------------------------------------------------------------------
    // F2: the picture at the head of the order is started within a bound
    // ------------------------------------------------------------------------
    // Ready means its decoder has started and, for a pair, its partner too.
    // Waiting for the engines then costs at most two done bounds, the hold
    // retry loop three cycles, the invalidation INVAL_LIMIT + 1 cycles, the
    // reference scan 17 cycles and the state steps a few more.
    localparam DISPATCH_BOUND = 2 * (DONE_LIMIT + 2) + INVAL_LIMIT + 30;

    wire [TAG_W-1:0] head_tag = u_dut.head_tag;
    wire head_ready = u_dut.head_valid && u_dut.t_started_reg[head_tag] &&
        !u_dut.t_pair_wait_reg[head_tag] &&
        (!(u_dut.t_sync_reg[head_tag] && u_dut.t_paired_reg[head_tag]) || u_dut.pair_ready);
    reg [7:0] dispatch_wait_reg;

    always @(posedge clk) begin
        if (!rst_n || !head_ready || (|start_take)) begin
            dispatch_wait_reg <= 8'd0;
        end else if (dispatch_wait_reg != 8'hff) begin
            dispatch_wait_reg <= dispatch_wait_reg + 8'd1;
        end
    end

`ifdef LV_FORMAL_DISPATCH
    always @(*) begin
        if (rst_n) begin
            f2_dispatch_bound: assert (dispatch_wait_reg <= DISPATCH_BOUND);
        end
    end

    // ------------------------------------------------------------------------
    // Strengthening invariants: a measure of the cycles left to the start
    // ------------------------------------------------------------------------
    // An engine is done within DONE_LIMIT + 2 - done_wait cycles, engine 1
    // one cycle later than engine 0 when both are done at once. The dispatch
    // walk from idle takes INVAL_LIMIT + 21 cycles, and a hold retry loop
    // lasts while the other engine runs, so the cycles left are bounded by
    // the longer of the engines' times plus the walk.
    localparam WALK = INVAL_LIMIT + 21;
    localparam TIGHT_BOUND = DONE_LIMIT + 2 + WALK;

    wire [2:0] state = u_dut.rd_state_reg;
    wire walk_engine = u_dut.rd_re_reg;
    wire [7:0] done_wait0 = done_wait_reg[0+:8];
    wire [7:0] done_wait1 = done_wait_reg[8+:8];
    wire [7:0] left0 = busy_reg[0] ? (DONE_LIMIT + 2 - done_wait0) : 8'd0;
    wire [7:0] left1 = busy_reg[1] ? (DONE_LIMIT + 2 - done_wait1) : 8'd0;
    wire [7:0] left_max = (left0 > left1) ? left0 : left1;
    wire [7:0] left_other = walk_engine ? left0 : left1;
    wire [1:0] sync_running = {1'b0, busy_reg[0] && u_dut.t_sync_reg[tag_reg[0+:TAG_W]]} +
        {1'b0, busy_reg[1] && u_dut.t_sync_reg[tag_reg[TAG_W+:TAG_W]]};
    reg [7:0] cycles_left;

    always @(*) begin
        case (state)
            3'd0: cycles_left = left_max + WALK;
            3'd1: cycles_left = busy_reg[!walk_engine] ? (left_other + WALK) : (WALK - 1);
            3'd2: cycles_left = u_dut.hold_reg ? (left_other + WALK) : (WALK - 2);
            3'd3: cycles_left = INVAL_LIMIT - inval_wait_reg + 18;
            3'd4: cycles_left = 8'd17 - {3'd0, u_dut.rd_step_reg};
            default: cycles_left = 8'd0;
        endcase
    end

    always @(*) begin
        if (rst_n) begin
            f2_tight_bound: assert (dispatch_wait_reg <= TIGHT_BOUND);
            c_engine_wait: cover (dispatch_wait_reg == WALK + DONE_LIMIT);
            if (head_ready) begin
                i_measure: assert (dispatch_wait_reg + cycles_left <= TIGHT_BOUND);
            end

            i_state: assert (state <= 3'd5);
            i_sync_count: assert (u_dut.sync_count_reg == sync_running);
            i_done0: assert (busy_reg[0] ? (done_wait0 <= DONE_LIMIT) : (done_wait0 == 8'd0));
            i_done1: assert (busy_reg[1] ? (done_wait1 <= DONE_LIMIT + 1) : (done_wait1 == 8'd0));
            if (busy_reg[1] && done_wait1 == DONE_LIMIT + 1) begin
                i_done1_late: assert (!busy_reg[0]);
            end
            i_inval: assert ((state == 3'd3) ? (inval_wait_reg <= INVAL_LIMIT) :
                             (inval_wait_reg == 8'd0));
            if (state == 3'd4) begin
                i_step: assert (u_dut.rd_step_reg <= 5'd16);
            end
            if (state != 3'd0) begin
                i_walk_free: assert (!busy_reg[walk_engine]);
                if (u_dut.rd_second_reg) begin
                    i_second: assert (walk_engine == 1'b0 && !busy_reg[1]);
                end
            end
            if (state == 3'd2 && u_dut.hold_reg) begin
                i_hold_busy: assert (busy_reg[!walk_engine]);
            end
        end
    end

`endif

endmodule
