// ============================================================================
// lv_vdec_core.v : decoder core with parameterized unit counts
// ============================================================================
`include "lv_defs.vh"

module lv_vdec_core #(
    parameter NUM_ED         = 4,
    parameter NUM_RE         = 2,
    parameter NUM_CTX        = 32,
    parameter HAS_L2         = 1,
    parameter AXI_DW         = 256,
    parameter MAX_WIDTH_MBS  = 480,
    parameter MAX_HEIGHT_MBS = 270
) (
    input wire clk,
    input wire rst_n,

    // Register port
    input  wire                     s_axil_awvalid,
    output wire                     s_axil_awready,
    input  wire [  `LV_AXIL_AW-1:0] s_axil_awaddr,
    input  wire [              2:0] s_axil_awprot,
    input  wire                     s_axil_wvalid,
    output wire                     s_axil_wready,
    input  wire [  `LV_AXIL_DW-1:0] s_axil_wdata,
    input  wire [`LV_AXIL_DW/8-1:0] s_axil_wstrb,
    output wire                     s_axil_bvalid,
    input  wire                     s_axil_bready,
    output wire [   `LV_RESP_W-1:0] s_axil_bresp,
    input  wire                     s_axil_arvalid,
    output wire                     s_axil_arready,
    input  wire [  `LV_AXIL_AW-1:0] s_axil_araddr,
    input  wire [              2:0] s_axil_arprot,
    output wire                     s_axil_rvalid,
    input  wire                     s_axil_rready,
    output wire [  `LV_AXIL_DW-1:0] s_axil_rdata,
    output wire [   `LV_RESP_W-1:0] s_axil_rresp,
    output wire                     irq,

    // Memory port
    output wire                    m_axi_awvalid,
    input  wire                    m_axi_awready,
    output wire [`LV_AXI_ID_W-1:0] m_axi_awid,
    output wire [  `LV_ADDR_W-1:0] m_axi_awaddr,
    output wire [             7:0] m_axi_awlen,
    output wire [             2:0] m_axi_awsize,
    output wire [             1:0] m_axi_awburst,
    output wire                    m_axi_awlock,
    output wire [             3:0] m_axi_awcache,
    output wire [             2:0] m_axi_awprot,
    output wire                    m_axi_wvalid,
    input  wire                    m_axi_wready,
    output wire [      AXI_DW-1:0] m_axi_wdata,
    output wire [    AXI_DW/8-1:0] m_axi_wstrb,
    output wire                    m_axi_wlast,
    input  wire                    m_axi_bvalid,
    output wire                    m_axi_bready,
    input  wire [`LV_AXI_ID_W-1:0] m_axi_bid,
    input  wire [  `LV_RESP_W-1:0] m_axi_bresp,
    output wire                    m_axi_arvalid,
    input  wire                    m_axi_arready,
    output wire [`LV_AXI_ID_W-1:0] m_axi_arid,
    output wire [  `LV_ADDR_W-1:0] m_axi_araddr,
    output wire [             7:0] m_axi_arlen,
    output wire [             2:0] m_axi_arsize,
    output wire [             1:0] m_axi_arburst,
    output wire                    m_axi_arlock,
    output wire [             3:0] m_axi_arcache,
    output wire [             2:0] m_axi_arprot,
    input  wire                    m_axi_rvalid,
    output wire                    m_axi_rready,
    input  wire [`LV_AXI_ID_W-1:0] m_axi_rid,
    input  wire [      AXI_DW-1:0] m_axi_rdata,
    input  wire [  `LV_RESP_W-1:0] m_axi_rresp,
    input  wire                    m_axi_rlast
);

    // ------------------------------------------------------------------------
    // Widths and requester slots
    // ------------------------------------------------------------------------
    localparam ADDR_W = `LV_ADDR_W;
    localparam LEN_W = `LV_MEM_LEN_W;
    localparam LID_W = `LV_MEM_LID_W;
    localparam MDW = `LV_MEM_DW;
    localparam MSW = `LV_MEM_SW;
    localparam RESP_W = `LV_RESP_W;
    localparam POS_W = `LV_POS_W;
    localparam TAG_W = `LV_TAG_W;
    localparam ED_W = `LV_ED_W;
    localparam TROW_W = `LV_TROW_W;
    localparam IW = `LV_RING_INDEX_W;
    localparam RD_N = 12;
    localparam WR_N = 9;
    localparam OST_W = 7;

    localparam RID_SCHED = `LV_RID_SCHED;
    localparam RID_BSR0 = `LV_RID_BSR0;
    localparam RID_REC_RD0 = `LV_RID_REC_RD0;
    localparam RID_COL0 = `LV_RID_COL0;
    localparam RID_REF0 = `LV_RID_REF0;
    localparam RID_L2 = `LV_RID_L2;
    localparam WID_SCHED = `LV_WID_SCHED;
    localparam WID_REC_WR0 = `LV_WID_REC_WR0;
    localparam WID_WB0 = `LV_WID_WB0;
    localparam WID_RC0 = `LV_WID_RC0;

    // Outstanding bursts per read requester
    localparam [OST_W-1:0] OST_SCHED = 7'd4;
    localparam [OST_W-1:0] OST_PORT = 7'd8;
    localparam [OST_W-1:0] OST_REF = `LV_REF_MISSES;
    localparam [OST_W-1:0] OST_L2 = 7'd48;

    genvar g;

    // ------------------------------------------------------------------------
    // Fabric slots
    // ------------------------------------------------------------------------
    wire [          RD_N-1:0] rd_arvalid;
    wire [          RD_N-1:0] rd_arready;
    wire [   RD_N*ADDR_W-1:0] rd_araddr;
    wire [    RD_N*LEN_W-1:0] rd_arlen;
    wire [    RD_N*LID_W-1:0] rd_arid;
    wire [    RD_N*OST_W-1:0] rd_limit;
    wire [          RD_N-1:0] rd_rvalid;
    wire [          RD_N-1:0] rd_rready;
    wire                      rd_rlast;
    wire [           MDW-1:0] rd_rdata;
    wire [        RESP_W-1:0] rd_rresp;
    wire [         LID_W-1:0] rd_rid;
    wire [          RD_N-1:0] rd_beat;

    wire [          WR_N-1:0] wr_awvalid;
    wire [          WR_N-1:0] wr_awready;
    wire [   WR_N*ADDR_W-1:0] wr_awaddr;
    wire [    WR_N*LEN_W-1:0] wr_awlen;
    wire [    WR_N*LID_W-1:0] wr_awid;
    wire [          WR_N-1:0] wr_wvalid;
    wire [          WR_N-1:0] wr_wready;
    wire [          WR_N-1:0] wr_wlast;
    wire [      WR_N*MDW-1:0] wr_wdata;
    wire [      WR_N*MSW-1:0] wr_wstrb;
    wire [          WR_N-1:0] wr_bvalid;
    wire [          WR_N-1:0] wr_bready;
    wire [        RESP_W-1:0] wr_bresp;
    wire [         LID_W-1:0] wr_bid;

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------
    wire                      ctrl_enable;
    wire                      ctrl_l2_en;
    wire                      ctrl_rc_en;
    wire                      ctrl_rws_en;
    wire [              31:0] rws_thresh;
    wire [              31:0] wd_limit;
    wire [ NUM_ED*ADDR_W-1:0] ring_base;
    wire [      NUM_ED*5-1:0] ring_size_log2;
    wire [       NUM_CTX-1:0] ctx_enable;
    wire [       NUM_CTX-1:0] ctx_flush;
    wire [       NUM_CTX-1:0] ctx_sync;
    wire [       NUM_CTX-1:0] ctx_rws_en;
    wire [NUM_CTX*ADDR_W-1:0] ctx_desc_base;
    wire [    NUM_CTX*IW-1:0] ctx_desc_size;
    wire [    NUM_CTX*IW-1:0] ctx_desc_prod;
    wire [    NUM_CTX*IW-1:0] ctx_desc_cons;
    wire [NUM_CTX*ADDR_W-1:0] ctx_stat_base;
    wire [    NUM_CTX*IW-1:0] ctx_stat_size;
    wire [    NUM_CTX*IW-1:0] ctx_stat_wr;
    wire [    NUM_CTX*IW-1:0] ctx_stat_rd;
    wire                      cons_adv_valid;
    wire [     `LV_CTX_W-1:0] cons_adv_ctx;
    wire                      stat_adv_valid;
    wire [     `LV_CTX_W-1:0] stat_adv_ctx;
    wire [       NUM_CTX-1:0] flush_done;
    wire [       NUM_CTX-1:0] ctx_active;
    wire                      err_desc_axi;
    wire                      err_status_axi;
    wire                      sched_idle;
    wire                      perf_pic;
    reg  [               2:0] perf_mbs;
    reg  [               3:0] perf_bins;
    reg  [               1:0] perf_stall_rec;
    reg  [               1:0] perf_stall_fence;
    reg  [               1:0] perf_stall_write;
    reg  [               1:0] perf_stall_read;
    reg  [               1:0] perf_re_busy;
    wire [               2:0] perf_ref_beats;
    reg  [               1:0] perf_stall_rws;
    wire [               3:0] perf_l2_hits;
    wire [               3:0] perf_l2_misses;
    wire                      perf_l2_fills;

    lv_regs #(
        .NUM_ED        (NUM_ED),
        .NUM_RE        (NUM_RE),
        .NUM_CTX       (NUM_CTX),
        .HAS_L2        (HAS_L2),
        .AXI_DW        (AXI_DW),
        .MAX_WIDTH_MBS (MAX_WIDTH_MBS),
        .MAX_HEIGHT_MBS(MAX_HEIGHT_MBS)
    ) u_regs (
        .clk             (clk),
        .rst_n           (rst_n),
        .s_axil_awvalid  (s_axil_awvalid),
        .s_axil_awready  (s_axil_awready),
        .s_axil_awaddr   (s_axil_awaddr),
        .s_axil_awprot   (s_axil_awprot),
        .s_axil_wvalid   (s_axil_wvalid),
        .s_axil_wready   (s_axil_wready),
        .s_axil_wdata    (s_axil_wdata),
        .s_axil_wstrb    (s_axil_wstrb),
        .s_axil_bvalid   (s_axil_bvalid),
        .s_axil_bready   (s_axil_bready),
        .s_axil_bresp    (s_axil_bresp),
        .s_axil_arvalid  (s_axil_arvalid),
        .s_axil_arready  (s_axil_arready),
        .s_axil_araddr   (s_axil_araddr),
        .s_axil_arprot   (s_axil_arprot),
        .s_axil_rvalid   (s_axil_rvalid),
        .s_axil_rready   (s_axil_rready),
        .s_axil_rdata    (s_axil_rdata),
        .s_axil_rresp    (s_axil_rresp),
        .irq             (irq),
        .ctrl_enable     (ctrl_enable),
        .ctrl_l2_en      (ctrl_l2_en),
        .ctrl_rc_en      (ctrl_rc_en),
        .ctrl_rws_en     (ctrl_rws_en),
        .rws_thresh      (rws_thresh),
        .wd_limit        (wd_limit),
        .ring_base       (ring_base),
        .ring_size_log2  (ring_size_log2),
        .ctx_enable      (ctx_enable),
        .ctx_flush       (ctx_flush),
        .ctx_sync        (ctx_sync),
        .ctx_rws_en      (ctx_rws_en),
        .ctx_desc_base   (ctx_desc_base),
        .ctx_desc_size   (ctx_desc_size),
        .ctx_desc_prod   (ctx_desc_prod),
        .ctx_desc_cons   (ctx_desc_cons),
        .ctx_stat_base   (ctx_stat_base),
        .ctx_stat_size   (ctx_stat_size),
        .ctx_stat_wr     (ctx_stat_wr),
        .ctx_stat_rd     (ctx_stat_rd),
        .cons_adv_valid  (cons_adv_valid),
        .cons_adv_ctx    (cons_adv_ctx),
        .stat_adv_valid  (stat_adv_valid),
        .stat_adv_ctx    (stat_adv_ctx),
        .flush_done      (flush_done),
        .ctx_active      (ctx_active),
        .err_desc_axi    (err_desc_axi),
        .err_status_axi  (err_status_axi),
        .sched_idle      (sched_idle),
        .perf_mbs        (perf_mbs),
        .perf_pic        (perf_pic),
        .perf_bins       (perf_bins),
        .perf_ref_beats  (perf_ref_beats),
        .perf_stall_rec  (perf_stall_rec),
        .perf_stall_fence(perf_stall_fence),
        .perf_stall_rws  (perf_stall_rws),
        .perf_stall_write(perf_stall_write),
        .perf_stall_read (perf_stall_read),
        .perf_re_busy    (perf_re_busy),
        .perf_l2_hits    (perf_l2_hits),
        .perf_l2_misses  (perf_l2_misses),
        .perf_l2_fills   (perf_l2_fills)
    );

    // ------------------------------------------------------------------------
    // Scheduler
    // ------------------------------------------------------------------------
    wire [             NUM_ED-1:0] ed_start_valid;
    wire [             NUM_ED-1:0] ed_start_ready;
    wire [              TAG_W-1:0] ed_start_tag;
    wire [           `LV_WD_W-1:0] ed_start_wd_limit;
    wire [             NUM_ED-1:0] ed_desc_wr_en;
    wire [ `LV_ED_DESC_BEAT_W-1:0] ed_desc_wr_beat;
    wire [         `LV_MEM_DW-1:0] ed_desc_wr_data;
    wire [             NUM_ED-1:0] ed_started_valid;
    wire [       NUM_ED*TAG_W-1:0] ed_started_tag;
    wire [       NUM_ED*POS_W-1:0] ed_started_pos;
    wire [             NUM_ED-1:0] ed_done_valid;
    wire [             NUM_ED-1:0] ed_done_ready;
    wire [       NUM_ED*TAG_W-1:0] ed_done_tag;
    wire [ NUM_ED*`LV_FLAGS_W-1:0] ed_done_flags;
    wire [NUM_ED*`LV_MBADDR_W-1:0] ed_done_mbs;
    wire [   NUM_ED*`LV_CYC_W-1:0] ed_done_cycles;
    wire [             NUM_ED-1:0] ed_done_timeout;
    wire [             NUM_ED-1:0] ring_room;
    wire [       NUM_ED*POS_W-1:0] ring_release_pos;
    wire [       NUM_ED*POS_W-1:0] ring_ack_pos;
    wire [           NUM_ED*2-1:0] bins_count;

    // An idle or finished ED writes no more records until its next start
    wire [             NUM_ED-1:0] ed_finished = ed_start_ready | ed_done_valid;

    wire [             NUM_RE-1:0] re_ref_wr_valid;
    wire [          `LV_DPB_W-1:0] re_ref_wr_index;
    wire [             ADDR_W-1:0] re_ref_wr_base;
    wire                           re_ref_wr_present;
    wire                           re_ref_wr_compressed;
    wire                           re_ref_wr_fenced;
    wire                           re_ref_wr_error;
    wire [             NUM_RE-1:0] re_start_valid;
    wire [             NUM_RE-1:0] re_start_ready;
    wire [              TAG_W-1:0] re_start_tag;
    wire [               ED_W-1:0] re_start_ring;
    wire [              POS_W-1:0] re_start_pos;
    wire [             ADDR_W-1:0] re_start_out_base;
    wire [          `LV_MBX_W-1:0] re_start_width_mbs;
    wire [          `LV_MBY_W-1:0] re_start_height_mbs;
    wire [           `LV_WD_W-1:0] re_start_wd_limit;
    wire                           re_start_fence_active;
    wire [         `LV_SLOT_W-1:0] re_start_conceal_ref;
    wire                           re_start_compressed;
    wire [             NUM_RE-1:0] re_fence_clear;
    wire [             NUM_RE-1:0] re_done_valid;
    wire [             NUM_RE-1:0] re_done_ready;
    wire [       NUM_RE*TAG_W-1:0] re_done_tag;
    wire [NUM_RE*`LV_RESULT_W-1:0] re_done_result;
    wire [ NUM_RE*`LV_FLAGS_W-1:0] re_done_flags;
    wire [NUM_RE*`LV_MBADDR_W-1:0] re_done_decoded;
    wire [NUM_RE*`LV_MBADDR_W-1:0] re_done_concealed;
    wire [   NUM_RE*`LV_CYC_W-1:0] re_done_cycles;
    wire [NUM_RE*`LV_ERRMAP_W-1:0] re_done_errmap;
    wire [             NUM_RE-1:0] re_busy;
    wire [       NUM_RE*POS_W-1:0] re_consumed_pos;
    wire [             NUM_RE-1:0] re_eop_seen;
    wire [      NUM_RE*TROW_W-1:0] re_progress;
    wire [NUM_RE*`LV_MBADDR_W-1:0] re_cur_mb_addr;
    wire [             NUM_RE-1:0] re_stall_rec;
    wire [             NUM_RE-1:0] re_stall_fence;
    wire [             NUM_RE-1:0] re_stall_write;
    wire [             NUM_RE-1:0] re_stall_read;
    wire [             NUM_RE-1:0] re_mb_done;
    wire [        NUM_RE*ED_W-1:0] re_ring;

    wire                           l2_inval_valid;
    wire                           l2_inval_ready;
    wire [             ADDR_W-1:0] l2_inval_base;
    wire [                   15:0] l2_inval_pages;
    wire                           rws_active;

    lv_sched #(
        .NUM_ED        (NUM_ED),
        .NUM_RE        (NUM_RE),
        .NUM_CTX       (NUM_CTX),
        .HAS_L2        (HAS_L2),
        .MAX_WIDTH_MBS (MAX_WIDTH_MBS),
        .MAX_HEIGHT_MBS(MAX_HEIGHT_MBS)
    ) u_sched (
        .clk                  (clk),
        .rst_n                (rst_n),
        .ctrl_enable          (ctrl_enable),
        .ctrl_rc_en           (ctrl_rc_en),
        .ctrl_l2_en           (ctrl_l2_en),
        .ctrl_rws_en          (ctrl_rws_en),
        .wd_limit             (wd_limit),
        .ctx_enable           (ctx_enable),
        .ctx_flush            (ctx_flush),
        .ctx_sync             (ctx_sync),
        .ctx_rws_en           (ctx_rws_en),
        .ctx_desc_base        (ctx_desc_base),
        .ctx_desc_size        (ctx_desc_size),
        .ctx_desc_prod        (ctx_desc_prod),
        .ctx_desc_cons        (ctx_desc_cons),
        .ctx_stat_base        (ctx_stat_base),
        .ctx_stat_size        (ctx_stat_size),
        .ctx_stat_wr          (ctx_stat_wr),
        .ctx_stat_rd          (ctx_stat_rd),
        .cons_adv_valid       (cons_adv_valid),
        .cons_adv_ctx         (cons_adv_ctx),
        .stat_adv_valid       (stat_adv_valid),
        .stat_adv_ctx         (stat_adv_ctx),
        .flush_done           (flush_done),
        .ctx_active           (ctx_active),
        .err_desc_axi         (err_desc_axi),
        .err_status_axi       (err_status_axi),
        .sched_idle           (sched_idle),
        .perf_pic             (perf_pic),
        .m_desc_arvalid       (rd_arvalid[RID_SCHED]),
        .m_desc_arready       (rd_arready[RID_SCHED]),
        .m_desc_araddr        (rd_araddr[RID_SCHED*ADDR_W+:ADDR_W]),
        .m_desc_arlen         (rd_arlen[RID_SCHED*LEN_W+:LEN_W]),
        .m_desc_arid          (rd_arid[RID_SCHED*LID_W+:LID_W]),
        .m_desc_rvalid        (rd_rvalid[RID_SCHED]),
        .m_desc_rready        (rd_rready[RID_SCHED]),
        .m_desc_rlast         (rd_rlast),
        .m_desc_rdata         (rd_rdata),
        .m_desc_rresp         (rd_rresp),
        .m_desc_rid           (rd_rid),
        .m_stat_awvalid       (wr_awvalid[WID_SCHED]),
        .m_stat_awready       (wr_awready[WID_SCHED]),
        .m_stat_awaddr        (wr_awaddr[WID_SCHED*ADDR_W+:ADDR_W]),
        .m_stat_awlen         (wr_awlen[WID_SCHED*LEN_W+:LEN_W]),
        .m_stat_awid          (wr_awid[WID_SCHED*LID_W+:LID_W]),
        .m_stat_wvalid        (wr_wvalid[WID_SCHED]),
        .m_stat_wready        (wr_wready[WID_SCHED]),
        .m_stat_wlast         (wr_wlast[WID_SCHED]),
        .m_stat_wdata         (wr_wdata[WID_SCHED*MDW+:MDW]),
        .m_stat_wstrb         (wr_wstrb[WID_SCHED*MSW+:MSW]),
        .m_stat_bvalid        (wr_bvalid[WID_SCHED]),
        .m_stat_bready        (wr_bready[WID_SCHED]),
        .m_stat_bresp         (wr_bresp),
        .m_stat_bid           (wr_bid),
        .ed_start_valid       (ed_start_valid),
        .ed_start_ready       (ed_start_ready),
        .ed_start_tag         (ed_start_tag),
        .ed_start_wd_limit    (ed_start_wd_limit),
        .ed_desc_wr_en        (ed_desc_wr_en),
        .ed_desc_wr_beat      (ed_desc_wr_beat),
        .ed_desc_wr_data      (ed_desc_wr_data),
        .ed_started_valid     (ed_started_valid),
        .ed_started_tag       (ed_started_tag),
        .ed_started_pos       (ed_started_pos),
        .ed_done_valid        (ed_done_valid),
        .ed_done_ready        (ed_done_ready),
        .ed_done_tag          (ed_done_tag),
        .ed_done_flags        (ed_done_flags),
        .ed_done_mbs          (ed_done_mbs),
        .ed_done_cycles       (ed_done_cycles),
        .ed_done_timeout      (ed_done_timeout),
        .ring_room            (ring_room),
        .re_ref_wr_valid      (re_ref_wr_valid),
        .re_ref_wr_index      (re_ref_wr_index),
        .re_ref_wr_base       (re_ref_wr_base),
        .re_ref_wr_present    (re_ref_wr_present),
        .re_ref_wr_compressed (re_ref_wr_compressed),
        .re_ref_wr_fenced     (re_ref_wr_fenced),
        .re_ref_wr_error      (re_ref_wr_error),
        .re_start_valid       (re_start_valid),
        .re_start_ready       (re_start_ready),
        .re_start_tag         (re_start_tag),
        .re_start_ring        (re_start_ring),
        .re_start_pos         (re_start_pos),
        .re_start_out_base    (re_start_out_base),
        .re_start_width_mbs   (re_start_width_mbs),
        .re_start_height_mbs  (re_start_height_mbs),
        .re_start_wd_limit    (re_start_wd_limit),
        .re_start_fence_active(re_start_fence_active),
        .re_start_conceal_ref (re_start_conceal_ref),
        .re_start_compressed  (re_start_compressed),
        .re_fence_clear       (re_fence_clear),
        .re_done_valid        (re_done_valid),
        .re_done_ready        (re_done_ready),
        .re_done_tag          (re_done_tag),
        .re_done_result       (re_done_result),
        .re_done_flags        (re_done_flags),
        .re_done_decoded      (re_done_decoded),
        .re_done_concealed    (re_done_concealed),
        .re_done_cycles       (re_done_cycles),
        .re_done_errmap       (re_done_errmap),
        .re_busy              (re_busy),
        .l2_inval_valid       (l2_inval_valid),
        .l2_inval_ready       (l2_inval_ready),
        .l2_inval_base        (l2_inval_base),
        .l2_inval_pages       (l2_inval_pages),
        .rws_active           (rws_active)
    );

    // ------------------------------------------------------------------------
    // Record ring release
    // ------------------------------------------------------------------------
    lv_ring_release #(
        .NUM_ED(NUM_ED),
        .NUM_RE(NUM_RE)
    ) u_ring_release (
        .clk             (clk),
        .rst_n           (rst_n),
        .ed_start        (ed_start_valid & ed_start_ready),
        .ed_done         (ed_done_valid & ed_done_ready),
        .ed_ack_pos      (ring_ack_pos),
        .re_start        (re_start_valid & re_start_ready),
        .re_start_ring   (re_start_ring),
        .re_done         (re_done_valid & re_done_ready),
        .re_eop_seen     (re_eop_seen),
        .re_consumed_pos (re_consumed_pos),
        .ring_release_pos(ring_release_pos),
        .ring_room       (ring_room),
        .re_ring         (re_ring)
    );

    // ------------------------------------------------------------------------
    // Entropy decoders
    // ------------------------------------------------------------------------
    generate
        for (g = 0; g < NUM_ED; g = g + 1) begin : g_ed
            localparam RS = RID_BSR0 + g;
            localparam WS = WID_REC_WR0 + g;

            lv_ed #(
                .MAX_WIDTH_MBS (MAX_WIDTH_MBS),
                .MAX_HEIGHT_MBS(MAX_HEIGHT_MBS)
            ) u_ed (
                .clk              (clk),
                .rst_n            (rst_n),
                .s_start_valid    (ed_start_valid[g]),
                .s_start_ready    (ed_start_ready[g]),
                .s_start_tag      (ed_start_tag),
                .s_start_wd_limit (ed_start_wd_limit),
                .desc_wr_en       (ed_desc_wr_en[g]),
                .desc_wr_beat     (ed_desc_wr_beat),
                .desc_wr_data     (ed_desc_wr_data),
                .started_valid    (ed_started_valid[g]),
                .started_tag      (ed_started_tag[g*TAG_W+:TAG_W]),
                .started_pos      (ed_started_pos[g*POS_W+:POS_W]),
                .m_done_valid     (ed_done_valid[g]),
                .m_done_ready     (ed_done_ready[g]),
                .m_done_tag       (ed_done_tag[g*TAG_W+:TAG_W]),
                .m_done_flags     (ed_done_flags[g*`LV_FLAGS_W+:`LV_FLAGS_W]),
                .m_done_mbs       (ed_done_mbs[g*`LV_MBADDR_W+:`LV_MBADDR_W]),
                .m_done_cycles    (ed_done_cycles[g*`LV_CYC_W+:`LV_CYC_W]),
                .m_done_timeout   (ed_done_timeout[g]),
                .ring_base        (ring_base[g*ADDR_W+:ADDR_W]),
                .ring_size_log2   (ring_size_log2[g*5+:5]),
                .ring_release_pos (ring_release_pos[g*POS_W+:POS_W]),
                .ring_ack_pos     (ring_ack_pos[g*POS_W+:POS_W]),
                .bins_count       (bins_count[g*2+:2]),
                .m_bs_arvalid     (rd_arvalid[RS]),
                .m_bs_arready     (rd_arready[RS]),
                .m_bs_araddr      (rd_araddr[RS*ADDR_W+:ADDR_W]),
                .m_bs_arlen       (rd_arlen[RS*LEN_W+:LEN_W]),
                .m_bs_arid        (rd_arid[RS*LID_W+:LID_W]),
                .m_bs_rvalid      (rd_rvalid[RS]),
                .m_bs_rready      (rd_rready[RS]),
                .m_bs_rlast       (rd_rlast),
                .m_bs_rdata       (rd_rdata),
                .m_bs_rresp       (rd_rresp),
                .m_bs_rid         (rd_rid),
                .m_rec_awvalid    (wr_awvalid[WS]),
                .m_rec_awready    (wr_awready[WS]),
                .m_rec_awaddr     (wr_awaddr[WS*ADDR_W+:ADDR_W]),
                .m_rec_awlen      (wr_awlen[WS*LEN_W+:LEN_W]),
                .m_rec_awid       (wr_awid[WS*LID_W+:LID_W]),
                .m_rec_wvalid     (wr_wvalid[WS]),
                .m_rec_wready     (wr_wready[WS]),
                .m_rec_wlast      (wr_wlast[WS]),
                .m_rec_wdata      (wr_wdata[WS*MDW+:MDW]),
                .m_rec_wstrb      (wr_wstrb[WS*MSW+:MSW]),
                .m_rec_bvalid     (wr_bvalid[WS]),
                .m_rec_bready     (wr_bready[WS]),
                .m_rec_bresp      (wr_bresp),
                .m_rec_bid        (wr_bid)
            );

            assign rd_limit[RS*OST_W+:OST_W] = OST_PORT;
        end

        for (g = NUM_ED; g < `LV_MAX_ED; g = g + 1) begin : g_ed_absent
            localparam RS = RID_BSR0 + g;
            localparam WS = WID_REC_WR0 + g;

            assign rd_arvalid[RS]               = 1'b0;
            assign rd_araddr[RS*ADDR_W+:ADDR_W] = {ADDR_W{1'b0}};
            assign rd_arlen[RS*LEN_W+:LEN_W]    = {LEN_W{1'b0}};
            assign rd_arid[RS*LID_W+:LID_W]     = {LID_W{1'b0}};
            assign rd_rready[RS]                = 1'b1;
            assign rd_limit[RS*OST_W+:OST_W]    = {OST_W{1'b0}};
            assign wr_awvalid[WS]               = 1'b0;
            assign wr_awaddr[WS*ADDR_W+:ADDR_W] = {ADDR_W{1'b0}};
            assign wr_awlen[WS*LEN_W+:LEN_W]    = {LEN_W{1'b0}};
            assign wr_awid[WS*LID_W+:LID_W]     = {LID_W{1'b0}};
            assign wr_wvalid[WS]                = 1'b0;
            assign wr_wlast[WS]                 = 1'b0;
            assign wr_wdata[WS*MDW+:MDW]        = {MDW{1'b0}};
            assign wr_wstrb[WS*MSW+:MSW]        = {MSW{1'b0}};
            assign wr_bready[WS]                = 1'b1;
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Reconstruction engines
    // ------------------------------------------------------------------------
    wire [       NUM_RE-1:0] re_start_take = re_start_valid & re_start_ready;

    // Reference read ports of the engines
    wire [       NUM_RE-1:0] ref_arvalid;
    wire [       NUM_RE-1:0] ref_arready;
    wire [NUM_RE*ADDR_W-1:0] ref_araddr;
    wire [ NUM_RE*LEN_W-1:0] ref_arlen;
    wire [NUM_RE*`LV_REF_ID_W-1:0] ref_arid;
    wire [NUM_RE*`LV_RT_W-1:0] ref_artile;
    wire [       NUM_RE-1:0] re_decomp_error;
    wire [       NUM_RE-1:0] re_ref_abort;
    wire [       NUM_RE-1:0] ref_rvalid;
    wire [       NUM_RE-1:0] ref_rready;
    wire [       NUM_RE-1:0] ref_rlast;
    wire [   NUM_RE*MDW-1:0] ref_rdata;
    wire [NUM_RE*RESP_W-1:0] ref_rresp;
    wire [NUM_RE*`LV_REF_ID_W-1:0] ref_rid;
    wire [       NUM_RE-1:0] re_rws_other_stall;
    wire [       NUM_RE-1:0] re_rws_block;

    generate
        for (g = 0; g < NUM_RE; g = g + 1) begin : g_re
            localparam RR = RID_REC_RD0 + g;
            localparam RC = RID_COL0 + g;
            localparam WB = WID_WB0 + g;
            localparam WR = WID_RC0 + g;

            // The engine's ring follows its picture from the start cycle on
            wire [  ED_W-1:0] ring_sel = re_start_take[g] ? re_start_ring : re_ring[g*ED_W+:ED_W];
            wire [TROW_W-1:0] partner_progress;

            // Selected ring, by comparison so that no index passes NUM_ED
            reg  [ADDR_W-1:0] sel_ring_base;
            reg  [       4:0] sel_ring_size_log2;
            reg  [ POS_W-1:0] sel_ring_ack_pos;
            reg               sel_ring_final;
            integer           ring;

            always @(*) begin
                sel_ring_base      = {ADDR_W{1'b0}};
                sel_ring_size_log2 = 5'd0;
                sel_ring_ack_pos   = {POS_W{1'b0}};
                sel_ring_final     = 1'b0;
                for (ring = 0; ring < NUM_ED; ring = ring + 1) begin
                    if (ring_sel == ring[ED_W-1:0]) begin
                        sel_ring_base      = ring_base[ring*ADDR_W+:ADDR_W];
                        sel_ring_size_log2 = ring_size_log2[ring*5+:5];
                        sel_ring_ack_pos   = ring_ack_pos[ring*POS_W+:POS_W];
                        sel_ring_final     = ed_finished[ring];
                    end
                end
            end

            if (NUM_RE > 1) begin : g_partner
                assign partner_progress = re_progress[(1-g)*TROW_W+:TROW_W];
            end else begin : g_alone
                assign partner_progress = {TROW_W{1'b0}};
            end

            lv_engine #(
                .MAX_WIDTH_MBS (MAX_WIDTH_MBS),
                .MAX_HEIGHT_MBS(MAX_HEIGHT_MBS),
                .HAS_RC        (HAS_L2)
            ) u_engine (
                .clk                 (clk),
                .rst_n               (rst_n),
                .ref_wr_valid        (re_ref_wr_valid[g]),
                .ref_wr_index        (re_ref_wr_index),
                .ref_wr_base         (re_ref_wr_base),
                .ref_wr_present      (re_ref_wr_present),
                .ref_wr_compressed   (re_ref_wr_compressed),
                .ref_wr_fenced       (re_ref_wr_fenced),
                .ref_wr_error        (re_ref_wr_error),
                .s_start_valid       (re_start_valid[g]),
                .s_start_ready       (re_start_ready[g]),
                .s_start_tag         (re_start_tag),
                .s_start_ring        (re_start_ring),
                .s_start_pos         (re_start_pos),
                .s_start_out_base    (re_start_out_base),
                .s_start_width_mbs   (re_start_width_mbs),
                .s_start_height_mbs  (re_start_height_mbs),
                .s_start_wd_limit    (re_start_wd_limit),
                .s_start_fence_active(re_start_fence_active),
                .s_start_conceal_ref (re_start_conceal_ref),
                .s_start_compressed  (re_start_compressed),
                .ring_base           (sel_ring_base),
                .ring_size_log2      (sel_ring_size_log2),
                .ring_ack_pos        (sel_ring_ack_pos),
                .ring_final          (sel_ring_final),
                .ring_consumed_pos   (re_consumed_pos[g*POS_W+:POS_W]),
                .ring_eop_seen       (re_eop_seen[g]),
                .partner_progress    (partner_progress),
                .fence_clear         (re_fence_clear[g]),
                .progress            (re_progress[g*TROW_W+:TROW_W]),
                .cur_mb_addr         (re_cur_mb_addr[g*`LV_MBADDR_W+:`LV_MBADDR_W]),
                .rws_other_stall     (re_rws_other_stall[g]),
                .rws_block           (re_rws_block[g]),
                .m_done_valid        (re_done_valid[g]),
                .m_done_ready        (re_done_ready[g]),
                .m_done_tag          (re_done_tag[g*TAG_W+:TAG_W]),
                .m_done_result       (re_done_result[g*`LV_RESULT_W+:`LV_RESULT_W]),
                .m_done_flags        (re_done_flags[g*`LV_FLAGS_W+:`LV_FLAGS_W]),
                .m_done_decoded      (re_done_decoded[g*`LV_MBADDR_W+:`LV_MBADDR_W]),
                .m_done_concealed    (re_done_concealed[g*`LV_MBADDR_W+:`LV_MBADDR_W]),
                .m_done_cycles       (re_done_cycles[g*`LV_CYC_W+:`LV_CYC_W]),
                .m_done_errmap       (re_done_errmap[g*`LV_ERRMAP_W+:`LV_ERRMAP_W]),
                .stall_rec           (re_stall_rec[g]),
                .stall_fence         (re_stall_fence[g]),
                .stall_write         (re_stall_write[g]),
                .stall_read          (re_stall_read[g]),
                .mb_done             (re_mb_done[g]),
                .m_rec_arvalid       (rd_arvalid[RR]),
                .m_rec_arready       (rd_arready[RR]),
                .m_rec_araddr        (rd_araddr[RR*ADDR_W+:ADDR_W]),
                .m_rec_arlen         (rd_arlen[RR*LEN_W+:LEN_W]),
                .m_rec_arid          (rd_arid[RR*LID_W+:LID_W]),
                .m_rec_rvalid        (rd_rvalid[RR]),
                .m_rec_rready        (rd_rready[RR]),
                .m_rec_rlast         (rd_rlast),
                .m_rec_rdata         (rd_rdata),
                .m_rec_rresp         (rd_rresp),
                .m_rec_rid           (rd_rid),
                .m_col_arvalid       (rd_arvalid[RC]),
                .m_col_arready       (rd_arready[RC]),
                .m_col_araddr        (rd_araddr[RC*ADDR_W+:ADDR_W]),
                .m_col_arlen         (rd_arlen[RC*LEN_W+:LEN_W]),
                .m_col_arid          (rd_arid[RC*LID_W+:LID_W]),
                .m_col_rvalid        (rd_rvalid[RC]),
                .m_col_rready        (rd_rready[RC]),
                .m_col_rlast         (rd_rlast),
                .m_col_rdata         (rd_rdata),
                .m_col_rresp         (rd_rresp),
                .m_col_rid           (rd_rid),
                .m_ref_arvalid       (ref_arvalid[g]),
                .m_ref_arready       (ref_arready[g]),
                .m_ref_araddr        (ref_araddr[g*ADDR_W+:ADDR_W]),
                .m_ref_arlen         (ref_arlen[g*LEN_W+:LEN_W]),
                .m_ref_arid          (ref_arid[g*`LV_REF_ID_W+:`LV_REF_ID_W]),
                .m_ref_artile        (ref_artile[g*`LV_RT_W+:`LV_RT_W]),
                .m_ref_rvalid        (ref_rvalid[g]),
                .m_ref_rready        (ref_rready[g]),
                .m_ref_rlast         (ref_rlast[g]),
                .m_ref_rdata         (ref_rdata[g*MDW+:MDW]),
                .m_ref_rresp         (ref_rresp[g*RESP_W+:RESP_W]),
                .m_ref_rid           (ref_rid[g*`LV_REF_ID_W+:`LV_REF_ID_W]),
                .m_wb_awvalid        (wr_awvalid[WB]),
                .m_wb_awready        (wr_awready[WB]),
                .m_wb_awaddr         (wr_awaddr[WB*ADDR_W+:ADDR_W]),
                .m_wb_awlen          (wr_awlen[WB*LEN_W+:LEN_W]),
                .m_wb_awid           (wr_awid[WB*LID_W+:LID_W]),
                .m_wb_wvalid         (wr_wvalid[WB]),
                .m_wb_wready         (wr_wready[WB]),
                .m_wb_wlast          (wr_wlast[WB]),
                .m_wb_wdata          (wr_wdata[WB*MDW+:MDW]),
                .m_wb_wstrb          (wr_wstrb[WB*MSW+:MSW]),
                .m_wb_bvalid         (wr_bvalid[WB]),
                .m_wb_bready         (wr_bready[WB]),
                .m_wb_bresp          (wr_bresp),
                .m_wb_bid            (wr_bid),
                .decomp_error        (re_decomp_error[g]),
                .ref_abort           (re_ref_abort[g]),
                .m_rc_awvalid        (wr_awvalid[WR]),
                .m_rc_awready        (wr_awready[WR]),
                .m_rc_awaddr         (wr_awaddr[WR*ADDR_W+:ADDR_W]),
                .m_rc_awlen          (wr_awlen[WR*LEN_W+:LEN_W]),
                .m_rc_awid           (wr_awid[WR*LID_W+:LID_W]),
                .m_rc_wvalid         (wr_wvalid[WR]),
                .m_rc_wready         (wr_wready[WR]),
                .m_rc_wlast          (wr_wlast[WR]),
                .m_rc_wdata          (wr_wdata[WR*MDW+:MDW]),
                .m_rc_wstrb          (wr_wstrb[WR*MSW+:MSW]),
                .m_rc_bvalid         (wr_bvalid[WR]),
                .m_rc_bready         (wr_bready[WR]),
                .m_rc_bresp          (wr_bresp),
                .m_rc_bid            (wr_bid)
            );

            assign rd_limit[RR*OST_W+:OST_W] = OST_PORT;
            assign rd_limit[RC*OST_W+:OST_W] = OST_PORT;
        end

        for (g = NUM_RE; g < `LV_MAX_RE; g = g + 1) begin : g_re_absent
            localparam RR = RID_REC_RD0 + g;
            localparam RC = RID_COL0 + g;
            localparam WB = WID_WB0 + g;
            localparam WR = WID_RC0 + g;

            assign rd_arvalid[RR]               = 1'b0;
            assign rd_araddr[RR*ADDR_W+:ADDR_W] = {ADDR_W{1'b0}};
            assign rd_arlen[RR*LEN_W+:LEN_W]    = {LEN_W{1'b0}};
            assign rd_arid[RR*LID_W+:LID_W]     = {LID_W{1'b0}};
            assign rd_rready[RR]                = 1'b1;
            assign rd_limit[RR*OST_W+:OST_W]    = {OST_W{1'b0}};
            assign rd_arvalid[RC]               = 1'b0;
            assign rd_araddr[RC*ADDR_W+:ADDR_W] = {ADDR_W{1'b0}};
            assign rd_arlen[RC*LEN_W+:LEN_W]    = {LEN_W{1'b0}};
            assign rd_arid[RC*LID_W+:LID_W]     = {LID_W{1'b0}};
            assign rd_rready[RC]                = 1'b1;
            assign rd_limit[RC*OST_W+:OST_W]    = {OST_W{1'b0}};
            assign wr_awvalid[WB]               = 1'b0;
            assign wr_awaddr[WB*ADDR_W+:ADDR_W] = {ADDR_W{1'b0}};
            assign wr_awlen[WB*LEN_W+:LEN_W]    = {LEN_W{1'b0}};
            assign wr_awid[WB*LID_W+:LID_W]     = {LID_W{1'b0}};
            assign wr_wvalid[WB]                = 1'b0;
            assign wr_wlast[WB]                 = 1'b0;
            assign wr_wdata[WB*MDW+:MDW]        = {MDW{1'b0}};
            assign wr_wstrb[WB*MSW+:MSW]        = {MSW{1'b0}};
            assign wr_bready[WB]                = 1'b1;
            assign wr_awvalid[WR]               = 1'b0;
            assign wr_awaddr[WR*ADDR_W+:ADDR_W] = {ADDR_W{1'b0}};
            assign wr_awlen[WR*LEN_W+:LEN_W]    = {LEN_W{1'b0}};
            assign wr_awid[WR*LID_W+:LID_W]     = {LID_W{1'b0}};
            assign wr_wvalid[WR]                = 1'b0;
            assign wr_wlast[WR]                 = 1'b0;
            assign wr_wdata[WR*MDW+:MDW]        = {MDW{1'b0}};
            assign wr_wstrb[WR*MSW+:MSW]        = {MSW{1'b0}};
            assign wr_bready[WR]                = 1'b1;
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Reference reads: L2 or direct
    // ------------------------------------------------------------------------

    generate
        if (HAS_L2 == 0) begin : g_ref_direct
            for (g = 0; g < `LV_MAX_RE; g = g + 1) begin : g_ref
                localparam RF = RID_REF0 + g;

                if (g < NUM_RE) begin : g_direct
                    // The fabric answers one local ID in order, so the
                    // engine's line IDs wait beside it.
                    lv_ref_order u_order (
                        .clk      (clk),
                        .rst_n    (rst_n),
                        .s_arvalid(ref_arvalid[g]),
                        .s_arready(ref_arready[g]),
                        .s_araddr (ref_araddr[g*ADDR_W+:ADDR_W]),
                        .s_arlen  (ref_arlen[g*LEN_W+:LEN_W]),
                        .s_arid   (ref_arid[g*`LV_REF_ID_W+:`LV_REF_ID_W]),
                        .s_rvalid (ref_rvalid[g]),
                        .s_rready (ref_rready[g]),
                        .s_rlast  (ref_rlast[g]),
                        .s_rdata  (ref_rdata[g*MDW+:MDW]),
                        .s_rresp  (ref_rresp[g*RESP_W+:RESP_W]),
                        .s_rid    (ref_rid[g*`LV_REF_ID_W+:`LV_REF_ID_W]),
                        .m_arvalid(rd_arvalid[RF]),
                        .m_arready(rd_arready[RF]),
                        .m_araddr (rd_araddr[RF*ADDR_W+:ADDR_W]),
                        .m_arlen  (rd_arlen[RF*LEN_W+:LEN_W]),
                        .m_arid   (rd_arid[RF*LID_W+:LID_W]),
                        .m_rvalid (rd_rvalid[RF]),
                        .m_rready (rd_rready[RF]),
                        .m_rlast  (rd_rlast),
                        .m_rdata  (rd_rdata),
                        .m_rresp  (rd_rresp),
                        .m_rid    (rd_rid)
                    );

                    assign rd_limit[RF*OST_W+:OST_W] = OST_REF;
                end else begin : g_none
                    assign rd_arvalid[RF]               = 1'b0;
                    assign rd_araddr[RF*ADDR_W+:ADDR_W] = {ADDR_W{1'b0}};
                    assign rd_arlen[RF*LEN_W+:LEN_W]    = {LEN_W{1'b0}};
                    assign rd_arid[RF*LID_W+:LID_W]     = {LID_W{1'b0}};
                    assign rd_rready[RF]                = 1'b1;
                    assign rd_limit[RF*OST_W+:OST_W]    = {OST_W{1'b0}};
                end
            end

            assign rd_arvalid[RID_L2]               = 1'b0;
            assign rd_araddr[RID_L2*ADDR_W+:ADDR_W] = {ADDR_W{1'b0}};
            assign rd_arlen[RID_L2*LEN_W+:LEN_W]    = {LEN_W{1'b0}};
            assign rd_arid[RID_L2*LID_W+:LID_W]     = {LID_W{1'b0}};
            assign rd_rready[RID_L2]                = 1'b1;
            assign rd_limit[RID_L2*OST_W+:OST_W]    = {OST_W{1'b0}};

            // Without an L2 the invalidation has nothing to drop
            assign l2_inval_ready = 1'b1;
            assign re_rws_block   = {NUM_RE{1'b0}};
            assign perf_l2_hits   = 4'd0;
            assign perf_l2_misses = 4'd0;
            assign perf_l2_fills  = 1'b0;

            assign re_decomp_error = {NUM_RE{1'b0}};

            wire unused_l2 = &{1'b0, l2_inval_valid, l2_inval_base, l2_inval_pages, rws_active,
                rws_thresh, re_ref_abort, re_cur_mb_addr, ctrl_l2_en, re_rws_other_stall};
        end else begin : g_ref_l2
            // Decompressors between the engines and the L2
            wire [       NUM_RE-1:0] l2p_arvalid;
            wire [       NUM_RE-1:0] l2p_arready;
            wire [NUM_RE*ADDR_W-1:0] l2p_araddr;
            wire [ NUM_RE*LEN_W-1:0] l2p_arlen;
            wire [NUM_RE*`LV_L2_ID_W-1:0] l2p_arid;
            wire [NUM_RE*`LV_L2_SEC_W-1:0] l2p_arend;
            wire [       NUM_RE-1:0] l2p_rvalid;
            wire [       NUM_RE-1:0] l2p_rready;
            wire [       NUM_RE-1:0] l2p_rlast;
            wire [   NUM_RE*MDW-1:0] l2p_rdata;
            wire [NUM_RE*RESP_W-1:0] l2p_rresp;
            wire [NUM_RE*`LV_L2_ID_W-1:0] l2p_rid;

            for (g = 0; g < NUM_RE; g = g + 1) begin : g_decomp
                lv_rc_decomp u_decomp (
                    .clk              (clk),
                    .rst_n            (rst_n),
                    .rc_enable        (ctrl_rc_en),
                    .start_valid      (re_start_take[g]),
                    .start_width_mbs  (re_start_width_mbs),
                    .start_height_mbs (re_start_height_mbs),
                    .ref_wr_valid     (re_ref_wr_valid[g]),
                    .ref_wr_index     (re_ref_wr_index),
                    .ref_wr_base      (re_ref_wr_base),
                    .ref_wr_present   (re_ref_wr_present),
                    .ref_wr_compressed(re_ref_wr_compressed),
                    .ref_abort        (re_ref_abort[g]),
                    .s_ref_arvalid    (ref_arvalid[g]),
                    .s_ref_arready    (ref_arready[g]),
                    .s_ref_araddr     (ref_araddr[g*ADDR_W+:ADDR_W]),
                    .s_ref_arlen      (ref_arlen[g*LEN_W+:LEN_W]),
                    .s_ref_arid       (ref_arid[g*`LV_REF_ID_W+:`LV_REF_ID_W]),
                    .s_ref_artile     (ref_artile[g*`LV_RT_W+:`LV_RT_W]),
                    .s_ref_rvalid     (ref_rvalid[g]),
                    .s_ref_rready     (ref_rready[g]),
                    .s_ref_rlast      (ref_rlast[g]),
                    .s_ref_rdata      (ref_rdata[g*MDW+:MDW]),
                    .s_ref_rresp      (ref_rresp[g*RESP_W+:RESP_W]),
                    .s_ref_rid        (ref_rid[g*`LV_REF_ID_W+:`LV_REF_ID_W]),
                    .m_l2_arvalid     (l2p_arvalid[g]),
                    .m_l2_arready     (l2p_arready[g]),
                    .m_l2_araddr      (l2p_araddr[g*ADDR_W+:ADDR_W]),
                    .m_l2_arlen       (l2p_arlen[g*LEN_W+:LEN_W]),
                    .m_l2_arid        (l2p_arid[g*`LV_L2_ID_W+:`LV_L2_ID_W]),
                    .m_l2_arend       (l2p_arend[g*`LV_L2_SEC_W+:`LV_L2_SEC_W]),
                    .m_l2_rvalid      (l2p_rvalid[g]),
                    .m_l2_rready      (l2p_rready[g]),
                    .m_l2_rlast       (l2p_rlast[g]),
                    .m_l2_rdata       (l2p_rdata[g*MDW+:MDW]),
                    .m_l2_rresp       (l2p_rresp[g*RESP_W+:RESP_W]),
                    .m_l2_rid         (l2p_rid[g*`LV_L2_ID_W+:`LV_L2_ID_W]),
                    .decomp_error     (re_decomp_error[g])
                );
            end

            lv_l2 #(
                .NP(NUM_RE)
            ) u_l2 (
                .clk            (clk),
                .rst_n          (rst_n),
                .s_arvalid      (l2p_arvalid),
                .s_arready      (l2p_arready),
                .s_araddr       (l2p_araddr),
                .s_arlen        (l2p_arlen),
                .s_arid         (l2p_arid),
                .s_arend        (l2p_arend),
                .s_rvalid       (l2p_rvalid),
                .s_rready       (l2p_rready),
                .s_rlast        (l2p_rlast),
                .s_rdata        (l2p_rdata),
                .s_rresp        (l2p_rresp),
                .s_rid          (l2p_rid),
                .cur_mb_addr    (re_cur_mb_addr),
                .rws_other_stall(re_rws_other_stall),
                .rws_block      (re_rws_block),
                .re_start       (re_start_take),
                .ctrl_l2_en     (ctrl_l2_en),
                .rws_active     (rws_active),
                .rws_thresh     (rws_thresh),
                .l2_inval_valid (l2_inval_valid),
                .l2_inval_ready (l2_inval_ready),
                .l2_inval_base  (l2_inval_base),
                .l2_inval_pages (l2_inval_pages),
                .m_arvalid      (rd_arvalid[RID_L2]),
                .m_arready      (rd_arready[RID_L2]),
                .m_araddr       (rd_araddr[RID_L2*ADDR_W+:ADDR_W]),
                .m_arlen        (rd_arlen[RID_L2*LEN_W+:LEN_W]),
                .m_arid         (rd_arid[RID_L2*LID_W+:LID_W]),
                .m_rvalid       (rd_rvalid[RID_L2]),
                .m_rready       (rd_rready[RID_L2]),
                .m_rlast        (rd_rlast),
                .m_rdata        (rd_rdata),
                .m_rresp        (rd_rresp),
                .m_rid          (rd_rid),
                .perf_hits      (perf_l2_hits),
                .perf_misses    (perf_l2_misses),
                .perf_fills     (perf_l2_fills)
            );

            assign rd_limit[RID_L2*OST_W+:OST_W] = OST_L2;

            for (g = 0; g < `LV_MAX_RE; g = g + 1) begin : g_ref_idle
                localparam RF = RID_REF0 + g;

                assign rd_arvalid[RF]               = 1'b0;
                assign rd_araddr[RF*ADDR_W+:ADDR_W] = {ADDR_W{1'b0}};
                assign rd_arlen[RF*LEN_W+:LEN_W]    = {LEN_W{1'b0}};
                assign rd_arid[RF*LID_W+:LID_W]     = {LID_W{1'b0}};
                assign rd_rready[RF]                = 1'b1;
                assign rd_limit[RF*OST_W+:OST_W]    = {OST_W{1'b0}};
            end
        end
    endgenerate

    assign rd_limit[RID_SCHED*OST_W+:OST_W]     = OST_SCHED;

    // ------------------------------------------------------------------------
    // AXI fabric
    // ------------------------------------------------------------------------
    lv_axi_fabric #(
        .AXI_DW(AXI_DW),
        .RD_N  (RD_N),
        .WR_N  (WR_N),
        .OST_W (OST_W)
    ) u_fabric (
        .clk          (clk),
        .rst_n        (rst_n),
        .s_rd_arvalid (rd_arvalid),
        .s_rd_arready (rd_arready),
        .s_rd_araddr  (rd_araddr),
        .s_rd_arlen   (rd_arlen),
        .s_rd_arid    (rd_arid),
        .s_rd_limit   (rd_limit),
        .s_rd_rvalid  (rd_rvalid),
        .s_rd_rready  (rd_rready),
        .s_rd_rlast   (rd_rlast),
        .s_rd_rdata   (rd_rdata),
        .s_rd_rresp   (rd_rresp),
        .s_rd_rid     (rd_rid),
        .s_wr_awvalid (wr_awvalid),
        .s_wr_awready (wr_awready),
        .s_wr_awaddr  (wr_awaddr),
        .s_wr_awlen   (wr_awlen),
        .s_wr_awid    (wr_awid),
        .s_wr_wvalid  (wr_wvalid),
        .s_wr_wready  (wr_wready),
        .s_wr_wlast   (wr_wlast),
        .s_wr_wdata   (wr_wdata),
        .s_wr_wstrb   (wr_wstrb),
        .s_wr_bvalid  (wr_bvalid),
        .s_wr_bready  (wr_bready),
        .s_wr_bresp   (wr_bresp),
        .s_wr_bid     (wr_bid),
        .rd_beat      (rd_beat),
        .m_axi_awvalid(m_axi_awvalid),
        .m_axi_awready(m_axi_awready),
        .m_axi_awid   (m_axi_awid),
        .m_axi_awaddr (m_axi_awaddr),
        .m_axi_awlen  (m_axi_awlen),
        .m_axi_awsize (m_axi_awsize),
        .m_axi_awburst(m_axi_awburst),
        .m_axi_awlock (m_axi_awlock),
        .m_axi_awcache(m_axi_awcache),
        .m_axi_awprot (m_axi_awprot),
        .m_axi_wvalid (m_axi_wvalid),
        .m_axi_wready (m_axi_wready),
        .m_axi_wdata  (m_axi_wdata),
        .m_axi_wstrb  (m_axi_wstrb),
        .m_axi_wlast  (m_axi_wlast),
        .m_axi_bvalid (m_axi_bvalid),
        .m_axi_bready (m_axi_bready),
        .m_axi_bid    (m_axi_bid),
        .m_axi_bresp  (m_axi_bresp),
        .m_axi_arvalid(m_axi_arvalid),
        .m_axi_arready(m_axi_arready),
        .m_axi_arid   (m_axi_arid),
        .m_axi_araddr (m_axi_araddr),
        .m_axi_arlen  (m_axi_arlen),
        .m_axi_arsize (m_axi_arsize),
        .m_axi_arburst(m_axi_arburst),
        .m_axi_arlock (m_axi_arlock),
        .m_axi_arcache(m_axi_arcache),
        .m_axi_arprot (m_axi_arprot),
        .m_axi_rvalid (m_axi_rvalid),
        .m_axi_rready (m_axi_rready),
        .m_axi_rid    (m_axi_rid),
        .m_axi_rdata  (m_axi_rdata),
        .m_axi_rresp  (m_axi_rresp),
        .m_axi_rlast  (m_axi_rlast)
    );

    // ------------------------------------------------------------------------
    // Performance events
    // ------------------------------------------------------------------------
    integer k;

    always @(*) begin
        perf_mbs         = 3'd0;
        perf_bins        = 4'd0;
        perf_stall_rec   = 2'd0;
        perf_stall_fence = 2'd0;
        perf_stall_rws   = 2'd0;
        perf_stall_write = 2'd0;
        perf_stall_read  = 2'd0;
        perf_re_busy     = 2'd0;
        for (k = 0; k < NUM_RE; k = k + 1) begin
            perf_mbs         = perf_mbs + {2'd0, re_mb_done[k]};
            perf_stall_rec   = perf_stall_rec + {1'b0, re_stall_rec[k]};
            perf_stall_fence = perf_stall_fence + {1'b0, re_stall_fence[k]};
            perf_stall_rws   = perf_stall_rws + {1'b0, re_busy[k] && re_rws_block[k]};
            perf_stall_write = perf_stall_write + {1'b0, re_stall_write[k]};
            perf_stall_read  = perf_stall_read + {1'b0, re_stall_read[k]};
            perf_re_busy     = perf_re_busy + {1'b0, re_busy[k]};
        end
        for (k = 0; k < NUM_ED; k = k + 1) begin
            perf_bins = perf_bins + {2'd0, bins_count[k*2+:2]};
        end
    end

    assign perf_ref_beats = {2'd0, rd_beat[RID_REF0] | rd_beat[RID_REF0+1] | rd_beat[RID_L2]};

    wire unused_core = &{1'b0, rd_beat, ed_done_mbs, re_cur_mb_addr, re_progress, ref_artile};

endmodule
