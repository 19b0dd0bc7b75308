// ============================================================================
// lv_sched.v : picture admission, dispatch and status
// ============================================================================
`include "lv_defs.vh"

module lv_sched #(
    parameter NUM_ED         = 4,
    parameter NUM_RE         = 2,
    parameter NUM_CTX        = 32,
    parameter HAS_L2         = 1,
    parameter MAX_WIDTH_MBS  = 480,
    parameter MAX_HEIGHT_MBS = 270
) (
    input wire clk,
    input wire rst_n,

    // Settings
    input wire                                ctrl_enable,
    input wire                                ctrl_rc_en,
    input wire                                ctrl_l2_en,
    input wire                                ctrl_rws_en,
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

    // Register events
    output wire                 cons_adv_valid,
    output wire [`LV_CTX_W-1:0] cons_adv_ctx,
    output wire                 stat_adv_valid,
    output wire [`LV_CTX_W-1:0] stat_adv_ctx,
    output wire [  NUM_CTX-1:0] flush_done,
    output wire [  NUM_CTX-1:0] ctx_active,
    output wire                 err_desc_axi,
    output wire                 err_status_axi,
    output wire                 sched_idle,
    output wire                 perf_pic,

    // Descriptor read port
    output wire                     m_desc_arvalid,
    input  wire                     m_desc_arready,
    output wire [   `LV_ADDR_W-1:0] m_desc_araddr,
    output wire [`LV_MEM_LEN_W-1:0] m_desc_arlen,
    output wire [`LV_MEM_LID_W-1:0] m_desc_arid,
    input  wire                     m_desc_rvalid,
    output wire                     m_desc_rready,
    input  wire                     m_desc_rlast,
    input  wire [   `LV_MEM_DW-1:0] m_desc_rdata,
    input  wire [   `LV_RESP_W-1:0] m_desc_rresp,
    input  wire [`LV_MEM_LID_W-1:0] m_desc_rid,

    // Status write port
    output wire                     m_stat_awvalid,
    input  wire                     m_stat_awready,
    output wire [   `LV_ADDR_W-1:0] m_stat_awaddr,
    output wire [`LV_MEM_LEN_W-1:0] m_stat_awlen,
    output wire [`LV_MEM_LID_W-1:0] m_stat_awid,
    output wire                     m_stat_wvalid,
    input  wire                     m_stat_wready,
    output wire                     m_stat_wlast,
    output wire [   `LV_MEM_DW-1:0] m_stat_wdata,
    output wire [   `LV_MEM_SW-1:0] m_stat_wstrb,
    input  wire                     m_stat_bvalid,
    output wire                     m_stat_bready,
    input  wire [   `LV_RESP_W-1:0] m_stat_bresp,
    input  wire [`LV_MEM_LID_W-1:0] m_stat_bid,

    // Entropy decoders
    output wire [             NUM_ED-1:0] ed_start_valid,
    input  wire [             NUM_ED-1:0] ed_start_ready,
    output wire [          `LV_TAG_W-1:0] ed_start_tag,
    output wire [         `LV_ADDR_W-1:0] ed_start_desc_addr,
    output wire [           `LV_WD_W-1:0] ed_start_wd_limit,
    input  wire [             NUM_ED-1:0] ed_started_valid,
    input  wire [   NUM_ED*`LV_TAG_W-1:0] ed_started_tag,
    input  wire [   NUM_ED*`LV_POS_W-1:0] ed_started_pos,
    input  wire [             NUM_ED-1:0] ed_done_valid,
    output wire [             NUM_ED-1:0] ed_done_ready,
    input  wire [   NUM_ED*`LV_TAG_W-1:0] ed_done_tag,
    input  wire [ NUM_ED*`LV_FLAGS_W-1:0] ed_done_flags,
    input  wire [NUM_ED*`LV_MBADDR_W-1:0] ed_done_mbs,
    input  wire [   NUM_ED*`LV_CYC_W-1:0] ed_done_cycles,
    input  wire [             NUM_ED-1:0] ed_done_timeout,
    input  wire [             NUM_ED-1:0] ring_room,

    // Reconstruction engines
    output wire [             NUM_RE-1:0] re_ref_wr_valid,
    output wire [          `LV_DPB_W-1:0] re_ref_wr_index,
    output wire [         `LV_ADDR_W-1:0] re_ref_wr_base,
    output wire                           re_ref_wr_present,
    output wire                           re_ref_wr_compressed,
    output wire                           re_ref_wr_fenced,
    output wire                           re_ref_wr_error,
    output wire [             NUM_RE-1:0] re_start_valid,
    input  wire [             NUM_RE-1:0] re_start_ready,
    output wire [          `LV_TAG_W-1:0] re_start_tag,
    output wire [           `LV_ED_W-1:0] re_start_ring,
    output wire [          `LV_POS_W-1:0] re_start_pos,
    output wire [         `LV_ADDR_W-1:0] re_start_out_base,
    output wire [          `LV_MBX_W-1:0] re_start_width_mbs,
    output wire [          `LV_MBY_W-1:0] re_start_height_mbs,
    output wire [           `LV_WD_W-1:0] re_start_wd_limit,
    output wire                           re_start_fence_active,
    output wire [         `LV_SLOT_W-1:0] re_start_conceal_ref,
    output wire                           re_start_compressed,
    output wire [             NUM_RE-1:0] re_fence_clear,
    input  wire [             NUM_RE-1:0] re_done_valid,
    output wire [             NUM_RE-1:0] re_done_ready,
    input  wire [   NUM_RE*`LV_TAG_W-1:0] re_done_tag,
    input  wire [NUM_RE*`LV_RESULT_W-1:0] re_done_result,
    input  wire [ NUM_RE*`LV_FLAGS_W-1:0] re_done_flags,
    input  wire [NUM_RE*`LV_MBADDR_W-1:0] re_done_decoded,
    input  wire [NUM_RE*`LV_MBADDR_W-1:0] re_done_concealed,
    input  wire [   NUM_RE*`LV_CYC_W-1:0] re_done_cycles,
    input  wire [NUM_RE*`LV_ERRMAP_W-1:0] re_done_errmap,
    output wire [             NUM_RE-1:0] re_busy,

    // L2 buffer invalidation and window synchronization
    output wire                  l2_inval_valid,
    input  wire                  l2_inval_ready,
    output wire [`LV_ADDR_W-1:0] l2_inval_base,
    output wire [          15:0] l2_inval_pages,
    output wire                  rws_active
);

    // ------------------------------------------------------------------------
    // Widths
    // ------------------------------------------------------------------------
    localparam TAGS = 1 << `LV_TAG_W;
    localparam TAG_W = `LV_TAG_W;
    localparam CTX_W = `LV_CTX_W;
    localparam ADDR_W = `LV_ADDR_W;
    localparam BASE_W = ADDR_W - 12;
    localparam IW = `LV_RING_INDEX_W;
    localparam SLOT_W = `LV_SLOT_W;
    localparam DPB = `LV_MAX_DPB;
    localparam ED_W = `LV_ED_W;
    localparam MBA_W = `LV_MBADDR_W;
    localparam FLAGS_W = `LV_FLAGS_W;
    localparam CYC_W = `LV_CYC_W;
    localparam MAP_W = `LV_ERRMAP_W;
    localparam RES_W = `LV_RESULT_W;
    localparam CI_W = (NUM_CTX <= 2) ? 1 : $clog2(NUM_CTX);
    localparam REF_W = 3 + SLOT_W + BASE_W;
    localparam SLOTS = `LV_NUM_SLOTS;
    localparam RESULT_W = RES_W + FLAGS_W + 2 * MBA_W + CYC_W + MAP_W;
    // Engine state is kept for two engines, the second stays idle in a
    // one-engine build
    localparam RE_N = 2;


    integer                 ce1;
    integer                 ce2;
    integer                 ce3;
    integer                 cr4;
    integer                 cr5;
    integer                 cr6;
    integer                 t;
    integer                 e;
    integer                 r;

    // ------------------------------------------------------------------------
    // Admission
    // ------------------------------------------------------------------------
    reg     [     TAGS-1:0] tag_used_reg;
    wire                    tag_claim;
    wire    [    TAG_W-1:0] tag_claim_id;
    wire                    tag_release;

    wire                    order_ready;
    wire                    order_valid;
    wire    [          1:0] order_kind;
    wire    [    TAG_W-1:0] order_tag;
    wire    [    CTX_W-1:0] order_ctx;
    wire    [       IW-1:0] order_index;
    wire    [    RES_W-1:0] order_reject;

    wire                    pic_valid;
    wire    [    TAG_W-1:0] pic_tag;
    wire    [    CTX_W-1:0] pic_ctx;
    wire    [   ADDR_W-1:0] pic_desc_addr;
    wire    [   SLOT_W-1:0] pic_out_slot;
    wire    [   ADDR_W-1:0] pic_out_base;
    wire    [`LV_MBX_W-1:0] pic_width;
    wire    [`LV_MBY_W-1:0] pic_height;
    wire    [ `LV_WD_W-1:0] pic_wd_budget;
    wire    [   SLOT_W-1:0] pic_conceal;
    wire                    pic_sync;
    wire                    pic_pair_first;
    wire                    pic_compressed;
    wire    [         15:0] pic_pages;
    wire                    pic_ref_error;
    wire    [     TAGS-1:0] pic_depends;

    wire                    pair_valid;
    wire    [    TAG_W-1:0] pair_tag;
    wire                    pair_joined;
    wire                    pair_independent;
    wire    [          2:0] ed_avail;

    wire                    ref_ram_wr_en;
    wire    [          7:0] ref_ram_wr_addr;
    wire    [    REF_W-1:0] ref_ram_wr_data;

    wire                    bt_done_valid;
    wire                    bt_done_ready;
    wire                    admit_idle;

    wire    [    CTX_W-1:0] bt_done_ctx;
    wire    [   SLOT_W-1:0] bt_done_slot;
    wire    [   ADDR_W-1:0] bt_done_base;
    wire                    bt_done_compressed;
    wire                    bt_done_error;
    wire    [         15:0] bt_done_pages;
    wire    [    TAG_W-1:0] info_tag;
    // A picture whose output slot was taken over by a later admission leaves
    // the buffer table entry to the newer picture.
    reg     [     TAGS-1:0] superseded_reg;

    lv_sched_admit #(
        .NUM_ED        (NUM_ED),
        .NUM_CTX       (NUM_CTX),
        .NUM_RE        (NUM_RE),
        .HAS_L2        (HAS_L2),
        .MAX_WIDTH_MBS (MAX_WIDTH_MBS),
        .MAX_HEIGHT_MBS(MAX_HEIGHT_MBS),
        .TAGS          (TAGS)
    ) u_admit (
        .clk               (clk),
        .rst_n             (rst_n),
        .ctrl_enable       (ctrl_enable),
        .ctrl_rc_en        (ctrl_rc_en),
        .wd_limit          (wd_limit),
        .ctx_enable        (ctx_enable),
        .ctx_flush         (ctx_flush),
        .ctx_sync          (ctx_sync),
        .ctx_desc_base     (ctx_desc_base),
        .ctx_desc_size     (ctx_desc_size),
        .ctx_desc_prod     (ctx_desc_prod),
        .ctx_desc_cons     (ctx_desc_cons),
        .ctx_stat_size     (ctx_stat_size),
        .ctx_stat_wr       (ctx_stat_wr),
        .ctx_stat_rd       (ctx_stat_rd),
        .stat_adv_valid    (stat_adv_valid),
        .stat_adv_ctx      (stat_adv_ctx),
        .cons_adv_valid    (cons_adv_valid),
        .cons_adv_ctx      (cons_adv_ctx),
        .ed_avail          (ed_avail),
        .flush_done        (flush_done),
        .ctx_active        (ctx_active),
        .err_desc_axi      (err_desc_axi),
        .idle              (admit_idle),
        .m_desc_arvalid    (m_desc_arvalid),
        .m_desc_arready    (m_desc_arready),
        .m_desc_araddr     (m_desc_araddr),
        .m_desc_arlen      (m_desc_arlen),
        .m_desc_arid       (m_desc_arid),
        .m_desc_rvalid     (m_desc_rvalid),
        .m_desc_rready     (m_desc_rready),
        .m_desc_rlast      (m_desc_rlast),
        .m_desc_rdata      (m_desc_rdata),
        .m_desc_rresp      (m_desc_rresp),
        .m_desc_rid        (m_desc_rid),
        .tag_free          (~tag_used_reg),
        .tag_claim         (tag_claim),
        .tag_claim_id      (tag_claim_id),
        .tag_release       (tag_release),
        .order_ready       (order_ready),
        .order_valid       (order_valid),
        .order_kind        (order_kind),
        .order_tag         (order_tag),
        .order_ctx         (order_ctx),
        .order_index       (order_index),
        .order_reject      (order_reject),
        .pic_valid         (pic_valid),
        .pic_tag           (pic_tag),
        .pic_ctx           (pic_ctx),
        .pic_desc_addr     (pic_desc_addr),
        .pic_out_slot      (pic_out_slot),
        .pic_out_base      (pic_out_base),
        .pic_width         (pic_width),
        .pic_height        (pic_height),
        .pic_wd_budget     (pic_wd_budget),
        .pic_conceal       (pic_conceal),
        .pic_sync          (pic_sync),
        .pic_pair_first    (pic_pair_first),
        .pic_compressed    (pic_compressed),
        .pic_pages         (pic_pages),
        .pic_ref_error     (pic_ref_error),
        .pic_depends       (pic_depends),
        .pair_valid        (pair_valid),
        .pair_tag          (pair_tag),
        .pair_joined       (pair_joined),
        .pair_independent  (pair_independent),
        .ref_wr_en         (ref_ram_wr_en),
        .ref_wr_addr       (ref_ram_wr_addr),
        .ref_wr_data       (ref_ram_wr_data),
        .bt_done_valid     (bt_done_valid),
        .bt_done_ready     (bt_done_ready),
        .bt_done_ctx       (bt_done_ctx),
        .bt_done_slot      (bt_done_slot),
        .bt_done_base      (bt_done_base),
        .bt_done_compressed(bt_done_compressed),
        .bt_done_error     (bt_done_error),
        .bt_done_pages     (bt_done_pages),
        .bt_done_tag       (info_tag),
        .bt_done_skip      (superseded_reg[info_tag])
    );

    // ------------------------------------------------------------------------
    // Picture table, one entry per decode tag
    // ------------------------------------------------------------------------
    reg  [      TAGS*CTX_W-1:0] t_ctx_reg;
    reg  [TAGS*(ADDR_W-10)-1:0] t_desc_reg;
    reg  [     TAGS*SLOT_W-1:0] t_slot_reg;
    reg  [     TAGS*BASE_W-1:0] t_base_reg;
    reg  [  TAGS*`LV_MBX_W-1:0] t_width_reg;
    reg  [  TAGS*`LV_MBY_W-1:0] t_height_reg;
    reg  [   TAGS*`LV_WD_W-1:0] t_wd_reg;
    reg  [     TAGS*SLOT_W-1:0] t_conceal_reg;
    reg  [            TAGS-1:0] t_sync_reg;
    reg  [            TAGS-1:0] t_pair_wait_reg;
    reg  [            TAGS-1:0] t_paired_reg;
    reg  [            TAGS-1:0] t_indep_reg;
    reg  [         TAGS*16-1:0] t_pages_reg;
    reg  [            TAGS-1:0] t_compressed_reg;
    reg  [            TAGS-1:0] t_ref_error_reg;
    reg  [            TAGS-1:0] t_late_error_reg;
    reg  [       TAGS*TAGS-1:0] t_depends_reg;
    reg  [            TAGS-1:0] t_started_reg;
    reg  [  TAGS*`LV_POS_W-1:0] t_pos_reg;
    reg  [       TAGS*ED_W-1:0] t_ed_reg;
    reg  [            TAGS-1:0] t_ed_done_reg;
    reg  [    TAGS*FLAGS_W-1:0] t_ed_flags_reg;
    reg  [      TAGS*CYC_W-1:0] t_ed_cycles_reg;
    reg  [            TAGS-1:0] t_ed_timeout_reg;
    reg  [            TAGS-1:0] t_re_done_reg;

    // ------------------------------------------------------------------------
    // Entropy decoder dispatch
    // ------------------------------------------------------------------------
    wire                        edq_valid;
    wire [             TAG_W:0] edq_count;
    wire [           TAG_W-1:0] edq_tag;
    reg  [          NUM_ED-1:0] ed_busy_reg;
    reg  [          NUM_ED-1:0] ed_start_reg;
    reg  [           TAG_W-1:0] ed_tag_reg;
    reg  [            ED_W-1:0] ed_pick;
    reg                         ed_pick_valid;
    wire                        ed_start_take = |(ed_start_valid & ed_start_ready);

    always @(*) begin
        ed_pick = {ED_W{1'b0}};
        ed_pick_valid = 1'b0;
        for (ce1 = NUM_ED - 1; ce1 >= 0; ce1 = ce1 - 1) begin
            if (!ed_busy_reg[ce1] && ring_room[ce1]) begin
                ed_pick = ce1[ED_W-1:0];
                ed_pick_valid = 1'b1;
            end
        end
    end

    lv_fifo #(
        .WIDTH(TAG_W),
        .DEPTH(TAGS)
    ) u_ed_queue (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(pic_valid),
        // verilator lint_off PINCONNECTEMPTY
        // The queue holds one entry per decode tag, so it never refuses one.
        .s_ready(),
        // verilator lint_on PINCONNECTEMPTY
        .s_data (pic_tag),
        .m_valid(edq_valid),
        .m_ready(ed_start_take),
        .m_data (edq_tag),
        .count  (edq_count)
    );

    // Decoders free for new admissions
    reg [2:0] ed_free_count;

    always @(*) begin
        ed_free_count = 3'd0;
        for (ce2 = 0; ce2 < NUM_ED; ce2 = ce2 + 1) begin
            if (!ed_busy_reg[ce2] && !ed_start_reg[ce2] && ring_room[ce2]) begin
                ed_free_count = ed_free_count + 1'b1;
            end
        end
    end

    wire [TAG_W+1:0] ed_free_wide = {{(TAG_W - 1) {1'b0}}, ed_free_count};
    wire [TAG_W+1:0] ed_left = ed_free_wide - {1'b0, edq_count};

    assign ed_avail           = (ed_free_wide > {1'b0, edq_count}) ? ed_left[2:0] : 3'd0;

    assign ed_start_valid     = ed_start_reg;
    assign ed_start_tag       = ed_tag_reg;
    assign ed_start_desc_addr = {t_desc_reg[ed_tag_reg*(ADDR_W-10)+:ADDR_W-10], 10'd0};
    assign ed_start_wd_limit  = t_wd_reg[ed_tag_reg*`LV_WD_W+:`LV_WD_W];

    // Done of one decoder per cycle, lowest index first
    reg [NUM_ED-1:0] ed_done_pick;

    always @(*) begin
        ed_done_pick = {NUM_ED{1'b0}};
        for (ce3 = NUM_ED - 1; ce3 >= 0; ce3 = ce3 - 1) begin
            if (ed_done_valid[ce3]) begin
                ed_done_pick = {NUM_ED{1'b0}};
                ed_done_pick[ce3] = 1'b1;
            end
        end
    end

    assign ed_done_ready = ed_done_pick;

    // ------------------------------------------------------------------------
    // Reconstruction dispatch queue in admission order
    // ------------------------------------------------------------------------
    reg [TAGS*TAG_W-1:0] req_tags_reg;
    reg [TAG_W-1:0] req_head_reg;
    reg [TAG_W-1:0] req_tail_reg;
    reg [TAG_W:0] req_count_reg;
    wire [TAG_W-1:0] head_tag = req_tags_reg[req_head_reg*TAG_W+:TAG_W];
    wire [TAG_W-1:0] head_next = req_head_reg + 1'b1;
    wire [TAG_W-1:0] second_tag = req_tags_reg[head_next*TAG_W+:TAG_W];

    // ------------------------------------------------------------------------
    // Engine state
    // ------------------------------------------------------------------------
    localparam [2:0] R_IDLE = 3'd0;
    localparam [2:0] R_HOLD = 3'd1;
    localparam [2:0] R_CHECK = 3'd2;
    localparam [2:0] R_INVAL = 3'd3;
    localparam [2:0] R_REFS = 3'd4;
    localparam [2:0] R_START = 3'd5;

    reg  [            2:0] rd_state_reg;
    reg  [      TAG_W-1:0] rd_tag_reg;
    reg                    rd_re_reg;
    reg                    rd_second_reg;
    reg  [            4:0] rd_step_reg;
    reg                    rd_scan_reg;
    reg  [            3:0] rd_scan_index_reg;
    reg                    rd_fence_reg;
    reg                    rd_partner_done_reg;
    reg                    hold_reg;
    reg  [       RE_N-1:0] re_busy_reg;
    reg  [ RE_N*TAG_W-1:0] re_tag_reg;
    reg  [ RE_N*CTX_W-1:0] re_ctx_reg;
    reg  [RE_N*SLOT_W-1:0] re_slot_reg;
    reg  [ RE_N*SLOTS-1:0] re_mask_reg;
    reg  [       RE_N-1:0] fence_clear_reg;
    reg  [            1:0] sync_count_reg;
    reg                    rws_reg;
    reg                    rd_is_second_reg;
    reg                    rd_pair_rws_reg;
    reg                    fence_clear_late_reg;

    wire [     NUM_RE-1:0] re_done_take = re_done_valid & re_done_ready;
    wire                   other_re = !rd_re_reg;
    // Done of one engine per cycle, lowest index first
    reg  [     NUM_RE-1:0] re_done_pick;
    reg                    re_done_index;

    always @(*) begin
        re_done_pick  = {NUM_RE{1'b0}};
        re_done_index = 1'b0;
        for (cr5 = NUM_RE - 1; cr5 >= 0; cr5 = cr5 - 1) begin
            if (re_done_valid[cr5]) begin
                re_done_pick    = {NUM_RE{1'b0}};
                re_done_pick[cr5] = 1'b1;
                re_done_index   = cr5[0];
            end
        end
    end

    assign re_done_ready = re_done_pick;

    wire re_done_any = |re_done_take;
    // A partner completing in this cycle counts as finished and fences nothing
    wire other_done_now = re_done_any && (re_done_index == other_re);
    wire other_busy = (NUM_RE > 1) && re_busy_reg[other_re] && !other_done_now;
    wire [BASE_W-1:0] rd_base = t_base_reg[rd_tag_reg*BASE_W+:BASE_W];

    // Picture to dispatch next
    wire head_valid = (req_count_reg != {(TAG_W + 1) {1'b0}});
    wire head_ready = head_valid && t_started_reg[head_tag] && !t_pair_wait_reg[head_tag] &&
        (sync_count_reg == 2'd0);
    wire head_pair = t_paired_reg[head_tag];
    wire pair_ready = (req_count_reg > 1) && t_started_reg[second_tag];
    wire all_idle = (re_busy_reg == {RE_N{1'b0}});
    reg free_re;
    reg free_re_valid;

    always @(*) begin
        free_re = 1'b0;
        free_re_valid = 1'b0;
        for (cr4 = NUM_RE - 1; cr4 >= 0; cr4 = cr4 - 1) begin
            if (!re_busy_reg[cr4]) begin
                free_re = cr4[0];
                free_re_valid = 1'b1;
            end
        end
    end

    wire dispatch_sync = head_ready && t_sync_reg[head_tag] && all_idle &&
        (!head_pair || pair_ready);
    wire dispatch_async = head_ready && !t_sync_reg[head_tag] && free_re_valid;

    // Buffer reuse hold against the other engine's picture
    wire [CTX_W-1:0] rd_ctx = t_ctx_reg[rd_tag_reg*CTX_W+:CTX_W];
    wire [SLOT_W-1:0] rd_slot = t_slot_reg[rd_tag_reg*SLOT_W+:SLOT_W];
    wire [CTX_W-1:0] other_ctx = re_ctx_reg[other_re*CTX_W+:CTX_W];
    wire [SLOT_W-1:0] other_slot = re_slot_reg[other_re*SLOT_W+:SLOT_W];
    wire [SLOTS-1:0] other_mask = re_mask_reg[other_re*SLOTS+:SLOTS];
    wire hold_hit = other_busy && (other_ctx == rd_ctx) &&
        (other_mask[rd_slot] || (other_slot == rd_slot));

    // Reference table read and fence resolution
    wire [REF_W-1:0] ref_ram_rd_data;
    wire [BASE_W-1:0] scan_base = ref_ram_rd_data[BASE_W-1:0];
    wire scan_present = ref_ram_rd_data[REF_W-1];
    wire [SLOT_W-1:0] scan_slot = ref_ram_rd_data[BASE_W+:SLOT_W];
    wire scan_fenced = scan_present && other_busy && (other_ctx == rd_ctx) &&
        (scan_slot == other_slot);

    lv_ram_tp #(
        .WIDTH(REF_W),
        .DEPTH(TAGS * DPB)
    ) u_ref_table (
        .clk    (clk),
        .wr_en  (ref_ram_wr_en),
        .wr_addr(ref_ram_wr_addr),
        .wr_data(ref_ram_wr_data),
        .rd_en  (rd_state_reg == R_REFS),
        .rd_addr({rd_tag_reg, rd_step_reg[3:0]}),
        .rd_data(ref_ram_rd_data)
    );

    genvar g;
    generate
        for (g = 0; g < NUM_RE; g = g + 1) begin : g_ref_valid
            assign re_ref_wr_valid[g] = rd_scan_reg && (rd_re_reg == g[0]);
            assign re_start_valid[g]  = (rd_state_reg == R_START) && (rd_re_reg == g[0]);
        end
    endgenerate

    assign re_ref_wr_index      = rd_scan_index_reg;
    assign re_ref_wr_base       = {scan_base, 12'd0};
    assign re_ref_wr_present    = scan_present;
    assign re_ref_wr_compressed = ref_ram_rd_data[REF_W-2];
    assign re_ref_wr_error      = ref_ram_rd_data[REF_W-3];
    assign re_ref_wr_fenced     = scan_fenced;

    wire re_start_take = |(re_start_valid & re_start_ready);

    assign re_start_tag          = rd_tag_reg;
    assign re_start_ring         = t_ed_reg[rd_tag_reg*ED_W+:ED_W];
    assign re_start_pos          = t_pos_reg[rd_tag_reg*`LV_POS_W+:`LV_POS_W];
    assign re_start_out_base     = {rd_base, 12'd0};
    assign re_start_width_mbs    = t_width_reg[rd_tag_reg*`LV_MBX_W+:`LV_MBX_W];
    assign re_start_height_mbs   = t_height_reg[rd_tag_reg*`LV_MBY_W+:`LV_MBY_W];
    assign re_start_wd_limit     = t_wd_reg[rd_tag_reg*`LV_WD_W+:`LV_WD_W];
    assign re_start_fence_active = rd_fence_reg;
    assign re_start_conceal_ref  = t_conceal_reg[rd_tag_reg*SLOT_W+:SLOT_W];
    assign re_start_compressed   = t_compressed_reg[rd_tag_reg];

    assign l2_inval_valid        = (rd_state_reg == R_INVAL);
    assign l2_inval_base         = {rd_base, 12'd0};
    assign l2_inval_pages        = t_pages_reg[rd_tag_reg*16+:16];

    assign re_busy               = re_busy_reg[NUM_RE-1:0];
    assign re_fence_clear        = fence_clear_reg[NUM_RE-1:0];
    assign rws_active            = rws_reg;

    wire [TAG_W-1:0] re_done_own_tag = re_tag_reg[re_done_index*TAG_W+:TAG_W];

    // Results wait here until the status entry is written
    reg [RESULT_W-1:0] result_wr_data;

    always @(*) begin
        result_wr_data = {RESULT_W{1'b0}};
        for (cr6 = 0; cr6 < NUM_RE; cr6 = cr6 + 1) begin
            if (re_done_pick[cr6]) begin
                result_wr_data = result_wr_data | {
                    re_done_result[cr6*RES_W+:RES_W],
                    re_done_flags[cr6*FLAGS_W+:FLAGS_W],
                    re_done_decoded[cr6*MBA_W+:MBA_W],
                    re_done_concealed[cr6*MBA_W+:MBA_W],
                    re_done_cycles[cr6*CYC_W+:CYC_W],
                    re_done_errmap[cr6*MAP_W+:MAP_W]
                };
            end
        end
    end
    wire [RESULT_W-1:0] result_rd_data;
    wire result_rd_en;
    wire [TAG_W-1:0] result_rd_tag;

    lv_ram_tp #(
        .WIDTH(RESULT_W),
        .DEPTH(TAGS)
    ) u_result_table (
        .clk    (clk),
        .wr_en  (re_done_any),
        .wr_addr(re_done_own_tag),
        .wr_data(result_wr_data),
        .rd_en  (result_rd_en),
        .rd_addr(result_rd_tag),
        .rd_data(result_rd_data)
    );

    // ------------------------------------------------------------------------
    // Dispatch sequencing
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n) begin
            rd_state_reg         <= R_IDLE;
            rd_tag_reg           <= {TAG_W{1'b0}};
            rd_re_reg            <= 1'b0;
            rd_second_reg        <= 1'b0;
            rd_step_reg          <= 5'd0;
            rd_scan_reg          <= 1'b0;
            rd_scan_index_reg    <= 4'd0;
            rd_fence_reg         <= 1'b0;
            rd_partner_done_reg  <= 1'b0;
            hold_reg             <= 1'b0;
            re_busy_reg          <= {RE_N{1'b0}};
            re_tag_reg           <= {(RE_N * TAG_W) {1'b0}};
            re_ctx_reg           <= {(RE_N * CTX_W) {1'b0}};
            re_slot_reg          <= {(RE_N * SLOT_W) {1'b0}};
            re_mask_reg          <= {(RE_N * SLOTS) {1'b0}};
            sync_count_reg       <= 2'd0;
            rws_reg              <= 1'b0;
            rd_is_second_reg     <= 1'b0;
            rd_pair_rws_reg      <= 1'b0;
            fence_clear_late_reg <= 1'b0;
            fence_clear_reg      <= {RE_N{1'b0}};
            req_head_reg         <= {TAG_W{1'b0}};
            req_tail_reg         <= {TAG_W{1'b0}};
            req_count_reg        <= {(TAG_W + 1) {1'b0}};
        end else begin
            rd_scan_reg       <= (rd_state_reg == R_REFS) && (rd_step_reg < 5'd16);
            rd_scan_index_reg <= rd_step_reg[3:0];

            // Admission order queue
            if (pic_valid) begin
                req_tail_reg <= req_tail_reg + 1'b1;
            end
            if (pic_valid && !re_start_take) begin
                req_count_reg <= req_count_reg + 1'b1;
            end else if (!pic_valid && re_start_take) begin
                req_count_reg <= req_count_reg - 1'b1;
            end
            if (re_start_take) begin
                req_head_reg <= req_head_reg + 1'b1;
            end

            // A partner that finishes during the reference scan may have
            // fenced entries already sent, so its clear is sent after start.
            fence_clear_reg <= {RE_N{1'b0}};
            for (r = 0; r < NUM_RE; r = r + 1) begin
                if (re_done_take[r] && (NUM_RE > 1)) begin
                    if (re_busy_reg[1-r] && !(re_start_take && (rd_re_reg != r[0]))) begin
                        fence_clear_reg[1-r] <= 1'b1;
                    end
                end
            end
            if (fence_clear_late_reg) begin
                fence_clear_reg[rd_re_reg] <= 1'b1;
                fence_clear_late_reg <= 1'b0;
            end

            case (rd_state_reg)
                R_IDLE: begin
                    rd_second_reg <= 1'b0;
                    if (dispatch_sync) begin
                        rd_tag_reg    <= head_tag;
                        rd_re_reg     <= 1'b0;
                        rd_second_reg <= head_pair;
                        rd_state_reg  <= R_HOLD;
                    end else if (dispatch_async) begin
                        rd_tag_reg   <= head_tag;
                        rd_re_reg    <= free_re;
                        rd_state_reg <= R_HOLD;
                    end
                end
                R_HOLD: begin
                    hold_reg     <= hold_hit;
                    rd_state_reg <= R_CHECK;
                end
                R_CHECK: begin
                    rd_state_reg <= hold_reg ? R_IDLE : R_INVAL;
                end
                R_INVAL: begin
                    rd_partner_done_reg <= 1'b0;
                    rd_fence_reg        <= 1'b0;
                    rd_step_reg         <= 5'd0;
                    if (l2_inval_ready) begin
                        rd_state_reg <= R_REFS;
                    end
                end
                R_REFS: begin
                    rd_step_reg <= rd_step_reg + 1'b1;
                    if (rd_step_reg == 5'd16) begin
                        rd_state_reg <= R_START;
                    end
                end
                R_START: begin
                    if (re_start_take) begin
                        re_busy_reg[rd_re_reg] <= 1'b1;
                        re_tag_reg[rd_re_reg*TAG_W+:TAG_W] <= rd_tag_reg;
                        re_ctx_reg[rd_re_reg*CTX_W+:CTX_W] <= rd_ctx;
                        re_slot_reg[rd_re_reg*SLOT_W+:SLOT_W] <= rd_slot;
                        if (rd_partner_done_reg || (re_done_any && (re_done_index != rd_re_reg))) begin
                            fence_clear_late_reg <= rd_fence_reg;
                        end
                        if (t_sync_reg[rd_tag_reg]) begin
                            sync_count_reg <= sync_count_reg + 1'b1;
                        end
                        // Window synchronization starts with the second picture of
                        // an eligible pair, decided when the first one starts.
                        if (rd_is_second_reg) begin
                            rws_reg <= rd_pair_rws_reg && re_busy_reg[0] && !re_done_take[0];
                        end
                        rd_is_second_reg <= rd_second_reg;
                        if (rd_second_reg) begin
                            rd_tag_reg <= second_tag;
                            rd_re_reg <= 1'b1;
                            rd_second_reg <= 1'b0;
                            rd_state_reg <= R_INVAL;
                            rd_pair_rws_reg <= t_indep_reg[rd_tag_reg] && ctrl_rws_en &&
                                ctrl_l2_en && ctx_rws_en[rd_ctx[CI_W-1:0]];
                        end else begin
                            rd_state_reg <= R_IDLE;
                        end
                    end
                end
                default: begin
                    rd_state_reg <= R_IDLE;
                end
            endcase

            if ((rd_state_reg == R_REFS) || (rd_state_reg == R_START)) begin
                if (re_done_any && (re_done_index != rd_re_reg)) begin
                    rd_partner_done_reg <= 1'b1;
                end
            end
            if (rd_scan_reg && scan_fenced) begin
                rd_fence_reg <= 1'b1;
            end

            // Reference list of the running picture, for the reuse hold
            if (rd_scan_reg) begin
                if (scan_present) begin
                    re_mask_reg[{rd_re_reg, scan_slot}] <= 1'b1;
                end
            end

            // Completion
            for (r = 0; r < NUM_RE; r = r + 1) begin
                if (re_done_take[r]) begin
                    re_busy_reg[r] <= 1'b0;
                    re_mask_reg[r*SLOTS+:SLOTS] <= {SLOTS{1'b0}};
                    rws_reg <= 1'b0;
                    if (t_sync_reg[re_tag_reg[r*TAG_W+:TAG_W]]) begin
                        sync_count_reg <= sync_count_reg - 1'b1 +
                            ((re_start_take && t_sync_reg[rd_tag_reg]) ? 2'd1 : 2'd0);
                    end
                end
            end
        end
    end

    always @(posedge clk) begin
        if (pic_valid) begin
            req_tags_reg[req_tail_reg*TAG_W+:TAG_W] <= pic_tag;
        end
    end

    // ------------------------------------------------------------------------
    // Entropy decoder sequencing
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n) begin
            ed_busy_reg  <= {NUM_ED{1'b0}};
            ed_start_reg <= {NUM_ED{1'b0}};
            ed_tag_reg   <= {TAG_W{1'b0}};
        end else begin
            if (ed_start_take) begin
                ed_start_reg <= {NUM_ED{1'b0}};
            end else if ((ed_start_reg == {NUM_ED{1'b0}}) && edq_valid && ed_pick_valid) begin
                for (e = 0; e < NUM_ED; e = e + 1) begin
                    ed_start_reg[e] <= (ed_pick == e[ED_W-1:0]);
                end
                ed_tag_reg <= edq_tag;
            end
            for (e = 0; e < NUM_ED; e = e + 1) begin
                if (ed_start_valid[e] && ed_start_ready[e]) begin
                    ed_busy_reg[e] <= 1'b1;
                end
                if (ed_done_valid[e] && ed_done_ready[e]) begin
                    ed_busy_reg[e] <= 1'b0;
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Status entries
    // ------------------------------------------------------------------------
    wire [TAG_W-1:0] order_head_tag;
    wire [   IW-1:0] stat_adv_index;
    wire             st_free;
    wire [TAG_W-1:0] st_free_tag;
    wire             st_free_error;
    wire             status_idle;

    lv_sched_status #(
        .NUM_CTX(NUM_CTX)
    ) u_status (
        .clk               (clk),
        .rst_n             (rst_n),
        .ctx_stat_base     (ctx_stat_base),
        .ctx_stat_size     (ctx_stat_size),
        .ctx_stat_wr       (ctx_stat_wr),
        .order_valid       (order_valid),
        .order_ready       (order_ready),
        .order_kind        (order_kind),
        .order_tag         (order_tag),
        .order_ctx         (order_ctx),
        .order_index       (order_index),
        .order_reject      (order_reject),
        .head_tag          (order_head_tag),
        .head_complete     (t_ed_done_reg[order_head_tag] && t_re_done_reg[order_head_tag]),
        .info_tag          (info_tag),
        .info_slot         (t_slot_reg[info_tag*SLOT_W+:SLOT_W]),
        .info_base         ({t_base_reg[info_tag*BASE_W+:BASE_W], 12'd0}),
        .info_compressed   (t_compressed_reg[info_tag]),
        .info_pages        (t_pages_reg[info_tag*16+:16]),
        .info_ed_flags     (t_ed_flags_reg[info_tag*FLAGS_W+:FLAGS_W]),
        .info_ed_cycles    (t_ed_cycles_reg[info_tag*CYC_W+:CYC_W]),
        .info_ed_timeout   (t_ed_timeout_reg[info_tag]),
        .info_ref_error    (t_ref_error_reg[info_tag] || t_late_error_reg[info_tag]),
        .result_rd_en      (result_rd_en),
        .result_rd_tag     (result_rd_tag),
        .result_rd_data    (result_rd_data),
        .bt_done_valid     (bt_done_valid),
        .bt_done_ready     (bt_done_ready),
        .bt_done_ctx       (bt_done_ctx),
        .bt_done_slot      (bt_done_slot),
        .bt_done_base      (bt_done_base),
        .bt_done_compressed(bt_done_compressed),
        .bt_done_error     (bt_done_error),
        .bt_done_pages     (bt_done_pages),
        .m_stat_awvalid    (m_stat_awvalid),
        .m_stat_awready    (m_stat_awready),
        .m_stat_awaddr     (m_stat_awaddr),
        .m_stat_awlen      (m_stat_awlen),
        .m_stat_awid       (m_stat_awid),
        .m_stat_wvalid     (m_stat_wvalid),
        .m_stat_wready     (m_stat_wready),
        .m_stat_wlast      (m_stat_wlast),
        .m_stat_wdata      (m_stat_wdata),
        .m_stat_wstrb      (m_stat_wstrb),
        .m_stat_bvalid     (m_stat_bvalid),
        .m_stat_bready     (m_stat_bready),
        .m_stat_bresp      (m_stat_bresp),
        .m_stat_bid        (m_stat_bid),
        .stat_adv_valid    (stat_adv_valid),
        .stat_adv_ctx      (stat_adv_ctx),
        .stat_adv_index    (stat_adv_index),
        .err_status_axi    (err_status_axi),
        .free_valid        (st_free),
        .free_tag          (st_free_tag),
        .free_error        (st_free_error),
        .idle              (status_idle)
    );

    assign perf_pic = stat_adv_valid;

    // ------------------------------------------------------------------------
    // Picture table updates
    // ------------------------------------------------------------------------

    always @(posedge clk) begin
        if (pic_valid) begin
            t_ctx_reg[pic_tag*CTX_W+:CTX_W] <= pic_ctx;
            t_desc_reg[pic_tag*(ADDR_W-10)+:ADDR_W-10] <= pic_desc_addr[ADDR_W-1:10];
            t_slot_reg[pic_tag*SLOT_W+:SLOT_W] <= pic_out_slot;
            t_base_reg[pic_tag*BASE_W+:BASE_W] <= pic_out_base[ADDR_W-1:12];
            t_width_reg[pic_tag*`LV_MBX_W+:`LV_MBX_W] <= pic_width;
            t_height_reg[pic_tag*`LV_MBY_W+:`LV_MBY_W] <= pic_height;
            t_wd_reg[pic_tag*`LV_WD_W+:`LV_WD_W] <= pic_wd_budget;
            t_conceal_reg[pic_tag*SLOT_W+:SLOT_W] <= pic_conceal;
            t_compressed_reg[pic_tag] <= pic_compressed;
            t_ref_error_reg[pic_tag] <= pic_ref_error;
            t_pages_reg[pic_tag*16+:16] <= pic_pages;
        end
        for (e = 0; e < NUM_ED; e = e + 1) begin
            if (ed_started_valid[e]) begin
                t_pos_reg[ed_started_tag[e*TAG_W+:TAG_W]*`LV_POS_W+:`LV_POS_W] <=
                    ed_started_pos[e*`LV_POS_W+:`LV_POS_W];
            end
            if (ed_start_valid[e] && ed_start_ready[e]) begin
                t_ed_reg[ed_tag_reg*ED_W+:ED_W] <= e[ED_W-1:0];
            end
            if (ed_done_valid[e] && ed_done_ready[e]) begin
                t_ed_flags_reg[ed_done_tag[e*TAG_W+:TAG_W]*FLAGS_W+:FLAGS_W] <=
                    ed_done_flags[e*FLAGS_W+:FLAGS_W];
                t_ed_cycles_reg[ed_done_tag[e*TAG_W+:TAG_W]*CYC_W+:CYC_W] <=
                    ed_done_cycles[e*CYC_W+:CYC_W];
                t_ed_timeout_reg[ed_done_tag[e*TAG_W+:TAG_W]] <= ed_done_timeout[e];
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            tag_used_reg     <= {TAGS{1'b0}};
            t_sync_reg       <= {TAGS{1'b0}};
            t_pair_wait_reg  <= {TAGS{1'b0}};
            t_paired_reg     <= {TAGS{1'b0}};
            t_indep_reg      <= {TAGS{1'b0}};
            t_late_error_reg <= {TAGS{1'b0}};
            t_depends_reg    <= {(TAGS * TAGS) {1'b0}};
            t_started_reg    <= {TAGS{1'b0}};
            t_ed_done_reg    <= {TAGS{1'b0}};
            t_re_done_reg    <= {TAGS{1'b0}};
            superseded_reg   <= {TAGS{1'b0}};
        end else begin
            if (tag_claim) begin
                superseded_reg[tag_claim_id] <= 1'b0;
            end
            if (pic_valid) begin
                for (t = 0; t < TAGS; t = t + 1) begin
                    if (tag_used_reg[t] && (t[TAG_W-1:0] != pic_tag) &&
                        (t_ctx_reg[t*CTX_W+:CTX_W] == pic_ctx) &&
                        (t_slot_reg[t*SLOT_W+:SLOT_W] == pic_out_slot)) begin
                        superseded_reg[t] <= 1'b1;
                    end
                end
            end
            if (tag_claim) begin
                tag_used_reg[tag_claim_id] <= 1'b1;
            end
            if (tag_release) begin
                tag_used_reg[pic_tag] <= 1'b0;
            end
            if (pic_valid) begin
                t_sync_reg[pic_tag]               <= pic_sync;
                t_pair_wait_reg[pic_tag]          <= pic_pair_first;
                t_paired_reg[pic_tag]             <= 1'b0;
                t_indep_reg[pic_tag]              <= 1'b0;
                t_late_error_reg[pic_tag]         <= 1'b0;
                t_started_reg[pic_tag]            <= 1'b0;
                t_ed_done_reg[pic_tag]            <= 1'b0;
                t_re_done_reg[pic_tag]            <= 1'b0;
                t_depends_reg[pic_tag*TAGS+:TAGS] <= pic_depends & tag_used_reg;
            end
            if (pair_valid) begin
                t_pair_wait_reg[pair_tag] <= 1'b0;
                t_paired_reg[pair_tag]    <= pair_joined;
                t_indep_reg[pair_tag]     <= pair_joined && pair_independent;
            end
            for (e = 0; e < NUM_ED; e = e + 1) begin
                if (ed_started_valid[e]) begin
                    t_started_reg[ed_started_tag[e*TAG_W+:TAG_W]] <= 1'b1;
                end
                if (ed_done_valid[e] && ed_done_ready[e]) begin
                    t_ed_done_reg[ed_done_tag[e*TAG_W+:TAG_W]] <= 1'b1;
                end
            end
            if (re_done_any) begin
                t_re_done_reg[re_done_own_tag] <= 1'b1;
            end

            // A finished picture passes its error to every picture that
            // references its buffer, then leaves the dependency matrix.
            if (st_free) begin
                tag_used_reg[st_free_tag] <= 1'b0;
                for (t = 0; t < TAGS; t = t + 1) begin
                    if (st_free_error && t_depends_reg[t*TAGS+{{(32-TAG_W){1'b0}}, st_free_tag}]) begin
                        t_late_error_reg[t] <= 1'b1;
                    end
                    t_depends_reg[t*TAGS+{{(32-TAG_W) {1'b0}}, st_free_tag}] <= 1'b0;
                end
            end
        end
    end

    assign sched_idle = admit_idle && status_idle && (tag_used_reg == {TAGS{1'b0}});

    wire unused_sched = &{1'b0, stat_adv_index, ed_left[TAG_W+1:3], m_stat_bid, re_done_tag, ed_done_mbs, ed_pick, fence_clear_reg, pic_desc_addr[9:0],
        pic_out_base[11:0]};

endmodule
