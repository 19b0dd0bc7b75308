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
    output wire [           `LV_WD_W-1:0] ed_start_wd_limit,
    output wire [             NUM_ED-1:0] ed_desc_wr_en,
    output wire [ `LV_ED_DESC_BEAT_W-1:0] ed_desc_wr_beat,
    output wire [         `LV_MEM_DW-1:0] ed_desc_wr_data,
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
    localparam SLOT_W = `LV_SLOT_W;
    localparam DPB = `LV_MAX_DPB;
    localparam CI_W = (NUM_CTX <= 2) ? 1 : $clog2(NUM_CTX);
    localparam REF_W = 3 + SLOT_W + BASE_W;
    localparam SLOTS = `LV_NUM_SLOTS;
    // Engine state is kept for two engines, the second stays idle in a
    // one-engine build
    localparam RE_N = 2;

    integer                        cr4;

    integer                        e;
    integer                        r;

    // ------------------------------------------------------------------------
    // Admission, picture table and status entries
    // ------------------------------------------------------------------------
    wire                           pic_valid;
    wire    [           TAG_W-1:0] pic_tag;
    wire                           pic_sync;
    wire                           pic_pair_first;
    wire                           pair_valid;
    wire    [           TAG_W-1:0] pair_tag;
    wire                           pair_joined;
    wire    [                 2:0] ed_avail;
    wire                           ref_ram_wr_en;
    wire    [                 7:0] ref_ram_wr_addr;
    wire    [           REF_W-1:0] ref_ram_wr_data;
    wire    [           CTX_W-1:0] rd_ctx;
    wire    [          SLOT_W-1:0] rd_slot;
    wire    [          ADDR_W-1:0] rd_base;
    wire    [                15:0] rd_pages;
    wire                           rd_independent;
    wire                           table_idle;
    reg     [            TAGS-1:0] tag_used_reg;
    wire                           tag_claim;
    wire    [           TAG_W-1:0] tag_claim_id;
    wire                           tag_release;
    wire                           st_free;
    wire    [           TAG_W-1:0] st_free_tag;
    wire                           order_valid;
    wire                           order_ready;
    wire    [           CTX_W-1:0] order_ctx;
    wire    [`LV_RING_INDEX_W-1:0] order_index;
    wire    [`LV_RING_INDEX_W-1:0] stat_adv_index;
    reg     [           TAG_W-1:0] rd_tag_reg;
    wire                           desc_beat_valid;
    wire    [                 4:0] desc_beat_index;
    // Descriptor address of the decoder start, read by the bound checker only
    /* verilator lint_off UNUSEDSIGNAL */
    wire    [          ADDR_W-1:0] ed_start_desc_addr;
    /* verilator lint_on UNUSEDSIGNAL */
    wire    [          NUM_ED-1:0] ed_start_take = ed_start_valid & ed_start_ready;
    wire    [          NUM_ED-1:0] ed_done_take = ed_done_valid & ed_done_ready;
    wire    [          NUM_RE-1:0] re_done_take = re_done_valid & re_done_ready;
    wire                           re_done_index;
    wire                           re_done_any = |re_done_take;
    wire    [           TAG_W-1:0] re_done_own_tag;

    lv_sched_table #(
        .NUM_ED        (NUM_ED),
        .NUM_RE        (NUM_RE),
        .NUM_CTX       (NUM_CTX),
        .HAS_L2        (HAS_L2),
        .MAX_WIDTH_MBS (MAX_WIDTH_MBS),
        .MAX_HEIGHT_MBS(MAX_HEIGHT_MBS)
    ) u_table (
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
        .ctx_stat_base     (ctx_stat_base),
        .ctx_stat_size     (ctx_stat_size),
        .ctx_stat_wr       (ctx_stat_wr),
        .ctx_stat_rd       (ctx_stat_rd),
        .cons_adv_valid    (cons_adv_valid),
        .cons_adv_ctx      (cons_adv_ctx),
        .stat_adv_valid    (stat_adv_valid),
        .stat_adv_ctx      (stat_adv_ctx),
        .flush_done        (flush_done),
        .ctx_active        (ctx_active),
        .err_desc_axi      (err_desc_axi),
        .err_status_axi    (err_status_axi),
        .idle              (table_idle),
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
        .desc_beat_valid   (desc_beat_valid),
        .desc_beat_index   (desc_beat_index),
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
        .tag_used          (tag_used_reg),
        .tag_claim         (tag_claim),
        .tag_claim_id      (tag_claim_id),
        .tag_release       (tag_release),
        .free_valid        (st_free),
        .free_tag          (st_free_tag),
        .order_valid       (order_valid),
        .order_ready       (order_ready),
        .order_ctx         (order_ctx),
        .order_index       (order_index),
        .stat_adv_index    (stat_adv_index),
        .ed_avail          (ed_avail),
        .pic_valid         (pic_valid),
        .pic_tag           (pic_tag),
        .pic_sync          (pic_sync),
        .pic_pair_first    (pic_pair_first),
        .pair_valid        (pair_valid),
        .pair_tag          (pair_tag),
        .pair_joined       (pair_joined),
        .ref_wr_en         (ref_ram_wr_en),
        .ref_wr_addr       (ref_ram_wr_addr),
        .ref_wr_data       (ref_ram_wr_data),
        .ed_start_take     (ed_start_take),
        .ed_start_tag      (ed_start_tag),
        .ed_start_desc_addr(ed_start_desc_addr),
        .ed_start_wd_limit (ed_start_wd_limit),
        .ed_started_valid  (ed_started_valid),
        .ed_started_tag    (ed_started_tag),
        .ed_started_pos    (ed_started_pos),
        .ed_done_take      (ed_done_take),
        .ed_done_tag       (ed_done_tag),
        .ed_done_flags     (ed_done_flags),
        .ed_done_cycles    (ed_done_cycles),
        .ed_done_timeout   (ed_done_timeout),
        .rd_tag            (rd_tag_reg),
        .rd_ctx            (rd_ctx),
        .rd_slot           (rd_slot),
        .rd_base           (rd_base),
        .rd_ring           (re_start_ring),
        .rd_pos            (re_start_pos),
        .rd_width          (re_start_width_mbs),
        .rd_height         (re_start_height_mbs),
        .rd_wd_limit       (re_start_wd_limit),
        .rd_conceal        (re_start_conceal_ref),
        .rd_compressed     (re_start_compressed),
        .rd_pages          (rd_pages),
        .rd_independent    (rd_independent),

        .re_done_own_tag  (re_done_own_tag),
        .re_done_valid    (re_done_valid),
        .re_done_ready    (re_done_ready),
        .re_done_index    (re_done_index),
        .re_done_result   (re_done_result),
        .re_done_flags    (re_done_flags),
        .re_done_decoded  (re_done_decoded),
        .re_done_concealed(re_done_concealed),
        .re_done_cycles   (re_done_cycles),
        .re_done_errmap   (re_done_errmap)
    );

    // Admission flags read by dispatch
    reg [TAGS-1:0] t_sync_reg;
    reg [TAGS-1:0] t_pair_wait_reg;
    reg [TAGS-1:0] t_paired_reg;
    reg [TAGS-1:0] t_started_reg;

    // ------------------------------------------------------------------------
    // Entropy decoder dispatch
    // ------------------------------------------------------------------------
    lv_sched_ed #(
        .NUM_ED(NUM_ED)
    ) u_ed (
        .clk           (clk),
        .rst_n         (rst_n),
        .claim         (tag_claim),
        .claim_drop    (tag_release),
        .pic_valid     (pic_valid),
        .pic_tag       (pic_tag),
        .ed_avail      (ed_avail),
        .beat_valid    (desc_beat_valid),
        .beat_index    (desc_beat_index),
        .beat_data     (m_desc_rdata),
        .ring_room     (ring_room),
        .desc_wr_en    (ed_desc_wr_en),
        .desc_wr_beat  (ed_desc_wr_beat),
        .desc_wr_data  (ed_desc_wr_data),
        .ed_start_valid(ed_start_valid),
        .ed_start_ready(ed_start_ready),
        .ed_start_tag  (ed_start_tag),
        .ed_done_valid (ed_done_valid),
        .ed_done_ready (ed_done_ready)
    );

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

    reg [2:0] rd_state_reg;
    reg rd_re_reg;
    reg rd_second_reg;
    reg [4:0] rd_step_reg;
    reg rd_scan_reg;
    reg [3:0] rd_scan_index_reg;
    reg rd_fence_reg;
    reg rd_partner_done_reg;
    reg hold_reg;
    reg [RE_N-1:0] re_busy_reg;
    reg [RE_N*TAG_W-1:0] re_tag_reg;
    reg [RE_N*CTX_W-1:0] re_ctx_reg;
    reg [RE_N*SLOT_W-1:0] re_slot_reg;
    reg [RE_N*SLOTS-1:0] re_mask_reg;
    reg [RE_N-1:0] fence_clear_reg;
    reg [1:0] sync_count_reg;
    reg rws_reg;
    reg rd_is_second_reg;
    reg rd_pair_rws_reg;
    reg fence_clear_late_reg;

    wire other_re = !rd_re_reg;

    // A partner completing in this cycle counts as finished and fences nothing
    wire other_done_now = re_done_any && (re_done_index == other_re);
    wire other_busy = (NUM_RE > 1) && re_busy_reg[other_re] && !other_done_now;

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
    assign re_start_out_base     = rd_base;
    assign re_start_fence_active = rd_fence_reg;

    assign l2_inval_valid        = (rd_state_reg == R_INVAL);
    assign l2_inval_base         = rd_base;
    assign l2_inval_pages        = rd_pages;

    assign re_busy               = re_busy_reg[NUM_RE-1:0];
    assign re_fence_clear        = fence_clear_reg[NUM_RE-1:0];
    assign rws_active            = rws_reg;

    assign re_done_own_tag       = re_tag_reg[re_done_index*TAG_W+:TAG_W];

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
            // An engine that finished first gets its clear too, so that its
            // flag never outlives the picture it names.
            fence_clear_reg <= {RE_N{1'b0}};
            for (r = 0; r < NUM_RE; r = r + 1) begin
                if (re_done_take[r] && (NUM_RE > 1)) begin
                    if (!(re_start_take && (rd_re_reg != r[0]))) begin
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
                            rd_pair_rws_reg <= rd_independent && ctrl_rws_en &&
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

    assign perf_pic = stat_adv_valid;

    // ------------------------------------------------------------------------
    // Admission flags
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n) begin
            t_sync_reg      <= {TAGS{1'b0}};
            t_pair_wait_reg <= {TAGS{1'b0}};
            t_paired_reg    <= {TAGS{1'b0}};
            t_started_reg   <= {TAGS{1'b0}};
            tag_used_reg    <= {TAGS{1'b0}};
        end else begin
            if (tag_claim) begin
                tag_used_reg[tag_claim_id] <= 1'b1;
            end
            if (tag_release) begin
                tag_used_reg[pic_tag] <= 1'b0;
            end
            if (st_free) begin
                tag_used_reg[st_free_tag] <= 1'b0;
            end
            if (pic_valid) begin
                t_sync_reg[pic_tag]      <= pic_sync;
                t_pair_wait_reg[pic_tag] <= pic_pair_first;
                t_paired_reg[pic_tag]    <= 1'b0;
                t_started_reg[pic_tag]   <= 1'b0;
            end
            if (pair_valid) begin
                t_pair_wait_reg[pair_tag] <= 1'b0;
                t_paired_reg[pair_tag]    <= pair_joined;
            end
            for (e = 0; e < NUM_ED; e = e + 1) begin
                if (ed_started_valid[e]) begin
                    t_started_reg[ed_started_tag[e*TAG_W+:TAG_W]] <= 1'b1;
                end
            end
        end
    end

    assign sched_idle = table_idle && (tag_used_reg == {TAGS{1'b0}});

    wire unused_sched = &{1'b0, re_done_tag, ed_done_mbs, fence_clear_reg, order_valid, order_ready,
        order_ctx, order_index, stat_adv_index};

endmodule
