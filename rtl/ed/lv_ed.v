// ============================================================================
// lv_ed.v : entropy decoder top
// ============================================================================
`include "lv_defs.vh"

module lv_ed #(
    parameter MAX_WIDTH_MBS  = `LV_MAX_WIDTH_MBS,
    // Every unit takes the maximum picture size, and the entropy decoder has no
    // array that depends on the height
    /* verilator lint_off UNUSEDPARAM */
    parameter MAX_HEIGHT_MBS = `LV_MAX_HEIGHT_MBS
    /* verilator lint_on UNUSEDPARAM */
) (
    input wire clk,
    input wire rst_n,

    // Picture start
    input  wire                 s_start_valid,
    output wire                 s_start_ready,
    input  wire [`LV_TAG_W-1:0] s_start_tag,
    input  wire [ `LV_WD_W-1:0] s_start_wd_limit,

    // Descriptor beats, written while the decoder is idle
    input wire                          desc_wr_en,
    input wire [`LV_ED_DESC_BEAT_W-1:0] desc_wr_beat,
    input wire [        `LV_MEM_DW-1:0] desc_wr_data,

    output wire                 started_valid,
    output wire [`LV_TAG_W-1:0] started_tag,
    output wire [`LV_POS_W-1:0] started_pos,

    // Picture done
    output wire                    m_done_valid,
    input  wire                    m_done_ready,
    output wire [   `LV_TAG_W-1:0] m_done_tag,
    output wire [ `LV_FLAGS_W-1:0] m_done_flags,
    output wire [`LV_MBADDR_W-1:0] m_done_mbs,
    output wire [   `LV_CYC_W-1:0] m_done_cycles,
    output wire                    m_done_timeout,

    // Record ring
    input  wire [`LV_ADDR_W-1:0] ring_base,
    input  wire [           4:0] ring_size_log2,
    input  wire [ `LV_POS_W-1:0] ring_release_pos,
    output wire [ `LV_POS_W-1:0] ring_ack_pos,

    output wire [1:0] bins_count,

    // Descriptor and bitstream read port
    output wire                     m_bs_arvalid,
    input  wire                     m_bs_arready,
    output wire [   `LV_ADDR_W-1:0] m_bs_araddr,
    output wire [`LV_MEM_LEN_W-1:0] m_bs_arlen,
    output wire [`LV_MEM_LID_W-1:0] m_bs_arid,
    input  wire                     m_bs_rvalid,
    output wire                     m_bs_rready,
    input  wire                     m_bs_rlast,
    input  wire [   `LV_MEM_DW-1:0] m_bs_rdata,
    input  wire [   `LV_RESP_W-1:0] m_bs_rresp,
    input  wire [`LV_MEM_LID_W-1:0] m_bs_rid,

    // Record ring write port
    output wire                     m_rec_awvalid,
    input  wire                     m_rec_awready,
    output wire [   `LV_ADDR_W-1:0] m_rec_awaddr,
    output wire [`LV_MEM_LEN_W-1:0] m_rec_awlen,
    output wire [`LV_MEM_LID_W-1:0] m_rec_awid,
    output wire                     m_rec_wvalid,
    input  wire                     m_rec_wready,
    output wire                     m_rec_wlast,
    output wire [   `LV_MEM_DW-1:0] m_rec_wdata,
    output wire [   `LV_MEM_SW-1:0] m_rec_wstrb,
    input  wire                     m_rec_bvalid,
    output wire                     m_rec_bready,
    input  wire [   `LV_RESP_W-1:0] m_rec_bresp,
    input  wire [`LV_MEM_LID_W-1:0] m_rec_bid
);

    // ------------------------------------------------------------------------
    // States
    // ------------------------------------------------------------------------
    localparam [3:0] ED_IDLE = 4'd0;
    localparam [3:0] ED_DESC = 4'd1;
    localparam [3:0] ED_BS_START = 4'd2;
    localparam [3:0] ED_NAL = 4'd3;
    localparam [3:0] ED_HDR = 4'd4;
    localparam [3:0] ED_DATA = 4'd5;
    localparam [3:0] ED_NEXT = 4'd6;
    localparam [3:0] ED_EOP = 4'd7;
    localparam [3:0] ED_FLUSH = 4'd8;
    localparam [3:0] ED_WAIT = 4'd9;
    localparam [3:0] ED_DONE = 4'd10;

    localparam [4:0] BEAT_PIC = 5'd1;
    localparam [4:0] BEAT_FINAL = `LV_ED_DESC_BEATS - 1;

    reg [3:0] state_reg;
    reg [`LV_TAG_W-1:0] tag_reg;
    reg job_start_reg;
    reg [`LV_ADDR_W-1:0] job_addr_reg;
    reg [31:0] job_len_reg;
    reg [`LV_ADDR_W-1:0] job_last_reg;
    reg [`LV_WD_W-1:0] wd_limit_reg;
    reg [`LV_CYC_W-1:0] cycles_reg;
    reg wd_fired_reg;
    reg [`LV_FLAGS_W-1:0] flags_reg;
    reg [`LV_FLAGS_W-1:0] eop_flags_reg;
    reg eop_armed_reg;
    reg slice_seen_reg;
    reg [`LV_MBADDR_W-1:0] next_mb_reg;
    reg [`LV_MBADDR_W-1:0] slice_mbs_reg;

    // ------------------------------------------------------------------------
    // Descriptor fields
    // ------------------------------------------------------------------------
    wire [`LV_FLAGS_W-1:0] desc_flags_reg;
    wire [`LV_MBX_W-1:0] desc_width_reg;
    wire [`LV_MBY_W-1:0] desc_height_reg;
    wire [31:0] desc_sps_reg;
    wire [31:0] desc_pps_reg;
    wire [4:0] desc_cqp_offset_reg;
    wire [4:0] desc_cqp_offset2_reg;
    wire [`LV_POC_W-1:0] desc_poc_reg;
    wire [15:0] desc_frame_num_reg;
    wire [`LV_ADDR_W-1:0] desc_bs_addr_reg;
    wire [31:0] desc_bs_len_reg;
    wire [`LV_ADDR_W-1:0] desc_bs_last_reg;
    wire [`LV_DPB_CNT_W-1:0] desc_num_dpb_reg;
    reg [`LV_MBADDR_W-1:0] pic_mbs_reg;

    wire [`LV_MBX_W-1:0] width_mbs = desc_width_reg;
    wire [`LV_MBY_W-1:0] height_mbs = desc_height_reg;
    wire cabac = desc_flags_reg[`LV_DF_CABAC];
    // The largest picture (480 by 270 MBs) needs 17 of the product bits
    /* verilator lint_off UNUSEDSIGNAL */
    wire [`LV_MBX_W+`LV_MBY_W-1:0] pic_area = width_mbs * height_mbs;
    /* verilator lint_on UNUSEDSIGNAL */

    // ------------------------------------------------------------------------
    // Bitstream reader
    // ------------------------------------------------------------------------
    // The job is loaded into registers as the sequencer enters a start state,
    // so the reader's job registers see no state decode. The descriptor comes
    // from the scheduler's copy, so the reader runs bitstream jobs only.
    wire bsr_idle;
    wire bsr_axi_error;
    wire abort;
    /* verilator lint_off UNUSEDSIGNAL */
    wire bsr_desc_valid;
    wire [`LV_MEM_DW-1:0] bsr_desc_data;
    /* verilator lint_on UNUSEDSIGNAL */

    wire bw_valid;
    wire [63:0] bw_bits;
    wire [6:0] bw_rbsp_left;
    wire [5:0] bw_consume;
    wire bw_overrun;
    wire [2:0] bw_bit_phase;
    wire bw_nal_valid;
    wire [4:0] bw_nal_type;
    wire [1:0] bw_nal_ref_idc;
    wire bw_nal_next = (state_reg == ED_NEXT);
    wire bw_end;

    lv_bsr u_bsr (
        .clk           (clk),
        .rst_n         (rst_n),
        .job_start     (job_start_reg),
        .job_desc      (1'b0),
        .job_addr      (job_addr_reg),
        .job_len       (job_len_reg),
        .job_last      (job_last_reg),
        .stop          (abort),
        .idle          (bsr_idle),
        .axi_error     (bsr_axi_error),
        .desc_valid    (bsr_desc_valid),
        .desc_ready    (1'b0),
        .desc_data     (bsr_desc_data),
        .bw_valid      (bw_valid),
        .bw_bits       (bw_bits),
        .bw_rbsp_left  (bw_rbsp_left),
        .bw_consume    (bw_consume),
        .bw_overrun    (bw_overrun),
        .bw_bit_phase  (bw_bit_phase),
        .bw_nal_valid  (bw_nal_valid),
        .bw_nal_type   (bw_nal_type),
        .bw_nal_ref_idc(bw_nal_ref_idc),
        .bw_nal_next   (bw_nal_next),
        .bw_end        (bw_end),
        .m_bs_arvalid  (m_bs_arvalid),
        .m_bs_arready  (m_bs_arready),
        .m_bs_araddr   (m_bs_araddr),
        .m_bs_arlen    (m_bs_arlen),
        .m_bs_arid     (m_bs_arid),
        .m_bs_rvalid   (m_bs_rvalid),
        .m_bs_rready   (m_bs_rready),
        .m_bs_rlast    (m_bs_rlast),
        .m_bs_rdata    (m_bs_rdata),
        .m_bs_rresp    (m_bs_rresp),
        .m_bs_rid      (m_bs_rid)
    );

    // ------------------------------------------------------------------------
    // Picture record from the descriptor beats
    // ------------------------------------------------------------------------
    reg  [           4:0] beat_index_reg;
    reg                   beat_have_reg;
    reg  [`LV_MEM_DW-1:0] beat_data_reg;
    reg  [           1:0] word_index_reg;
    reg                   started_reg;
    reg  [ `LV_POS_W-1:0] started_pos_reg;
    reg                   desc_rd_pending_reg;
    wire                  beat_words;
    wire [           1:0] beat_last_word;
    wire [`LV_MEM_DW-1:0] desc_data;

    // Descriptor copy, one beat read at a time, the data a cycle later
    wire                  desc_rd_en = (state_reg == ED_DESC) && !beat_have_reg &&
        !desc_rd_pending_reg;
    wire                  desc_take = desc_rd_pending_reg;

    lv_ram_tp #(
        .WIDTH(`LV_MEM_DW),
        .DEPTH(`LV_ED_DESC_BEATS)
    ) u_desc_ram (
        .clk    (clk),
        .wr_en  (desc_wr_en),
        .wr_addr(desc_wr_beat),
        .wr_data(desc_wr_data),
        .rd_en  (desc_rd_en),
        .rd_addr(beat_index_reg[`LV_ED_DESC_BEAT_W-1:0]),
        .rd_data(desc_data)
    );

    lv_ed_desc u_desc (
        .clk                 (clk),
        .rst_n               (rst_n),
        .load_first          (desc_take && (beat_index_reg == 5'd0)),
        .load_pic            (desc_take && (beat_index_reg == BEAT_PIC)),
        .data                (desc_data),
        .desc_flags_reg      (desc_flags_reg),
        .desc_width_reg      (desc_width_reg),
        .desc_height_reg     (desc_height_reg),
        .desc_sps_reg        (desc_sps_reg),
        .desc_pps_reg        (desc_pps_reg),
        .desc_cqp_offset_reg (desc_cqp_offset_reg),
        .desc_cqp_offset2_reg(desc_cqp_offset2_reg),
        .desc_poc_reg        (desc_poc_reg),
        .desc_frame_num_reg  (desc_frame_num_reg),
        .desc_bs_addr_reg    (desc_bs_addr_reg),
        .desc_bs_len_reg     (desc_bs_len_reg),
        .desc_bs_last_reg    (desc_bs_last_reg),
        .desc_num_dpb_reg    (desc_num_dpb_reg)
    );

    // ------------------------------------------------------------------------
    // Picture and end-of-picture record words
    // ------------------------------------------------------------------------
    wire rec_err_record;
    wire rec_err_ring_len;
    wire rec_err_axi;
    wire [`LV_MBADDR_W-1:0] rec_mb_count;
    wire [`LV_FLAGS_W-1:0] eop_flags = flags_reg |
        (rec_err_ring_len ? (`LV_FLAGS_W'd1 << `LV_ERRF_RING_LEN) : `LV_FLAGS_W'd0) |
        ((rec_err_record && !rec_err_ring_len) ? (`LV_FLAGS_W'd1 << `LV_ERRF_RECORD) :
         `LV_FLAGS_W'd0);


    // ------------------------------------------------------------------------
    // Slice header parser
    // ------------------------------------------------------------------------
    wire parser_rst_n = rst_n && !abort;
    wire hdr_start = (state_reg == ED_NAL) && bw_nal_valid && bw_valid && !abort;
    wire hdr_done;
    wire hdr_error;
    wire [`LV_FLAGS_W-1:0] hdr_code;
    wire [5:0] hdr_consume;
    wire hdr_rw_valid;
    wire hdr_rw_ready;
    wire [`LV_REC_WORD_W-1:0] hdr_rw_data;
    wire hdr_rw_last;
    wire sd_start;
    wire [1:0] sd_slice_type;
    wire [`LV_MBADDR_W-1:0] sd_first_mb;
    wire [`LV_QP_W-1:0] sd_slice_qp;
    wire [1:0] sd_cabac_init_idc;
    wire [`LV_REFIDX_W-1:0] sd_nref0;
    wire [`LV_REFIDX_W-1:0] sd_nref1;
    wire sd_direct_spatial;

    lv_slice_hdr u_slice_hdr (
        .clk              (clk),
        .rst_n            (parser_rst_n),
        .pic_mbs          (pic_mbs_reg),
        .pic_flags        (desc_flags_reg),
        .pic_sps          (desc_sps_reg),
        .pic_pps          (desc_pps_reg),
        .pic_poc          (desc_poc_reg),
        .pic_frame_num    (desc_frame_num_reg),
        .pic_num_dpb      (desc_num_dpb_reg),
        .desc_beat_valid  (desc_take),
        .desc_beat_index  (beat_index_reg),
        .desc_beat_data   (desc_data),
        .list_init        (state_reg == ED_BS_START),
        .hdr_start        (hdr_start),
        .min_first_mb     (next_mb_reg),
        .hdr_done         (hdr_done),
        .hdr_error        (hdr_error),
        .hdr_code         (hdr_code),
        .bw_valid         (bw_valid),
        .bw_bits          (bw_bits),
        .bw_overrun       (bw_overrun),
        .bw_bit_phase     (bw_bit_phase),
        .bw_nal_type      (bw_nal_type),
        .bw_nal_ref_idc   (bw_nal_ref_idc),
        .bw_consume       (hdr_consume),
        .m_rw_valid       (hdr_rw_valid),
        .m_rw_ready       (hdr_rw_ready),
        .m_rw_data        (hdr_rw_data),
        .m_rw_last        (hdr_rw_last),
        .sd_start         (sd_start),
        .sd_slice_type    (sd_slice_type),
        .sd_first_mb      (sd_first_mb),
        .sd_slice_qp      (sd_slice_qp),
        .sd_cabac_init_idc(sd_cabac_init_idc),
        .sd_nref0         (sd_nref0),
        .sd_nref1         (sd_nref1),
        .sd_direct_spatial(sd_direct_spatial)
    );

    // ------------------------------------------------------------------------
    // Slice-data parsers
    // ------------------------------------------------------------------------
    wire [               5:0] cabac_consume;
    wire [               5:0] cavlc_consume;
    // Each parser's own done is read by the bound checker only
    /* verilator lint_off UNUSEDSIGNAL */
    wire                      cabac_done;
    wire                      cavlc_done;
    /* verilator lint_on UNUSEDSIGNAL */
    wire                      sd_done;
    wire                      sd_done_error;
    wire [              15:0] sd_done_code;
    wire [  `LV_MBADDR_W-1:0] sd_done_last_mb;
    wire                      cabac_rw_valid;
    wire                      cabac_rw_ready;
    wire [`LV_REC_WORD_W-1:0] cabac_rw_data;
    wire                      cabac_rw_last;
    wire                      cavlc_rw_valid;
    wire                      cavlc_rw_ready;
    wire [`LV_REC_WORD_W-1:0] cavlc_rw_data;
    wire                      cavlc_rw_last;
    wire [               1:0] cabac_bins;

    lv_ed_sd #(
        .MAX_WIDTH_MBS(MAX_WIDTH_MBS)
    ) u_sd (
        .clk              (clk),
        .rst_n            (parser_rst_n),
        .cabac            (cabac),
        .pic_flags        (desc_flags_reg),
        .bw_valid         (bw_valid),
        .bw_bits          (bw_bits),
        .bw_rbsp_left     (bw_rbsp_left),
        .bw_overrun       (bw_overrun),
        .bw_bit_phase     (bw_bit_phase),
        .cabac_consume    (cabac_consume),
        .cavlc_consume    (cavlc_consume),
        .sd_start         (sd_start),
        .sd_slice_type    (sd_slice_type),
        .sd_first_mb      (sd_first_mb),
        .sd_slice_qp      (sd_slice_qp),
        .sd_cabac_init_idc(sd_cabac_init_idc),
        .sd_nref0         (sd_nref0),
        .sd_nref1         (sd_nref1),
        .sd_direct_spatial(sd_direct_spatial),
        .sd_width_mbs     (width_mbs),
        .sd_height_mbs    (height_mbs),
        .cabac_done       (cabac_done),
        .cavlc_done       (cavlc_done),
        .sd_done          (sd_done),
        .sd_done_error    (sd_done_error),
        .sd_done_code     (sd_done_code),
        .sd_done_last_mb  (sd_done_last_mb),
        .cabac_rw_valid   (cabac_rw_valid),
        .cabac_rw_ready   (cabac_rw_ready),
        .cabac_rw_data    (cabac_rw_data),
        .cabac_rw_last    (cabac_rw_last),
        .cavlc_rw_valid   (cavlc_rw_valid),
        .cavlc_rw_ready   (cavlc_rw_ready),
        .cavlc_rw_data    (cavlc_rw_data),
        .cavlc_rw_last    (cavlc_rw_last),
        .bins_count       (cabac_bins)
    );

    // ------------------------------------------------------------------------
    // Bit window consumer select
    // ------------------------------------------------------------------------
    wire data_phase = (state_reg == ED_DATA) || ((state_reg == ED_HDR) && hdr_done && !hdr_error);
    assign bw_consume = (state_reg == ED_HDR) ? hdr_consume : !data_phase ? 6'd0 :
        cabac ? cabac_consume : cavlc_consume;

    assign bins_count = cabac_bins;

    // ------------------------------------------------------------------------
    // Record word select
    // ------------------------------------------------------------------------
    wire                      own_pic = (state_reg == ED_DESC) && beat_have_reg && beat_words;
    wire                      own_eop = (state_reg == ED_EOP) && eop_armed_reg;
    wire                      rw_valid;
    wire [`LV_REC_WORD_W-1:0] rw_data;
    wire                      rw_last;
    wire                      rw_ready;

    lv_ed_words u_words (
        .tag_reg             (tag_reg),
        .width_mbs           (width_mbs),
        .height_mbs          (height_mbs),
        .desc_flags_reg      (desc_flags_reg),
        .desc_num_dpb_reg    (desc_num_dpb_reg),
        .desc_cqp_offset_reg (desc_cqp_offset_reg),
        .desc_cqp_offset2_reg(desc_cqp_offset2_reg),
        .desc_poc_reg        (desc_poc_reg),
        .beat_index_reg      (beat_index_reg),
        .beat_data_reg       (beat_data_reg),
        .word_index_reg      (word_index_reg),
        .rec_mb_count        (rec_mb_count),
        .eop_flags_reg       (eop_flags_reg),
        .beat_words          (beat_words),
        .beat_last_word      (beat_last_word),
        .own_pic             (own_pic),
        .own_eop             (own_eop),
        .in_hdr              (state_reg == ED_HDR),
        .in_data             (state_reg == ED_DATA),
        .cabac               (cabac),
        .hdr_rw_valid        (hdr_rw_valid),
        .hdr_rw_data         (hdr_rw_data),
        .hdr_rw_last         (hdr_rw_last),
        .cabac_rw_valid      (cabac_rw_valid),
        .cabac_rw_data       (cabac_rw_data),
        .cabac_rw_last       (cabac_rw_last),
        .cavlc_rw_valid      (cavlc_rw_valid),
        .cavlc_rw_data       (cavlc_rw_data),
        .cavlc_rw_last       (cavlc_rw_last),
        .rw_valid            (rw_valid),
        .rw_data             (rw_data),
        .rw_last             (rw_last)
    );
    assign hdr_rw_ready   = (state_reg == ED_HDR) && rw_ready;
    assign cabac_rw_ready = (state_reg == ED_DATA) && cabac && rw_ready;
    assign cavlc_rw_ready = (state_reg == ED_DATA) && !cabac && rw_ready;

    // ------------------------------------------------------------------------
    // Record writer
    // ------------------------------------------------------------------------
    wire                 rec_ring_full;
    wire                 rec_flush_done;
    wire [`LV_POS_W-1:0] rec_pos;
    wire                 rw_take = rw_valid && rw_ready && !abort;

    lv_rec_wr u_rec_wr (
        .clk             (clk),
        .rst_n           (rst_n),
        .ring_base       (ring_base),
        .ring_size_log2  (ring_size_log2),
        .ring_release_pos(ring_release_pos),
        .ring_ack_pos    (ring_ack_pos),
        .ring_full       (rec_ring_full),
        .pic_start       (s_start_valid && s_start_ready),
        .pic_mbs         (pic_mbs_reg),
        .rec_drop        (abort),
        .flush           (state_reg == ED_FLUSH),
        .flush_done      (rec_flush_done),
        .pos             (rec_pos),
        .mb_count        (rec_mb_count),
        .err_record      (rec_err_record),
        .err_ring_len    (rec_err_ring_len),
        .err_axi         (rec_err_axi),
        .s_rw_valid      (rw_valid && !abort),
        .s_rw_ready      (rw_ready),
        .s_rw_data       (rw_data),
        .s_rw_last       (rw_last),
        .m_rec_awvalid   (m_rec_awvalid),
        .m_rec_awready   (m_rec_awready),
        .m_rec_awaddr    (m_rec_awaddr),
        .m_rec_awlen     (m_rec_awlen),
        .m_rec_awid      (m_rec_awid),
        .m_rec_wvalid    (m_rec_wvalid),
        .m_rec_wready    (m_rec_wready),
        .m_rec_wlast     (m_rec_wlast),
        .m_rec_wdata     (m_rec_wdata),
        .m_rec_wstrb     (m_rec_wstrb),
        .m_rec_bvalid    (m_rec_bvalid),
        .m_rec_bready    (m_rec_bready),
        .m_rec_bresp     (m_rec_bresp),
        .m_rec_bid       (m_rec_bid)
    );

    // ------------------------------------------------------------------------
    // Watchdog
    // ------------------------------------------------------------------------
    // The budget runs from the start to the EOP record and pauses while a
    // record word waits on a full ring. Expiry is acted on once the picture
    // record is out, so every picture still has its PIC and EOP records.
    wire counting = (state_reg != ED_IDLE) && (state_reg < ED_FLUSH);
    wire paused = rw_valid && !rw_ready && rec_ring_full;
    wire expired = (cycles_reg >= wd_limit_reg);
    wire abortable = (state_reg == ED_NAL) || (state_reg == ED_HDR) ||
        (state_reg == ED_DATA) || (state_reg == ED_NEXT);
    assign abort = expired && abortable && !wd_fired_reg;

    // ------------------------------------------------------------------------
    // Error flags raised in this cycle
    // ------------------------------------------------------------------------
    localparam [`LV_FLAGS_W-1:0] FLAG_ONE = {{(`LV_FLAGS_W - 1) {1'b0}}, 1'b1};

    // Only a fully scanned buffer can be said to hold no slice
    wire no_slice = (state_reg == ED_NAL) && bw_end && !slice_seen_reg && !abort;
    wire hdr_failed = (state_reg == ED_HDR) && hdr_done && hdr_error;
    wire data_failed = (state_reg == ED_DATA) && sd_done && sd_done_error;
    wire [`LV_FLAGS_W-1:0] flags_set =
        (bsr_axi_error ? (FLAG_ONE << `LV_ERRF_AXI) : {`LV_FLAGS_W{1'b0}}) |
        (no_slice ? (FLAG_ONE << `LV_ERRF_NO_SLICE) : {`LV_FLAGS_W{1'b0}}) |
        (abort ? (FLAG_ONE << `LV_ERRF_WD_ED) : {`LV_FLAGS_W{1'b0}}) |
        (hdr_failed ? hdr_code : {`LV_FLAGS_W{1'b0}}) |
        (data_failed ? sd_done_code : {`LV_FLAGS_W{1'b0}});

    // ------------------------------------------------------------------------
    // Sequencer
    // ------------------------------------------------------------------------
    wire [`LV_MBADDR_W-1:0] slice_last_next = sd_done_last_mb + 1'b1;

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg           <= ED_IDLE;
            tag_reg             <= {`LV_TAG_W{1'b0}};
            job_start_reg       <= 1'b0;
            job_addr_reg        <= {`LV_ADDR_W{1'b0}};
            job_len_reg         <= 32'd0;
            job_last_reg        <= {`LV_ADDR_W{1'b0}};
            wd_limit_reg        <= {`LV_WD_W{1'b0}};
            cycles_reg          <= {`LV_CYC_W{1'b0}};
            wd_fired_reg        <= 1'b0;
            flags_reg           <= {`LV_FLAGS_W{1'b0}};
            eop_flags_reg       <= {`LV_FLAGS_W{1'b0}};
            eop_armed_reg       <= 1'b0;
            slice_seen_reg      <= 1'b0;
            next_mb_reg         <= {`LV_MBADDR_W{1'b0}};
            slice_mbs_reg       <= {`LV_MBADDR_W{1'b0}};
            pic_mbs_reg         <= {`LV_MBADDR_W{1'b0}};
            beat_index_reg      <= 5'd0;
            beat_have_reg       <= 1'b0;
            beat_data_reg       <= {`LV_MEM_DW{1'b0}};
            word_index_reg      <= 2'd0;
            started_reg         <= 1'b0;
            started_pos_reg     <= {`LV_POS_W{1'b0}};
            desc_rd_pending_reg <= 1'b0;
        end else begin
            started_reg         <= 1'b0;
            job_start_reg       <= 1'b0;
            desc_rd_pending_reg <= desc_rd_en;

            // Watchdog count
            if (counting && !paused) begin
                cycles_reg <= cycles_reg + 1'b1;
            end

            // Error flags of the picture
            if (state_reg != ED_IDLE) begin
                flags_reg <= flags_reg | flags_set;
            end

            case (state_reg)
                ED_IDLE: begin
                    if (s_start_valid) begin
                        state_reg      <= ED_DESC;
                        tag_reg        <= s_start_tag;
                        wd_limit_reg   <= s_start_wd_limit;
                        cycles_reg     <= {`LV_CYC_W{1'b0}};
                        wd_fired_reg   <= 1'b0;
                        flags_reg      <= {`LV_FLAGS_W{1'b0}};
                        slice_seen_reg <= 1'b0;
                        next_mb_reg    <= {`LV_MBADDR_W{1'b0}};
                        beat_index_reg <= 5'd0;
                        beat_have_reg  <= 1'b0;
                    end
                end

                ED_DESC: begin
                    if (desc_take) begin
                        beat_have_reg  <= 1'b1;
                        beat_data_reg  <= desc_data;
                        word_index_reg <= 2'd0;
                    end else if (beat_have_reg) begin
                        if (!beat_words || (rw_take && word_index_reg == beat_last_word)) begin
                            beat_have_reg  <= 1'b0;
                            beat_index_reg <= beat_index_reg + 1'b1;
                            if (beat_index_reg == BEAT_FINAL) begin
                                state_reg     <= ED_BS_START;
                                job_start_reg <= 1'b1;
                                job_addr_reg  <= desc_bs_addr_reg;
                                job_len_reg   <= desc_bs_len_reg;
                                job_last_reg  <= desc_bs_last_reg;
                            end
                        end else if (rw_take) begin
                            word_index_reg <= word_index_reg + 1'b1;
                        end
                        if (rw_take && beat_index_reg == BEAT_PIC && word_index_reg == 2'd0) begin
                            started_reg     <= 1'b1;
                            started_pos_reg <= rec_pos;
                        end
                    end
                    if (beat_index_reg == BEAT_PIC && beat_have_reg) begin
                        pic_mbs_reg <= pic_area[`LV_MBADDR_W-1:0];
                    end
                end

                ED_BS_START: begin
                    state_reg <= ED_NAL;
                end

                ED_NAL: begin
                    if (abort) begin
                        state_reg <= ED_EOP;
                    end else if (bw_end) begin
                        state_reg <= ED_EOP;
                    end else if (hdr_start) begin
                        state_reg      <= ED_HDR;
                        slice_seen_reg <= 1'b1;
                        slice_mbs_reg  <= rec_mb_count;
                    end
                end

                ED_HDR: begin
                    if (abort) begin
                        state_reg <= ED_EOP;
                    end else if (hdr_done) begin
                        if (hdr_error) begin
                            state_reg <= ED_NEXT;
                        end else begin
                            // Skipped slices report done without a start
                            state_reg <= sd_start ? ED_DATA : ED_NEXT;
                        end
                    end
                end

                ED_DATA: begin
                    if (abort) begin
                        state_reg <= ED_EOP;
                    end else if (sd_done) begin
                        state_reg <= ED_NEXT;
                        // The next slice starts above the last MB written
                        if (rec_mb_count != slice_mbs_reg) begin
                            next_mb_reg <= slice_last_next;
                        end else begin
                            next_mb_reg <= sd_first_mb;
                        end
                    end
                end

                ED_NEXT: begin
                    state_reg <= abort ? ED_EOP : ED_NAL;
                end

                ED_EOP: begin
                    // The flags are frozen a cycle ahead, so the word holds while it waits
                    eop_armed_reg <= 1'b1;
                    if (!eop_armed_reg) begin
                        eop_flags_reg <= eop_flags | flags_set;
                    end
                    if (rw_take) begin
                        state_reg     <= ED_FLUSH;
                        eop_armed_reg <= 1'b0;
                    end
                end

                ED_FLUSH: begin
                    state_reg <= ED_WAIT;
                end

                ED_WAIT: begin
                    if (rec_flush_done && bsr_idle) begin
                        state_reg <= ED_DONE;
                    end
                end

                ED_DONE: begin
                    if (m_done_ready) begin
                        state_reg <= ED_IDLE;
                    end
                end

                default: state_reg <= ED_IDLE;
            endcase

            if (abort) begin
                wd_fired_reg <= 1'b1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    assign s_start_ready = rst_n && (state_reg == ED_IDLE);
    assign started_valid = started_reg;
    assign started_tag = tag_reg;
    assign started_pos = started_pos_reg;
    assign m_done_valid = (state_reg == ED_DONE);
    assign m_done_tag = tag_reg;
    assign m_done_flags   = eop_flags |
        (rec_err_axi ? (`LV_FLAGS_W'd1 << `LV_ERRF_AXI) : `LV_FLAGS_W'd0);
    assign m_done_mbs = rec_mb_count;
    assign m_done_cycles = cycles_reg;
    assign m_done_timeout = wd_fired_reg;

endmodule
