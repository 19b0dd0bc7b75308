// ============================================================================
// lv_formal_top_chk.sv : scheduler proof twins and decoder claim checks
// ============================================================================
`include "lv_defs.vh"

module lv_formal_sched_chk #(
    parameter NUM_RE = 2
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        pic_valid,
    input wire [       `LV_TAG_W-1:0] pic_tag,
    input wire [       `LV_TAG_W-1:0] rd_tag_reg,
    input wire                        rd_re_reg,
    input wire [                 2:0] rd_state_reg,
    input wire                        hold_hit,
    input wire [          NUM_RE-1:0] re_ref_wr_valid,
    input wire                        re_ref_wr_fenced,
    input wire [          NUM_RE-1:0] re_start_valid,
    input wire [          NUM_RE-1:0] re_start_ready,
    input wire [       `LV_TAG_W-1:0] re_start_tag,
    input wire [          NUM_RE-1:0] re_done_valid,
    input wire [          NUM_RE-1:0] re_done_ready,
    input wire                        head_valid,
    input wire [       `LV_TAG_W-1:0] head_tag,
    input wire [(1<<`LV_TAG_W)-1:0] t_started_reg,
    input wire [(1<<`LV_TAG_W)-1:0] t_pair_wait_reg,
    input wire [(1<<`LV_TAG_W)-1:0] t_sync_reg,
    input wire [(1<<`LV_TAG_W)-1:0] t_paired_reg,
    input wire                        pair_ready,
    input wire [          NUM_RE-1:0] re_busy,
    input wire                        l2_inval_valid,
    input wire                        l2_inval_ready
);
    localparam R_HOLD = 3'd1;

    // Fixed dispatch steps with both engines idle: idle, hold, check,
    // invalidation, 17 scan steps and start, with two cycles of margin.
    localparam DISPATCH_STEPS = 24;

    // ------------------------------------------------------------------------
    // Admission order and engine pictures
    // ------------------------------------------------------------------------
    longint admitted[int];
    longint order;
    int     engine_tag[int];
    bit     engine_busy[int];

    always @(posedge clk) begin
        if (!rst_n) begin
            admitted.delete();
            engine_busy.delete();
            order = 0;
        end else begin
            // The order is read here, before this edge updates it. A property
            // would call the function after the update, on the next cycle's
            // engine state.
            if ((rd_state_reg == R_HOLD) && hold_hit) begin
                a_f2_hold: assert (other_earlier());
            end
            if ((|re_ref_wr_valid) && re_ref_wr_fenced) begin
                a_f2_fence: assert (other_earlier());
            end
            if (pic_valid) begin
                admitted[pic_tag] = order;
                order = order + 1;
            end
            for (int engine = 0; engine < NUM_RE; engine++) begin
                if (re_start_valid[engine] && re_start_ready[engine]) begin
                    engine_busy[engine] = 1'b1;
                    engine_tag[engine]  = re_start_tag;
                end
                if (re_done_valid[engine] && re_done_ready[engine]) begin
                    engine_busy[engine] = 1'b0;
                end
            end
        end
    end

    // Other engine busy with a picture admitted before the one in dispatch
    function automatic bit other_earlier();
        int other;
        other = !rd_re_reg;
        if (other >= NUM_RE || !engine_busy.exists(other) || !engine_busy[other]) begin
            return 1'b0;
        end
        if (re_done_valid[other] && re_done_ready[other]) begin
            return 1'b0;
        end
        if (!admitted.exists(engine_tag[other]) || !admitted.exists(rd_tag_reg)) begin
            return 1'b0;
        end
        return admitted[engine_tag[other]] < admitted[rd_tag_reg];
    endfunction

    // ------------------------------------------------------------------------
    // F2: a fence or a hold names only the other engine's earlier picture
    // ------------------------------------------------------------------------
    // a_f2_fence and a_f2_hold are checked in the bookkeeping block above

    // ------------------------------------------------------------------------
    // F2: dispatch steps of a ready head picture
    // ------------------------------------------------------------------------
    // Only cycles without a busy engine, a pending invalidation or a refused
    // start are counted, because the bounds of those waits belong to the
    // engines and the L2.
    wire head_ready = head_valid && t_started_reg[head_tag] && !t_pair_wait_reg[head_tag] &&
        (!(t_sync_reg[head_tag] && t_paired_reg[head_tag]) || pair_ready);
    wire counted = head_ready && (re_busy == {NUM_RE{1'b0}}) &&
        !(l2_inval_valid && !l2_inval_ready) && !(|(re_start_valid & ~re_start_ready));
    int steps;

    always @(posedge clk) begin
        if (!rst_n || !head_ready || (|(re_start_valid & re_start_ready))) begin
            steps <= 0;
        end else if (counted) begin
            steps <= steps + 1;
        end
    end

    a_f2_dispatch: assert property (@(posedge clk) disable iff (!rst_n)
        steps <= DISPATCH_STEPS);
endmodule

bind lv_sched lv_formal_sched_chk #(.NUM_RE(NUM_RE)) u_lv_formal_sched_chk (.*);

// ============================================================================
// F3: status entries inside their context's ring
// ============================================================================
module lv_formal_status_chk #(
    parameter NUM_CTX = 32
) (
    input wire                                clk,
    input wire                                rst_n,
    input wire [      NUM_CTX*`LV_ADDR_W-1:0] ctx_stat_base,
    input wire [NUM_CTX*`LV_RING_INDEX_W-1:0] ctx_stat_size,
    input wire [               `LV_CTX_W-1:0] st_ctx_reg,
    input wire                                m_stat_awvalid,
    input wire [              `LV_ADDR_W-1:0] m_stat_awaddr,
    input wire [           `LV_MEM_LEN_W-1:0] m_stat_awlen
);
    localparam CI_W = (NUM_CTX <= 2) ? 1 : $clog2(NUM_CTX);

    wire [CI_W-1:0] ring = st_ctx_reg[CI_W-1:0];
    wire [`LV_ADDR_W:0] ring_low = {1'b0, ctx_stat_base[ring*`LV_ADDR_W+:`LV_ADDR_W]};
    wire [`LV_ADDR_W:0] ring_high = ring_low +
        {{(`LV_ADDR_W - `LV_RING_INDEX_W - 5) {1'b0}},
         ctx_stat_size[ring*`LV_RING_INDEX_W+:`LV_RING_INDEX_W], 6'd0};
    wire [`LV_ADDR_W:0] entry_low = {1'b0, m_stat_awaddr};
    wire [`LV_ADDR_W:0] entry_high = entry_low +
        {{(`LV_ADDR_W - 7) {1'b0}}, m_stat_awlen + 3'd1, 5'd0};

    a_f3_status: assert property (@(posedge clk) disable iff (!rst_n)
        m_stat_awvalid |-> entry_low >= ring_low && entry_high <= ring_high);
endmodule

bind lv_sched_status lv_formal_status_chk #(.NUM_CTX(NUM_CTX)) u_lv_formal_status_chk (.*);

// ============================================================================
// F3: record bursts inside the ring
// ============================================================================
module lv_formal_rec_ring_chk (
    input wire                     clk,
    input wire                     rst_n,
    input wire [   `LV_ADDR_W-1:0] ring_base,
    input wire [              4:0] ring_size_log2,
    input wire                     m_rec_awvalid,
    input wire [   `LV_ADDR_W-1:0] m_rec_awaddr,
    input wire [`LV_MEM_LEN_W-1:0] m_rec_awlen
);
    wire [`LV_ADDR_W:0] ring_low = {1'b0, ring_base};
    wire [`LV_ADDR_W:0] ring_high = ring_low + ({{`LV_ADDR_W{1'b0}}, 1'b1} << ring_size_log2);
    wire [`LV_ADDR_W:0] burst_low = {1'b0, m_rec_awaddr};
    wire [`LV_ADDR_W:0] burst_high = burst_low +
        {{(`LV_ADDR_W - 8) {1'b0}}, {1'b0, m_rec_awlen} + 4'd1, 5'd0};

    a_f3_ring: assert property (@(posedge clk) disable iff (!rst_n)
        m_rec_awvalid |-> burst_low >= ring_low && burst_high <= ring_high);
endmodule

bind lv_rec_wr lv_formal_rec_ring_chk u_lv_formal_rec_ring_chk (.*);

// ============================================================================
// Decoder claim and descriptor copy
// ============================================================================
module lv_sched_ed_chk #(
    parameter NUM_ED = 4
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 claim,
    input wire                 claim_drop,
    input wire                 pic_valid,
    input wire [          2:0] ed_avail,
    input wire [   NUM_ED-1:0] ed_busy_reg,
    input wire [   NUM_ED-1:0] ed_claim_reg,
    input wire [   NUM_ED-1:0] ed_start_reg,
    input wire [   NUM_ED-1:0] ed_start_ready
);
    // A fetch always finds a decoder, and its picture starts on that one
    a_claim_free: assert property (@(posedge clk) disable iff (!rst_n)
        claim |-> (ed_avail != 3'd0));
    a_claim_one: assert property (@(posedge clk) disable iff (!rst_n)
        $onehot0(ed_claim_reg) && !(|(ed_claim_reg & ed_busy_reg)));
    a_admit_claimed: assert property (@(posedge clk) disable iff (!rst_n)
        pic_valid |-> ($onehot(ed_claim_reg) && (ed_start_reg == {NUM_ED{1'b0}})));
    a_one_outcome: assert property (@(posedge clk) disable iff (!rst_n)
        !(pic_valid && claim_drop) && !(claim && (pic_valid || claim_drop)));
    a_start_hold: assert property (@(posedge clk) disable iff (!rst_n)
        (rst_n && |(ed_start_reg & ~ed_start_ready)) |=> $stable(ed_start_reg));
endmodule

bind lv_sched_ed lv_sched_ed_chk #(.NUM_ED(NUM_ED)) u_lv_sched_ed_chk (.*);
