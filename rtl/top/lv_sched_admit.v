// ============================================================================
// lv_sched_admit.v : descriptor fetch, admission and buffer table
// ============================================================================
`include "lv_defs.vh"

module lv_sched_admit #(
    parameter NUM_ED         = 4,
    parameter NUM_CTX        = 32,
    parameter NUM_RE         = 2,
    parameter HAS_L2         = 1,
    parameter MAX_WIDTH_MBS  = 480,
    parameter MAX_HEIGHT_MBS = 270,
    parameter TAGS           = 16
) (
    input wire clk,
    input wire rst_n,

    // Settings
    input wire                                ctrl_enable,
    input wire                                ctrl_rc_en,
    input wire [                        31:0] wd_limit,
    input wire [                 NUM_CTX-1:0] ctx_enable,
    input wire [                 NUM_CTX-1:0] ctx_flush,
    input wire [                 NUM_CTX-1:0] ctx_sync,
    input wire [      NUM_CTX*`LV_ADDR_W-1:0] ctx_desc_base,
    input wire [NUM_CTX*`LV_RING_INDEX_W-1:0] ctx_desc_size,
    input wire [NUM_CTX*`LV_RING_INDEX_W-1:0] ctx_desc_prod,
    input wire [NUM_CTX*`LV_RING_INDEX_W-1:0] ctx_desc_cons,
    input wire [NUM_CTX*`LV_RING_INDEX_W-1:0] ctx_stat_size,
    input wire [NUM_CTX*`LV_RING_INDEX_W-1:0] ctx_stat_wr,
    input wire [NUM_CTX*`LV_RING_INDEX_W-1:0] ctx_stat_rd,

    // Context bookkeeping
    input  wire                 stat_adv_valid,
    input  wire [`LV_CTX_W-1:0] stat_adv_ctx,
    output wire                 cons_adv_valid,
    output wire [`LV_CTX_W-1:0] cons_adv_ctx,
    input  wire [          2:0] ed_avail,
    output reg  [  NUM_CTX-1:0] flush_done,
    output reg  [  NUM_CTX-1:0] ctx_active,
    output wire                 err_desc_axi,
    output wire                 idle,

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
    output wire                     desc_beat_valid,
    output wire [              4:0] desc_beat_index,

    // Decode tags
    input  wire [     TAGS-1:0] tag_free,
    output wire                 tag_claim,
    output wire [`LV_TAG_W-1:0] tag_claim_id,
    output wire                 tag_release,

    // Status order entries
    input  wire                        order_ready,
    output wire                        order_valid,
    output wire [                 1:0] order_kind,
    output wire [       `LV_TAG_W-1:0] order_tag,
    output wire [       `LV_CTX_W-1:0] order_ctx,
    output wire [`LV_RING_INDEX_W-1:0] order_index,
    output wire [    `LV_RESULT_W-1:0] order_reject,

    // Admitted picture
    output wire                  pic_valid,
    output wire [ `LV_TAG_W-1:0] pic_tag,
    output wire [ `LV_CTX_W-1:0] pic_ctx,
    output wire [`LV_ADDR_W-1:0] pic_desc_addr,
    output wire [`LV_SLOT_W-1:0] pic_out_slot,
    output wire [`LV_ADDR_W-1:0] pic_out_base,
    output wire [ `LV_MBX_W-1:0] pic_width,
    output wire [ `LV_MBY_W-1:0] pic_height,
    output wire [  `LV_WD_W-1:0] pic_wd_budget,
    output wire [`LV_SLOT_W-1:0] pic_conceal,
    output wire                  pic_sync,
    output wire                  pic_pair_first,
    output wire                  pic_compressed,
    output wire [          15:0] pic_pages,
    output wire                  pic_ref_error,
    output wire [      TAGS-1:0] pic_depends,

    // Sync pair decision for the last first-of-pair picture
    output wire                 pair_valid,
    output wire [`LV_TAG_W-1:0] pair_tag,
    output wire                 pair_joined,
    output wire                 pair_independent,

    // Reference table of admitted pictures
    output wire                  ref_wr_en,
    output wire [           7:0] ref_wr_addr,
    output wire [`LV_ADDR_W-5:0] ref_wr_data,

    // Buffer table update of a finished picture
    input  wire                  bt_done_valid,
    output wire                  bt_done_ready,
    input  wire [ `LV_CTX_W-1:0] bt_done_ctx,
    input  wire [`LV_SLOT_W-1:0] bt_done_slot,
    input  wire [`LV_ADDR_W-1:0] bt_done_base,
    input  wire                  bt_done_compressed,
    input  wire                  bt_done_error,
    input  wire [          15:0] bt_done_pages,
    input  wire [ `LV_TAG_W-1:0] bt_done_tag,
    input  wire                  bt_done_skip
);

    // ------------------------------------------------------------------------
    // Widths and codes
    // ------------------------------------------------------------------------
    localparam IW = `LV_RING_INDEX_W;
    localparam ADDR_W = `LV_ADDR_W;
    localparam TAG_W = `LV_TAG_W;
    localparam CTX_W = `LV_CTX_W;
    localparam SLOT_W = `LV_SLOT_W;
    localparam SLOTS = `LV_NUM_SLOTS;
    localparam BASE_W = ADDR_W - 12;
    localparam OST_W = 6;
    localparam CI_W = (NUM_CTX <= 2) ? 1 : $clog2(NUM_CTX);
    localparam BT_AW = CI_W + SLOT_W;
    localparam PAGES_W = 16;
    // Buffer table word: pages, base, compressed, error, pending, writer tag
    localparam BT_W = PAGES_W + BASE_W + 3 + TAG_W;

    localparam [1:0] KIND_PIC = 2'd0;
    localparam [1:0] KIND_REJECT = 2'd1;
    localparam [1:0] KIND_FLUSH = 2'd2;

    localparam [3:0] A_IDLE = 4'd0;
    localparam [3:0] A_ADDR = 4'd1;
    localparam [3:0] A_ADDR2 = 4'd2;
    localparam [3:0] A_FETCH = 4'd3;
    localparam [3:0] A_FIELDS = 4'd4;
    localparam [3:0] A_SIZE = 4'd5;
    localparam [3:0] A_REFS = 4'd6;
    localparam [3:0] A_DECIDE = 4'd7;
    localparam [3:0] A_SETTLE = 4'd8;

    integer                     cc1;
    integer                     c;

    // ------------------------------------------------------------------------
    // Context eligibility
    // ------------------------------------------------------------------------
    reg     [              3:0] state_reg;
    reg     [        CTX_W-1:0] ctx_reg;
    wire                        busy_ctx = (state_reg != A_IDLE) && (state_reg != A_SETTLE);
    reg     [NUM_CTX*OST_W-1:0] outstanding_reg;
    reg     [      NUM_CTX-1:0] request_reg;
    reg     [      NUM_CTX-1:0] avail_reg;
    wire    [   NUM_CTX*IW-1:0] pend;
    wire    [   NUM_CTX*IW-1:0] used;
    wire    [   NUM_CTX*IW-1:0] space;
    wire    [      NUM_CTX-1:0] arb_grant;
    wire                        arb_take;
    reg                         pair_pending_reg;
    reg     [        CTX_W-1:0] pair_ctx_reg;

    genvar g;
    generate
        for (g = 0; g < NUM_CTX; g = g + 1) begin : g_ctx_count
            assign pend[g*IW+:IW]  = ctx_desc_prod[g*IW+:IW] - ctx_desc_cons[g*IW+:IW];
            assign used[g*IW+:IW]  = ctx_stat_wr[g*IW+:IW] - ctx_stat_rd[g*IW+:IW];
            assign space[g*IW+:IW] = ctx_stat_size[g*IW+:IW] - used[g*IW+:IW];
        end
    endgenerate

    always @(posedge clk) begin
        if (!rst_n) begin
            request_reg <= {NUM_CTX{1'b0}};
            avail_reg   <= {NUM_CTX{1'b0}};
            flush_done  <= {NUM_CTX{1'b0}};
            ctx_active  <= {NUM_CTX{1'b0}};
        end else begin
            for (c = 0; c < NUM_CTX; c = c + 1) begin
                request_reg[c] <= ctrl_enable && ctx_enable[c] &&
                    (pend[c*IW+:IW] != {IW{1'b0}}) &&
                    (used[c*IW+:IW] <= ctx_stat_size[c*IW+:IW]) &&
                    (space[c*IW+:IW] > {{(IW - OST_W) {1'b0}}, outstanding_reg[c*OST_W+:OST_W]});
                avail_reg[c] <= (pend[c*IW+:IW] != {IW{1'b0}}) &&
                    (used[c*IW+:IW] <= ctx_stat_size[c*IW+:IW]) &&
                    (space[c*IW+:IW] > {{(IW - OST_W) {1'b0}}, outstanding_reg[c*OST_W+:OST_W]});
                flush_done[c] <= ctx_flush[c] && (pend[c*IW+:IW] == {IW{1'b0}}) &&
                    (outstanding_reg[c*OST_W+:OST_W] == {OST_W{1'b0}}) && !flush_done[c] &&
                    !(busy_ctx && (ctx_reg == c[CTX_W-1:0]));
                // Active from the cycle after the take, while the context is
                // still enabled, so no ring write lands between the two. A
                // context stays active while the second picture of its pair
                // waits, because that take does not check its enable.
                ctx_active[c] <= (outstanding_reg[c*OST_W+:OST_W] != {OST_W{1'b0}}) ||
                    (busy_ctx && (ctx_reg == c[CTX_W-1:0])) || (arb_take && arb_grant[c]) ||
                    (pair_pending_reg && (pair_ctx_reg == c[CTX_W-1:0]));
            end
        end
    end

    // ------------------------------------------------------------------------
    // Admission state
    // ------------------------------------------------------------------------
    reg                is_flush_reg;
    reg                is_second_reg;
    reg  [  TAG_W-1:0] tag_reg;
    reg  [     IW-1:0] index_reg;
    reg  [     IW-1:0] position_reg;
    reg  [ ADDR_W-1:0] desc_base_reg;
    reg  [ ADDR_W-1:0] desc_addr_reg;
    reg  [        1:0] settle_reg;

    reg  [  TAG_W-1:0] pair_tag_reg;
    reg  [ SLOT_W-1:0] pair_out_slot_reg;
    reg  [  SLOTS-1:0] pair_ref_mask_reg;

    wire               arb_valid;
    reg  [  CTX_W-1:0] arb_ctx;
    reg  [  TAG_W-1:0] free_tag;

    always @(*) begin
        arb_ctx = {CTX_W{1'b0}};
        for (cc1 = NUM_CTX - 1; cc1 >= 0; cc1 = cc1 - 1) begin
            if (arb_grant[cc1]) begin
                arb_ctx = cc1[CTX_W-1:0];
            end
        end
        free_tag = {TAG_W{1'b0}};
        for (cc1 = TAGS - 1; cc1 >= 0; cc1 = cc1 - 1) begin
            if (tag_free[cc1]) begin
                free_tag = cc1[TAG_W-1:0];
            end
        end
    end

    wire [CI_W-1:0] arb_ci = arb_ctx[CI_W-1:0];
    wire [CI_W-1:0] pair_ci = pair_ctx_reg[CI_W-1:0];
    wire [CI_W-1:0] ci = ctx_reg[CI_W-1:0];

    // A sync context needs two free decoders for its pair
    wire [2:0] ed_need = (ctx_sync[arb_ci] && (NUM_RE > 1) && (NUM_ED > 1)) ? 3'd2 : 3'd1;

    wire idle_state = (state_reg == A_IDLE);
    // A pair is one admission unit, so neither a flush nor a context disable
    // written after its first picture splits it.
    wire pair_ctx_ok = avail_reg[pair_ci] && ctrl_enable;
    wire start_second = idle_state && pair_pending_reg && pair_ctx_ok && (|tag_free) &&
        order_ready && (ed_avail != 3'd0);
    wire drop_pair = idle_state && pair_pending_reg && !start_second;
    wire arb_flush = ctx_flush[arb_ci];
    wire arb_open = idle_state && !pair_pending_reg && arb_valid && order_ready && ctrl_enable &&
        ctx_enable[arb_ci];
    wire start_flush = arb_open && arb_flush;
    wire start_fetch = arb_open && !arb_flush && (|tag_free) && (ed_avail >= ed_need);
    assign arb_take = start_flush || start_fetch;

    lv_rr_arb #(
        .N(NUM_CTX)
    ) u_ctx_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (request_reg),
        .advance    (arb_take),
        .grant      (arb_grant),
        .grant_valid(arb_valid)
    );

    assign tag_claim    = start_second || start_fetch;
    assign tag_claim_id = free_tag;

    // ------------------------------------------------------------------------
    // Descriptor fetch
    // ------------------------------------------------------------------------
    reg  [2:0] ar_count_reg;
    // The first fetch cycle only loads the descriptor address
    reg        addr_ready_reg;
    reg  [4:0] beat_reg;
    reg        axi_error_reg;
    wire       fetching = (state_reg == A_FETCH);
    wire       ar_take = m_desc_arvalid && m_desc_arready;
    wire       r_take = m_desc_rvalid && m_desc_rready;
    wire       fetch_end = r_take && (beat_reg == 5'd31);

    assign m_desc_arvalid = fetching && addr_ready_reg && (ar_count_reg < 3'd4);
    assign m_desc_araddr  = desc_addr_reg + {{(ADDR_W - 10) {1'b0}}, ar_count_reg[1:0], 8'd0};
    assign m_desc_arlen   = 3'd7;
    assign m_desc_arid    = {`LV_MEM_LID_W{1'b0}};
    assign m_desc_rready  = fetching;

    assign desc_beat_valid = r_take;
    assign desc_beat_index = beat_reg;

    // Captured fields, checks and sizes
    wire [                   8:0] f_width;
    wire [                   8:0] f_height;
    wire [            SLOT_W-1:0] f_conceal;
    wire [            SLOT_W-1:0] out_slot;
    wire [            BASE_W-1:0] out_base;
    wire [`LV_MAX_DPB*SLOT_W-1:0] d_dpb_slot_reg;
    wire [       `LV_MAX_DPB-1:0] used_reg;
    wire [           PAGES_W-1:0] buffer_pages;
    wire [                  31:0] wd_budget;
    wire                          chk_magic_reg;
    wire                          chk_geometry_reg;
    wire                          chk_unsupported_reg;
    wire                          chk_range_reg;
    wire                          chk_out_slot_reg;
    wire                          chk_out_align_reg;
    wire                          chk_dpb_count_reg;
    wire                          chk_bitstream_reg;
    wire                          chk_conceal_reg;

    lv_sched_desc #(
        .MAX_WIDTH_MBS (MAX_WIDTH_MBS),
        .MAX_HEIGHT_MBS(MAX_HEIGHT_MBS),
        .PAGES_W       (PAGES_W)
    ) u_desc (
        .clk                (clk),
        .beat_valid         (r_take),
        .beat_index         (beat_reg),
        .beat_data          (m_desc_rdata),
        .wd_limit           (wd_limit),
        .fields             (state_reg == A_FIELDS),
        .sizes              (state_reg == A_SIZE),
        .width              (f_width),
        .height             (f_height),
        .conceal            (f_conceal),
        .out_slot           (out_slot),
        .out_base           (out_base),
        .d_dpb_slot_reg     (d_dpb_slot_reg),
        .used_reg           (used_reg),
        .buffer_pages       (buffer_pages),
        .wd_budget          (wd_budget),
        .chk_magic_reg      (chk_magic_reg),
        .chk_geometry_reg   (chk_geometry_reg),
        .chk_unsupported_reg(chk_unsupported_reg),
        .chk_range_reg      (chk_range_reg),
        .chk_out_slot_reg   (chk_out_slot_reg),
        .chk_out_align_reg  (chk_out_align_reg),
        .chk_dpb_count_reg  (chk_dpb_count_reg),
        .chk_bitstream_reg  (chk_bitstream_reg),
        .chk_conceal_reg    (chk_conceal_reg)
    );


    // ------------------------------------------------------------------------
    // Buffer table
    // ------------------------------------------------------------------------
    reg [NUM_CTX*SLOTS-1:0] slot_valid_reg;
    reg [4:0] ref_step_reg;
    wire refs_state = (state_reg == A_REFS);
    wire decide_state = (state_reg == A_DECIDE);
    wire [SLOT_W-1:0] read_slot = d_dpb_slot_reg[ref_step_reg[3:0]*SLOT_W+:SLOT_W];
    wire [BT_W-1:0] bt_rd_data;
    wire accept;
    wire out_compressed = ctrl_rc_en && (HAS_L2 != 0);

    // A finished picture's update waits while an admission reads the table,
    // so a read never misses an error flag written during the reference scan.
    assign bt_done_ready = (state_reg != A_FIELDS) && (state_reg != A_SIZE) && !refs_state &&
        !decide_state;

    wire bt_done_take = bt_done_valid && bt_done_ready;
    wire bt_admit_write = decide_state && accept;
    wire bt_wr_en = bt_admit_write || (bt_done_take && !bt_done_skip);
    wire [BT_AW-1:0] bt_wr_addr = bt_admit_write ? {ci, out_slot} :
        {bt_done_ctx[CI_W-1:0], bt_done_slot};
    wire [BT_W-1:0] bt_wr_data = bt_admit_write ?
        {buffer_pages, out_base, out_compressed, 1'b0, 1'b1, tag_reg} :
        {bt_done_pages, bt_done_base[ADDR_W-1:12], bt_done_compressed, bt_done_error, 1'b0,
         bt_done_tag};

    lv_ram_tp #(
        .WIDTH(BT_W),
        .DEPTH(NUM_CTX * SLOTS)
    ) u_buffer_table (
        .clk    (clk),
        .wr_en  (bt_wr_en),
        .wr_addr(bt_wr_addr),
        .wr_data(bt_wr_data),
        .rd_en  (refs_state),
        .rd_addr({ci, read_slot}),
        .rd_data(bt_rd_data)
    );

    // Reference scan, one entry a cycle, results one cycle after the read
    reg scan_valid_reg;
    reg [4:0] scan_step_reg;
    reg ref_self_reg;
    reg ref_invalid_reg;
    reg ref_error_reg;
    reg [TAGS-1:0] depends_reg;
    reg [SLOTS-1:0] ref_mask_reg;

    wire [SLOT_W-1:0] scan_slot = d_dpb_slot_reg[scan_step_reg[3:0]*SLOT_W+:SLOT_W];
    wire scan_present = scan_valid_reg && !scan_step_reg[4] && used_reg[scan_step_reg[3:0]];
    wire scan_slot_valid = slot_valid_reg[{ci, scan_slot}];
    wire [PAGES_W-1:0] bt_pages = bt_rd_data[BT_W-1-:PAGES_W];
    wire [BASE_W-1:0] bt_base = bt_rd_data[TAG_W+3+:BASE_W];
    wire bt_compressed = bt_rd_data[TAG_W+2];
    wire bt_error = bt_rd_data[TAG_W+1];
    wire bt_pending = bt_rd_data[TAG_W];
    wire [TAG_W-1:0] bt_writer = bt_rd_data[TAG_W-1:0];
    wire scan_good = scan_slot_valid && (bt_pages == buffer_pages);
    wire scan_ref = scan_present && scan_good && (scan_slot != out_slot);

    assign ref_wr_en   = scan_valid_reg && !scan_step_reg[4];
    assign ref_wr_addr = {tag_reg, scan_step_reg[3:0]};
    assign ref_wr_data = {scan_ref, bt_compressed, bt_error && !bt_pending, scan_slot, bt_base};

    always @(posedge clk) begin
        if (state_reg == A_FIELDS) begin
            ref_self_reg    <= 1'b0;
            ref_invalid_reg <= 1'b0;
            ref_error_reg   <= 1'b0;
            depends_reg     <= {TAGS{1'b0}};
            ref_mask_reg    <= {SLOTS{1'b0}};
        end else if (scan_valid_reg) begin
            if (scan_present) begin
                ref_mask_reg[scan_slot] <= 1'b1;
                if (scan_slot == out_slot) begin
                    ref_self_reg <= 1'b1;
                end else if (!scan_good) begin
                    ref_invalid_reg <= 1'b1;
                end
                if (scan_ref) begin
                    if (bt_pending) begin
                        depends_reg[bt_writer] <= 1'b1;
                    end else if (bt_error) begin
                        ref_error_reg <= 1'b1;
                    end
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Decision
    // ------------------------------------------------------------------------
    reg [7:0] reason;

    always @(*) begin
        if (axi_error_reg) begin
            reason = `LV_REJ_AXI;
        end else if (chk_magic_reg) begin
            reason = `LV_REJ_MAGIC;
        end else if (chk_geometry_reg) begin
            reason = `LV_REJ_GEOMETRY;
        end else if (chk_unsupported_reg) begin
            reason = `LV_REJ_UNSUPPORTED;
        end else if (chk_range_reg) begin
            reason = `LV_REJ_FIELD_RANGE;
        end else if (chk_dpb_count_reg) begin
            reason = `LV_REJ_DPB_COUNT;
        end else if (chk_out_slot_reg) begin
            reason = `LV_REJ_OUT_SLOT;
        end else if (chk_out_align_reg) begin
            reason = `LV_REJ_OUT_ALIGN;
        end else if (chk_bitstream_reg) begin
            reason = `LV_REJ_BITSTREAM;
        end else if (ref_self_reg) begin
            reason = `LV_REJ_REF_SELF;
        end else if (ref_invalid_reg) begin
            reason = `LV_REJ_REF_INVALID;
        end else if (chk_conceal_reg) begin
            reason = `LV_REJ_CONCEAL_REF;
        end else begin
            reason = `LV_REJ_NONE;
        end
    end

    assign accept = (reason == `LV_REJ_NONE);

    wire sync_ctx = ctx_sync[ci] && (NUM_RE > 1);
    wire second_held = pair_ref_mask_reg[out_slot] || (pair_out_slot_reg == out_slot);
    wire second_joined = is_second_reg && accept && !second_held;
    wire first_sync = sync_ctx && !second_joined;
    wire reject_invalidates = (reason != `LV_REJ_AXI) && (reason != `LV_REJ_MAGIC);

    // Order entries
    assign order_valid      = decide_state || (state_reg == A_ADDR2 && is_flush_reg);
    assign order_kind       = is_flush_reg ? KIND_FLUSH : accept ? KIND_PIC : KIND_REJECT;
    assign order_tag        = tag_reg;
    assign order_ctx        = ctx_reg;
    assign order_index      = index_reg;
    assign order_reject     = is_flush_reg ? `LV_REJ_NONE : reason;

    assign cons_adv_valid   = (fetching && fetch_end) || (state_reg == A_ADDR2 && is_flush_reg);
    assign cons_adv_ctx     = ctx_reg;

    assign tag_release      = decide_state && !accept;

    assign pic_valid        = decide_state && accept;
    assign pic_tag          = tag_reg;
    assign pic_ctx          = ctx_reg;
    assign pic_desc_addr    = desc_addr_reg;
    assign pic_out_slot     = out_slot;
    assign pic_out_base     = {out_base, 12'd0};
    assign pic_width        = f_width;
    assign pic_height       = f_height;
    assign pic_wd_budget    = wd_budget;
    assign pic_conceal      = f_conceal;
    assign pic_sync         = sync_ctx;
    assign pic_pair_first   = first_sync;
    assign pic_compressed   = out_compressed;
    assign pic_pages        = buffer_pages;
    assign pic_ref_error    = ref_error_reg;
    assign pic_depends      = depends_reg;

    assign pair_valid       = drop_pair || (decide_state && is_second_reg);
    assign pair_tag         = pair_tag_reg;
    assign pair_joined      = !drop_pair && second_joined;
    assign pair_independent = !ref_mask_reg[pair_out_slot_reg];

    assign err_desc_axi     = decide_state && axi_error_reg;
    assign idle             = idle_state && !pair_pending_reg;

    // ------------------------------------------------------------------------
    // Sequencing
    // ------------------------------------------------------------------------
    wire [IW-1:0] sel_size = ctx_desc_size[ci*IW+:IW];

    always @(posedge clk) begin
        if (idle_state) begin
            ctx_reg       <= start_second ? pair_ctx_reg : arb_ctx;
            is_flush_reg  <= !start_second && arb_flush;
            is_second_reg <= start_second;
            tag_reg       <= free_tag;
        end
        if (state_reg == A_ADDR) begin
            index_reg     <= ctx_desc_cons[ci*IW+:IW];
            desc_base_reg <= ctx_desc_base[ci*ADDR_W+:ADDR_W];
        end
        if (state_reg == A_ADDR2) begin
            position_reg <= index_reg & (sel_size - 1'b1);
        end
        if (fetching && !addr_ready_reg) begin
            desc_addr_reg <= desc_base_reg + {{(ADDR_W - IW - 10) {1'b0}}, position_reg, 10'd0};
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg         <= A_IDLE;
            ar_count_reg      <= 3'd0;
            addr_ready_reg    <= 1'b0;
            beat_reg          <= 5'd0;
            axi_error_reg     <= 1'b0;
            ref_step_reg      <= 5'd0;
            scan_valid_reg    <= 1'b0;
            scan_step_reg     <= 5'd0;
            settle_reg        <= 2'd0;
            pair_pending_reg  <= 1'b0;
            pair_ctx_reg      <= {CTX_W{1'b0}};
            pair_tag_reg      <= {TAG_W{1'b0}};
            pair_out_slot_reg <= {SLOT_W{1'b0}};
            pair_ref_mask_reg <= {SLOTS{1'b0}};
        end else begin
            scan_valid_reg <= refs_state;
            scan_step_reg  <= ref_step_reg;
            if (drop_pair) begin
                pair_pending_reg <= 1'b0;
            end
            case (state_reg)
                A_IDLE: begin
                    if (start_second || start_flush || start_fetch) begin
                        state_reg <= A_ADDR;
                    end
                end
                A_ADDR: begin
                    state_reg <= A_ADDR2;
                end
                A_ADDR2: begin
                    if (is_flush_reg) begin
                        state_reg  <= A_SETTLE;
                        settle_reg <= 2'd3;
                    end else begin
                        state_reg      <= A_FETCH;
                        ar_count_reg   <= 3'd0;
                        beat_reg       <= 5'd0;
                        axi_error_reg  <= 1'b0;
                        addr_ready_reg <= 1'b0;
                    end
                end
                A_FETCH: begin
                    addr_ready_reg <= 1'b1;
                    if (ar_take) begin
                        ar_count_reg <= ar_count_reg + 1'b1;
                    end
                    if (r_take) begin
                        beat_reg <= beat_reg + 1'b1;
                        if (m_desc_rresp != `LV_RESP_OKAY) begin
                            axi_error_reg <= 1'b1;
                        end
                        if (fetch_end) begin
                            state_reg <= A_FIELDS;
                        end
                    end
                end
                A_FIELDS: begin
                    state_reg    <= A_SIZE;
                    ref_step_reg <= 5'd0;
                end
                A_SIZE: begin
                    // Size products settle over the reference scan; the page
                    // count is ready three cycles after the fields.
                    if (ref_step_reg == 5'd3) begin
                        state_reg    <= A_REFS;
                        ref_step_reg <= 5'd0;
                    end else begin
                        ref_step_reg <= ref_step_reg + 1'b1;
                    end
                end
                A_REFS: begin
                    ref_step_reg <= ref_step_reg + 1'b1;
                    if (ref_step_reg == 5'd16) begin
                        state_reg <= A_DECIDE;
                    end
                end
                A_DECIDE: begin
                    state_reg  <= A_SETTLE;
                    settle_reg <= 2'd3;
                    if (accept && first_sync && (NUM_RE > 1)) begin
                        pair_pending_reg  <= 1'b1;
                        pair_ctx_reg      <= ctx_reg;
                        pair_tag_reg      <= tag_reg;
                        pair_out_slot_reg <= out_slot;
                        pair_ref_mask_reg <= ref_mask_reg;
                    end else if (is_second_reg) begin
                        pair_pending_reg <= 1'b0;
                    end
                end
                default: begin
                    if (settle_reg == 2'd0) begin
                        state_reg <= A_IDLE;
                    end else begin
                        settle_reg <= settle_reg - 1'b1;
                    end
                end
            endcase
        end
    end

    // ------------------------------------------------------------------------
    // Status entries owed and slot valid bits
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n) begin
            outstanding_reg <= {(NUM_CTX * OST_W) {1'b0}};
            slot_valid_reg  <= {(NUM_CTX * SLOTS) {1'b0}};
        end else begin
            for (c = 0; c < NUM_CTX; c = c + 1) begin
                if ((order_valid && (order_ctx == c[CTX_W-1:0])) &&
                    !(stat_adv_valid && (stat_adv_ctx == c[CTX_W-1:0]))) begin
                    outstanding_reg[c*OST_W+:OST_W] <= outstanding_reg[c*OST_W+:OST_W] + 1'b1;
                end else if (!(order_valid && (order_ctx == c[CTX_W-1:0])) &&
                             (stat_adv_valid && (stat_adv_ctx == c[CTX_W-1:0]))) begin
                    outstanding_reg[c*OST_W+:OST_W] <= outstanding_reg[c*OST_W+:OST_W] - 1'b1;
                end
            end
            if (decide_state && accept) begin
                slot_valid_reg[{ci, out_slot}] <= 1'b1;
            end else if (decide_state && reject_invalidates) begin
                slot_valid_reg[{ci, out_slot}] <= 1'b0;
            end
        end
    end

    wire unused_admit = &{1'b0, m_desc_rlast, m_desc_rid, position_reg[IW-1], bt_done_base[11:0],
        bt_done_ctx};

endmodule
