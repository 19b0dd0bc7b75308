// ============================================================================
// lv_sched_table.v : admission, picture table and status entries
// ============================================================================
`include "lv_defs.vh"

module lv_sched_table #(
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
    input wire [                        31:0] wd_limit,
    input wire [                 NUM_CTX-1:0] ctx_enable,
    input wire [                 NUM_CTX-1:0] ctx_flush,
    input wire [                 NUM_CTX-1:0] ctx_sync,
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

    // Decode tags and status order, seen by the scheduler's checks
    input  wire [  (1<<`LV_TAG_W)-1:0] tag_used,
    output wire                        tag_claim,
    output wire [       `LV_TAG_W-1:0] tag_claim_id,
    output wire                        tag_release,
    output wire                        free_valid,
    output wire [       `LV_TAG_W-1:0] free_tag,
    output wire                        order_valid,
    output wire                        order_ready,
    output wire [       `LV_CTX_W-1:0] order_ctx,
    output wire [`LV_RING_INDEX_W-1:0] order_index,
    output wire [`LV_RING_INDEX_W-1:0] stat_adv_index,

    // Admitted pictures
    input  wire [           2:0] ed_avail,
    output wire                  pic_valid,
    output wire [ `LV_TAG_W-1:0] pic_tag,
    output wire                  pic_sync,
    output wire                  pic_pair_first,
    output wire                  pair_valid,
    output wire [ `LV_TAG_W-1:0] pair_tag,
    output wire                  pair_joined,
    output wire                  ref_wr_en,
    output wire [           7:0] ref_wr_addr,
    output wire [`LV_ADDR_W-5:0] ref_wr_data,

    // Entropy decoder events
    input  wire [            NUM_ED-1:0] ed_start_take,
    input  wire [         `LV_TAG_W-1:0] ed_start_tag,
    output wire [        `LV_ADDR_W-1:0] ed_start_desc_addr,
    output wire [          `LV_WD_W-1:0] ed_start_wd_limit,
    input  wire [            NUM_ED-1:0] ed_started_valid,
    input  wire [  NUM_ED*`LV_TAG_W-1:0] ed_started_tag,
    input  wire [  NUM_ED*`LV_POS_W-1:0] ed_started_pos,
    input  wire [            NUM_ED-1:0] ed_done_take,
    input  wire [  NUM_ED*`LV_TAG_W-1:0] ed_done_tag,
    input  wire [NUM_ED*`LV_FLAGS_W-1:0] ed_done_flags,
    input  wire [  NUM_ED*`LV_CYC_W-1:0] ed_done_cycles,
    input  wire [            NUM_ED-1:0] ed_done_timeout,

    // Picture in dispatch
    input  wire [ `LV_TAG_W-1:0] rd_tag,
    output wire [ `LV_CTX_W-1:0] rd_ctx,
    output wire [`LV_SLOT_W-1:0] rd_slot,
    output wire [`LV_ADDR_W-1:0] rd_base,
    output wire [  `LV_ED_W-1:0] rd_ring,
    output wire [ `LV_POS_W-1:0] rd_pos,
    output wire [ `LV_MBX_W-1:0] rd_width,
    output wire [ `LV_MBY_W-1:0] rd_height,
    output wire [  `LV_WD_W-1:0] rd_wd_limit,
    output wire [`LV_SLOT_W-1:0] rd_conceal,
    output wire                  rd_compressed,
    output wire [          15:0] rd_pages,
    output wire                  rd_independent,

    // Engine results, one engine a cycle, lowest index first
    input  wire [             NUM_RE-1:0] re_done_valid,
    output reg  [             NUM_RE-1:0] re_done_ready,
    output reg                            re_done_index,
    input  wire [          `LV_TAG_W-1:0] re_done_own_tag,
    input  wire [NUM_RE*`LV_RESULT_W-1:0] re_done_result,
    input  wire [ NUM_RE*`LV_FLAGS_W-1:0] re_done_flags,
    input  wire [NUM_RE*`LV_MBADDR_W-1:0] re_done_decoded,
    input  wire [NUM_RE*`LV_MBADDR_W-1:0] re_done_concealed,
    input  wire [   NUM_RE*`LV_CYC_W-1:0] re_done_cycles,
    input  wire [NUM_RE*`LV_ERRMAP_W-1:0] re_done_errmap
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
    localparam ED_W = `LV_ED_W;
    localparam MBA_W = `LV_MBADDR_W;
    localparam FLAGS_W = `LV_FLAGS_W;
    localparam CYC_W = `LV_CYC_W;
    localparam MAP_W = `LV_ERRMAP_W;
    localparam RES_W = `LV_RESULT_W;
    localparam RESULT_W = RES_W + FLAGS_W + 2 * MBA_W + CYC_W + MAP_W;

    integer                 cr6;
    integer                 t;
    integer                 e;

    // ------------------------------------------------------------------------
    // Admission
    // ------------------------------------------------------------------------
    wire    [          1:0] order_kind;
    wire    [    TAG_W-1:0] order_tag;

    wire    [    RES_W-1:0] order_reject;

    wire    [    CTX_W-1:0] pic_ctx;
    wire    [   ADDR_W-1:0] pic_desc_addr;
    wire    [   SLOT_W-1:0] pic_out_slot;
    wire    [   ADDR_W-1:0] pic_out_base;
    wire    [`LV_MBX_W-1:0] pic_width;
    wire    [`LV_MBY_W-1:0] pic_height;
    wire    [ `LV_WD_W-1:0] pic_wd_budget;
    wire    [   SLOT_W-1:0] pic_conceal;
    wire                    pic_compressed;
    wire    [         15:0] pic_pages;
    wire                    pic_ref_error;
    wire    [     TAGS-1:0] pic_depends;
    wire                    pair_independent;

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
        .desc_beat_valid   (desc_beat_valid),
        .desc_beat_index   (desc_beat_index),
        .tag_free          (~tag_used),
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
        .ref_wr_en         (ref_wr_en),
        .ref_wr_addr       (ref_wr_addr),
        .ref_wr_data       (ref_wr_data),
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
    reg [      TAGS*CTX_W-1:0] t_ctx_reg;
    reg [TAGS*(ADDR_W-10)-1:0] t_desc_reg;
    reg [     TAGS*SLOT_W-1:0] t_slot_reg;
    reg [     TAGS*BASE_W-1:0] t_base_reg;
    reg [  TAGS*`LV_MBX_W-1:0] t_width_reg;
    reg [  TAGS*`LV_MBY_W-1:0] t_height_reg;
    reg [   TAGS*`LV_WD_W-1:0] t_wd_reg;
    reg [     TAGS*SLOT_W-1:0] t_conceal_reg;
    reg [            TAGS-1:0] t_indep_reg;
    reg [         TAGS*16-1:0] t_pages_reg;
    reg [            TAGS-1:0] t_compressed_reg;
    reg [            TAGS-1:0] t_ref_error_reg;
    reg [            TAGS-1:0] t_late_error_reg;
    reg [       TAGS*TAGS-1:0] t_depends_reg;
    reg [  TAGS*`LV_POS_W-1:0] t_pos_reg;
    reg [       TAGS*ED_W-1:0] t_ed_reg;
    reg [            TAGS-1:0] t_ed_done_reg;
    reg [    TAGS*FLAGS_W-1:0] t_ed_flags_reg;
    reg [      TAGS*CYC_W-1:0] t_ed_cycles_reg;
    reg [            TAGS-1:0] t_ed_timeout_reg;
    reg [            TAGS-1:0] t_re_done_reg;

    assign ed_start_desc_addr = {t_desc_reg[ed_start_tag*(ADDR_W-10)+:ADDR_W-10], 10'd0};
    assign ed_start_wd_limit  = t_wd_reg[ed_start_tag*`LV_WD_W+:`LV_WD_W];

    assign rd_ctx             = t_ctx_reg[rd_tag*CTX_W+:CTX_W];
    assign rd_slot            = t_slot_reg[rd_tag*SLOT_W+:SLOT_W];
    assign rd_base            = {t_base_reg[rd_tag*BASE_W+:BASE_W], 12'd0};
    assign rd_ring            = t_ed_reg[rd_tag*ED_W+:ED_W];
    assign rd_pos             = t_pos_reg[rd_tag*`LV_POS_W+:`LV_POS_W];
    assign rd_width           = t_width_reg[rd_tag*`LV_MBX_W+:`LV_MBX_W];
    assign rd_height          = t_height_reg[rd_tag*`LV_MBY_W+:`LV_MBY_W];
    assign rd_wd_limit        = t_wd_reg[rd_tag*`LV_WD_W+:`LV_WD_W];
    assign rd_conceal         = t_conceal_reg[rd_tag*SLOT_W+:SLOT_W];
    assign rd_compressed      = t_compressed_reg[rd_tag];
    assign rd_pages           = t_pages_reg[rd_tag*16+:16];
    assign rd_independent     = t_indep_reg[rd_tag];

    // ------------------------------------------------------------------------
    // Results wait here until the status entry is written
    // ------------------------------------------------------------------------
    reg [RESULT_W-1:0] result_wr_data;
    wire re_done_any = |re_done_valid;

    always @(*) begin
        re_done_ready = {NUM_RE{1'b0}};
        re_done_index = 1'b0;
        for (cr6 = NUM_RE - 1; cr6 >= 0; cr6 = cr6 - 1) begin
            if (re_done_valid[cr6]) begin
                re_done_ready      = {NUM_RE{1'b0}};
                re_done_ready[cr6] = 1'b1;
                re_done_index      = cr6[0];
            end
        end
    end

    always @(*) begin
        result_wr_data = {RESULT_W{1'b0}};
        for (cr6 = 0; cr6 < NUM_RE; cr6 = cr6 + 1) begin
            if (re_done_ready[cr6]) begin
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
    // Status entries
    // ------------------------------------------------------------------------
    wire [TAG_W-1:0] order_head_tag;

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
        .free_valid        (free_valid),
        .free_tag          (free_tag),
        .free_error        (st_free_error),
        .idle              (status_idle)
    );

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
            if (ed_start_take[e]) begin
                t_ed_reg[ed_start_tag*ED_W+:ED_W] <= e[ED_W-1:0];
            end
            if (ed_done_take[e]) begin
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

            t_indep_reg      <= {TAGS{1'b0}};
            t_late_error_reg <= {TAGS{1'b0}};
            t_depends_reg    <= {(TAGS * TAGS) {1'b0}};
            t_ed_done_reg    <= {TAGS{1'b0}};
            t_re_done_reg    <= {TAGS{1'b0}};
            superseded_reg   <= {TAGS{1'b0}};
        end else begin
            if (tag_claim) begin
                superseded_reg[tag_claim_id] <= 1'b0;
            end
            if (pic_valid) begin
                for (t = 0; t < TAGS; t = t + 1) begin
                    if (tag_used[t] && (t[TAG_W-1:0] != pic_tag) &&
                        (t_ctx_reg[t*CTX_W+:CTX_W] == pic_ctx) &&
                        (t_slot_reg[t*SLOT_W+:SLOT_W] == pic_out_slot)) begin
                        superseded_reg[t] <= 1'b1;
                    end
                end
            end

            if (pic_valid) begin
                t_indep_reg[pic_tag]              <= 1'b0;
                t_late_error_reg[pic_tag]         <= 1'b0;
                t_ed_done_reg[pic_tag]            <= 1'b0;
                t_re_done_reg[pic_tag]            <= 1'b0;
                t_depends_reg[pic_tag*TAGS+:TAGS] <= pic_depends & tag_used;
            end
            if (pair_valid) begin
                t_indep_reg[pair_tag] <= pair_joined && pair_independent;
            end
            for (e = 0; e < NUM_ED; e = e + 1) begin
                if (ed_done_take[e]) begin
                    t_ed_done_reg[ed_done_tag[e*TAG_W+:TAG_W]] <= 1'b1;
                end
            end
            if (re_done_any) begin
                t_re_done_reg[re_done_own_tag] <= 1'b1;
            end

            // A finished picture passes its error to every picture that
            // references its buffer, then leaves the dependency matrix.
            if (free_valid) begin
                for (t = 0; t < TAGS; t = t + 1) begin
                    if (st_free_error && t_depends_reg[t*TAGS+{{(32-TAG_W){1'b0}}, free_tag}]) begin
                        t_late_error_reg[t] <= 1'b1;
                    end
                    t_depends_reg[t*TAGS+{{(32-TAG_W) {1'b0}}, free_tag}] <= 1'b0;
                end
            end
        end
    end

    assign idle = admit_idle && status_idle;

    wire unused_table = &{1'b0, pic_desc_addr[9:0], pic_out_base[11:0]};

endmodule
