// ============================================================================
// lv_engine.v : reconstruction engine top
// ============================================================================
`include "lv_defs.vh"

// The ring is selected outside, the maximum height sizes nothing here, the
// compressed flags serve the L2, and the co-located port serves B pictures.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module lv_engine #(
    parameter MAX_WIDTH_MBS  = `LV_MAX_WIDTH_MBS,
    parameter MAX_HEIGHT_MBS = `LV_MAX_HEIGHT_MBS,
    parameter HAS_RC         = 1
) (
    input wire clk,
    input wire rst_n,

    // Reference table
    input wire                  ref_wr_valid,
    input wire [ `LV_DPB_W-1:0] ref_wr_index,
    input wire [`LV_ADDR_W-1:0] ref_wr_base,
    input wire                  ref_wr_present,
    input wire                  ref_wr_compressed,
    input wire                  ref_wr_fenced,
    input wire                  ref_wr_error,

    // Picture start
    input  wire                     s_start_valid,
    output wire                     s_start_ready,
    input  wire [    `LV_TAG_W-1:0] s_start_tag,
    input  wire [     `LV_ED_W-1:0] s_start_ring,
    input  wire [    `LV_POS_W-1:0] s_start_pos,
    input  wire [   `LV_ADDR_W-1:0] s_start_out_base,
    input  wire [    `LV_MBX_W-1:0] s_start_width_mbs,
    input  wire [    `LV_MBY_W-1:0] s_start_height_mbs,
    input  wire [     `LV_WD_W-1:0] s_start_wd_limit,
    input  wire                     s_start_fence_active,
    input  wire [`LV_DPB_CNT_W-1:0] s_start_conceal_ref,
    input  wire                     s_start_compressed,

    // Record ring of the picture's entropy decoder
    input  wire [`LV_ADDR_W-1:0] ring_base,
    input  wire [           4:0] ring_size_log2,
    input  wire [ `LV_POS_W-1:0] ring_ack_pos,
    input  wire                  ring_final,
    output wire [ `LV_POS_W-1:0] ring_consumed_pos,
    output wire                  ring_eop_seen,

    // Progress and fence
    input  wire [  `LV_TROW_W-1:0] partner_progress,
    input  wire                    fence_clear,
    output wire [  `LV_TROW_W-1:0] progress,
    output wire [`LV_MBADDR_W-1:0] cur_mb_addr,

    // Reference-window synchronization
    output wire rws_other_stall,
    input  wire rws_block,

    // Picture done
    output wire                    m_done_valid,
    input  wire                    m_done_ready,
    output wire [   `LV_TAG_W-1:0] m_done_tag,
    output wire [`LV_RESULT_W-1:0] m_done_result,
    output wire [ `LV_FLAGS_W-1:0] m_done_flags,
    output wire [`LV_MBADDR_W-1:0] m_done_decoded,
    output wire [`LV_MBADDR_W-1:0] m_done_concealed,
    output wire [   `LV_CYC_W-1:0] m_done_cycles,
    output wire [`LV_ERRMAP_W-1:0] m_done_errmap,

    // Stall reasons and MB pulse
    output wire stall_rec,
    output wire stall_fence,
    output wire stall_write,
    output wire stall_read,
    output wire mb_done,

    // Record read port
    output wire                     m_rec_arvalid,
    input  wire                     m_rec_arready,
    output wire [   `LV_ADDR_W-1:0] m_rec_araddr,
    output wire [`LV_MEM_LEN_W-1:0] m_rec_arlen,
    output wire [`LV_MEM_LID_W-1:0] m_rec_arid,
    input  wire                     m_rec_rvalid,
    output wire                     m_rec_rready,
    input  wire                     m_rec_rlast,
    input  wire [   `LV_MEM_DW-1:0] m_rec_rdata,
    input  wire [   `LV_RESP_W-1:0] m_rec_rresp,
    input  wire [`LV_MEM_LID_W-1:0] m_rec_rid,

    // Co-located motion read port
    output wire                     m_col_arvalid,
    input  wire                     m_col_arready,
    output wire [   `LV_ADDR_W-1:0] m_col_araddr,
    output wire [`LV_MEM_LEN_W-1:0] m_col_arlen,
    output wire [`LV_MEM_LID_W-1:0] m_col_arid,
    input  wire                     m_col_rvalid,
    output wire                     m_col_rready,
    input  wire                     m_col_rlast,
    input  wire [   `LV_MEM_DW-1:0] m_col_rdata,
    input  wire [   `LV_RESP_W-1:0] m_col_rresp,
    input  wire [`LV_MEM_LID_W-1:0] m_col_rid,

    // Reference tile read port
    output wire                     m_ref_arvalid,
    input  wire                     m_ref_arready,
    output wire [   `LV_ADDR_W-1:0] m_ref_araddr,
    output wire [`LV_MEM_LEN_W-1:0] m_ref_arlen,
    output wire [ `LV_REF_ID_W-1:0] m_ref_arid,
    output wire [     `LV_RT_W-1:0] m_ref_artile,
    input  wire                     m_ref_rvalid,
    output wire                     m_ref_rready,
    input  wire                     m_ref_rlast,
    input  wire [   `LV_MEM_DW-1:0] m_ref_rdata,
    input  wire [   `LV_RESP_W-1:0] m_ref_rresp,
    input  wire [ `LV_REF_ID_W-1:0] m_ref_rid,

    // Write-back port
    output wire                     m_wb_awvalid,
    input  wire                     m_wb_awready,
    output wire [   `LV_ADDR_W-1:0] m_wb_awaddr,
    output wire [`LV_MEM_LEN_W-1:0] m_wb_awlen,
    output wire [`LV_MEM_LID_W-1:0] m_wb_awid,
    output wire                     m_wb_wvalid,
    input  wire                     m_wb_wready,
    output wire                     m_wb_wlast,
    output wire [   `LV_MEM_DW-1:0] m_wb_wdata,
    output wire [   `LV_MEM_SW-1:0] m_wb_wstrb,
    input  wire                     m_wb_bvalid,
    output wire                     m_wb_bready,
    input  wire [   `LV_RESP_W-1:0] m_wb_bresp,
    input  wire [`LV_MEM_LID_W-1:0] m_wb_bid,
    // Compressed copy and size headers, bad reference tiles
    input  wire                     decomp_error,
    output wire                     ref_abort,
    output wire                     m_rc_awvalid,
    input  wire                     m_rc_awready,
    output wire [   `LV_ADDR_W-1:0] m_rc_awaddr,
    output wire [`LV_MEM_LEN_W-1:0] m_rc_awlen,
    output wire [`LV_MEM_LID_W-1:0] m_rc_awid,
    output wire                     m_rc_wvalid,
    input  wire                     m_rc_wready,
    output wire                     m_rc_wlast,
    output wire [   `LV_MEM_DW-1:0] m_rc_wdata,
    output wire [   `LV_MEM_SW-1:0] m_rc_wstrb,
    input  wire                     m_rc_bvalid,
    output wire                     m_rc_bready,
    input  wire [   `LV_RESP_W-1:0] m_rc_bresp,
    input  wire [`LV_MEM_LID_W-1:0] m_rc_bid
);
    /* verilator lint_on UNUSEDPARAM */
    /* verilator lint_on UNUSEDSIGNAL */

    // ------------------------------------------------------------------------
    // Constants
    // ------------------------------------------------------------------------
    // The pixel queues hold LV_LEAD_MBS MBs behind the motion path, the
    // coefficient queue at 51 beats per fully coded MB.
    localparam MBI_FIFO_DEPTH = 8;
    localparam PIXEL_MBI_DEPTH = 2 * `LV_LEAD_MBS;
    localparam COEF_FIFO_DEPTH = 64 * `LV_LEAD_MBS;
    localparam COEF_FIFO_W = `LV_COEF_BEAT_W + `LV_CAT_W + 4 + 3 + 2;
    localparam MVI_FIFO_DEPTH = 8 * `LV_LEAD_MBS;
    localparam MVI_FIFO_W = `LV_MVI_W + 3;

    localparam STATE_IDLE = 3'd0;
    localparam STATE_RUN = 3'd1;
    localparam STATE_ABORT_READS = 3'd2;
    localparam STATE_ABORT_FILL = 3'd3;
    localparam STATE_FINISH = 3'd4;
    localparam STATE_DONE = 3'd5;

    // ------------------------------------------------------------------------
    // Reference table
    // ------------------------------------------------------------------------
    reg [`LV_MAX_DPB*`LV_ADDR_W-1:0] ref_base_reg;
    reg [           `LV_MAX_DPB-1:0] ref_present_reg;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [           `LV_MAX_DPB-1:0] ref_compressed_reg;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [           `LV_MAX_DPB-1:0] ref_fenced_reg;
    reg [           `LV_MAX_DPB-1:0] ref_error_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            ref_present_reg    <= {`LV_MAX_DPB{1'b0}};
            ref_compressed_reg <= {`LV_MAX_DPB{1'b0}};
            ref_fenced_reg     <= {`LV_MAX_DPB{1'b0}};
            ref_error_reg      <= {`LV_MAX_DPB{1'b0}};
        end else if (ref_wr_valid) begin
            ref_present_reg[ref_wr_index]    <= ref_wr_present;
            ref_compressed_reg[ref_wr_index] <= ref_wr_compressed;
            ref_fenced_reg[ref_wr_index]     <= ref_wr_fenced;
            ref_error_reg[ref_wr_index]      <= ref_wr_error;
        end
    end

    always @(posedge clk) begin
        if (ref_wr_valid) begin
            ref_base_reg[`LV_ADDR_W*ref_wr_index+:`LV_ADDR_W] <= ref_wr_base;
        end
    end

    // ------------------------------------------------------------------------
    // Picture state
    // ------------------------------------------------------------------------
    reg [2:0] state_reg;
    reg [`LV_TAG_W-1:0] tag_reg;
    reg [`LV_MBX_W-1:0] width_reg;
    reg [`LV_MBY_W-1:0] height_reg;
    reg [`LV_WD_W-1:0] wd_limit_reg;
    reg [`LV_DPB_CNT_W-1:0] conceal_ref_reg;
    reg conceal_copy_reg;
    reg fence_active_reg;
    reg [`LV_CYC_W-1:0] cycles_reg;
    reg aborted_reg;

    assign ref_abort = aborted_reg;
    reg flush_reg;
    reg rec_done_reg;
    reg wb_done_reg;
    reg [`LV_FLAGS_W-1:0] wb_flags_reg;
    reg [`LV_MBADDR_W-1:0] mb_count_reg;

    wire rec_start_ready;
    wire wb_start_ready;
    wire ref_ids_idle;
    wire start_go = s_start_valid && s_start_ready;
    wire                          start_conceal_copy = !s_start_conceal_ref[`LV_DPB_CNT_W-1]
        && ref_present_reg[s_start_conceal_ref[`LV_DPB_W-1:0]];

    assign s_start_ready = (state_reg == STATE_IDLE) && rec_start_ready && wb_start_ready
        && ref_ids_idle;

    // Pipeline units are cleared once an abort has drained every read.
    wire                       unit_rst_n = rst_n && !flush_reg;

    // ------------------------------------------------------------------------
    // Record reader
    // ------------------------------------------------------------------------
    wire                       rec_mbi_valid;
    wire                       rec_mbi_ready;
    wire [      `LV_MBI_W-1:0] rec_mbi_data;
    wire                       raw_coef_valid;
    wire                       raw_coef_ready;
    wire [`LV_COEF_BEAT_W-1:0] raw_coef_data;
    wire [      `LV_CAT_W-1:0] raw_coef_cat;
    wire [                3:0] raw_coef_idx;
    wire [                2:0] raw_coef_beat;
    wire                       raw_coef_blk_last;
    wire                       raw_coef_mb_last;
    wire                       coef_valid;
    wire                       coef_ready;
    wire [`LV_COEF_BEAT_W-1:0] coef_data;
    wire [      `LV_CAT_W-1:0] coef_cat;
    wire [                3:0] coef_idx;
    wire [                2:0] coef_beat;
    wire                       coef_blk_last;
    wire                       coef_mb_last;
    wire                       mvs_valid;
    wire                       mvs_ready;
    wire [ `LV_REC_WORD_W-1:0] mvs_data;
    wire [                1:0] mvs_kind;
    wire                       mvs_last;
    wire                       sl_wr_valid;
    wire [                4:0] sl_wr_index;
    wire [ `LV_REC_WORD_W-1:0] sl_wr_data;
    wire                       sl_flat;
    wire                       rec_pic_done;
    wire [   `LV_MBADDR_W-1:0] rec_decoded;
    wire [   `LV_MBADDR_W-1:0] rec_concealed;
    wire [   `LV_ERRMAP_W-1:0] rec_errmap;
    wire [    `LV_FLAGS_W-1:0] rec_flags;
    wire [    `LV_MAX_DPB-1:0] rec_ref_used;
    wire                       rec_axi_idle;
    wire                       rec_starved;
    wire                       rec_abort = aborted_reg;

    lv_rec_rd u_rec_rd (
        .clk                 (clk),
        .rst_n               (rst_n),
        .s_start_valid       (start_go),
        .s_start_ready       (rec_start_ready),
        .s_start_tag         (s_start_tag),
        .s_start_pos         (s_start_pos),
        .s_start_width_mbs   (s_start_width_mbs),
        .s_start_height_mbs  (s_start_height_mbs),
        .s_start_conceal_copy(start_conceal_copy),
        .abort_request       (rec_abort),
        .flush               (flush_reg),
        .ring_base           (ring_base),
        .ring_size_log2      (ring_size_log2),
        .ring_ack_pos        (ring_ack_pos),
        .ring_final          (ring_final),
        .ring_consumed_pos   (ring_consumed_pos),
        .ring_eop_seen       (ring_eop_seen),
        .m_rec_arvalid       (m_rec_arvalid),
        .m_rec_arready       (m_rec_arready),
        .m_rec_araddr        (m_rec_araddr),
        .m_rec_arlen         (m_rec_arlen),
        .m_rec_arid          (m_rec_arid),
        .m_rec_rvalid        (m_rec_rvalid),
        .m_rec_rready        (m_rec_rready),
        .m_rec_rlast         (m_rec_rlast),
        .m_rec_rdata         (m_rec_rdata),
        .m_rec_rresp         (m_rec_rresp),
        .m_rec_rid           (m_rec_rid),
        .m_mbi_valid         (rec_mbi_valid),
        .m_mbi_ready         (rec_mbi_ready),
        .m_mbi_data          (rec_mbi_data),
        .m_coef_valid        (raw_coef_valid),
        .m_coef_ready        (raw_coef_ready),
        .m_coef_data         (raw_coef_data),
        .m_coef_cat          (raw_coef_cat),
        .m_coef_idx          (raw_coef_idx),
        .m_coef_beat         (raw_coef_beat),
        .m_coef_blk_last     (raw_coef_blk_last),
        .m_coef_mb_last      (raw_coef_mb_last),
        .m_mvs_valid         (mvs_valid),
        .m_mvs_ready         (mvs_ready),
        .m_mvs_data          (mvs_data),
        .m_mvs_kind          (mvs_kind),
        .m_mvs_last          (mvs_last),
        .sl_wr_valid         (sl_wr_valid),
        .sl_wr_index         (sl_wr_index),
        .sl_wr_data          (sl_wr_data),
        .sl_flat             (sl_flat),
        .pic_done            (rec_pic_done),
        .decoded_count       (rec_decoded),
        .concealed_count     (rec_concealed),
        .error_map           (rec_errmap),
        .error_flags         (rec_flags),
        .ref_used            (rec_ref_used),
        .axi_idle            (rec_axi_idle),
        .starved             (rec_starved)
    );

    // ------------------------------------------------------------------------
    // Coefficient buffer
    // ------------------------------------------------------------------------
    // The residual path lags the motion path by the reference latency, so
    // its coefficients wait here and the record reader keeps feeding the MV
    // unit ahead.
    lv_deep_fifo #(
        .WIDTH(COEF_FIFO_W),
        .DEPTH(COEF_FIFO_DEPTH)
    ) u_coef_fifo (
        .clk(clk),
        .rst_n(unit_rst_n),
        .s_valid(raw_coef_valid),
        .s_ready(raw_coef_ready),
        .s_data({
            raw_coef_data,
            raw_coef_cat,
            raw_coef_idx,
            raw_coef_beat,
            raw_coef_blk_last,
            raw_coef_mb_last
        }),
        .m_valid(coef_valid),
        .m_ready(coef_ready),
        .m_data({coef_data, coef_cat, coef_idx, coef_beat, coef_blk_last, coef_mb_last})
    );

    // ------------------------------------------------------------------------
    // MB information broadcast: MV unit, transform and intra
    // ------------------------------------------------------------------------
    wire [2:0] mbi_in_ready;
    wire [2:0] mbi_out_valid;
    wire [2:0] mbi_out_ready;
    wire [`LV_MBI_W-1:0] mbi_out_data[0:2];

    assign rec_mbi_ready = &mbi_in_ready;

    wire [$clog2(MBI_FIFO_DEPTH):0] mbi_count_unused;

    lv_fifo #(
        .WIDTH(`LV_MBI_W),
        .DEPTH(MBI_FIFO_DEPTH)
    ) u_mbi_motion (
        .clk    (clk),
        .rst_n  (unit_rst_n),
        .s_valid(rec_mbi_valid && rec_mbi_ready),
        .s_ready(mbi_in_ready[0]),
        .s_data (rec_mbi_data),
        .m_valid(mbi_out_valid[0]),
        .m_ready(mbi_out_ready[0]),
        .m_data (mbi_out_data[0]),
        .count  (mbi_count_unused)
    );

    // The transform and intra copies wait behind the motion path.
    genvar unit;
    generate
        for (unit = 1; unit < 3; unit = unit + 1) begin : g_mbi
            lv_deep_fifo #(
                .WIDTH(`LV_MBI_W),
                .DEPTH(PIXEL_MBI_DEPTH)
            ) u_fifo (
                .clk    (clk),
                .rst_n  (unit_rst_n),
                .s_valid(rec_mbi_valid && rec_mbi_ready),
                .s_ready(mbi_in_ready[unit]),
                .s_data (rec_mbi_data),
                .m_valid(mbi_out_valid[unit]),
                .m_ready(mbi_out_ready[unit]),
                .m_data (mbi_out_data[unit])
            );
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Motion vectors
    // ------------------------------------------------------------------------
    wire                    job_valid;
    wire                    job_ready;
    wire [   `LV_DPB_W-1:0] job_entry;
    wire [    `LV_MV_W-1:0] job_mv_x;
    wire [    `LV_MV_W-1:0] job_mv_y;
    wire [   `LV_MBX_W-1:0] job_mb_x;
    wire [   `LV_MBY_W-1:0] job_mb_y;
    wire [             1:0] job_blk_x;
    wire [             1:0] job_blk_y;
    wire [             1:0] job_width;
    wire [             1:0] job_height;
    wire                    job_mb_last;
    wire [             1:0] job_pred;
    wire [   `LV_DPB_W-1:0] job_entry1;
    wire [    `LV_MV_W-1:0] job_mv1_x;
    wire [    `LV_MV_W-1:0] job_mv1_y;
    wire                    pw_valid;
    wire                    pw_ready;
    wire [    `LV_PW_W-1:0] pw_data;
    wire                    col_axi_idle;
    wire                    col_axi_error;
    wire                    col_stall_fence;
    wire                    col_error;
    wire                    raw_mvi_valid;
    wire                    raw_mvi_ready;
    wire [   `LV_MVI_W-1:0] raw_mvi_data;
    wire [             1:0] raw_mvi_quad;
    wire                    raw_mvi_mb_last;
    wire                    mvi_valid;
    wire                    mvi_ready;
    wire [   `LV_MVI_W-1:0] mvi_data;
    wire [             1:0] mvi_quad;
    wire                    mvi_mb_last;
    wire                    mrec_valid;
    wire                    mrec_ready;
    wire [  `LV_MEM_DW-1:0] mrec_data;
    wire [`LV_MBADDR_W-1:0] mrec_mb_addr;
    wire [             1:0] mrec_beat;
    wire                    mrec_last;

    lv_mvd #(
        .MAX_WIDTH_MBS(MAX_WIDTH_MBS)
    ) u_mvd (
        .clk             (clk),
        .rst_n           (unit_rst_n),
        .pic_start       (start_go),
        .start_width_mbs (s_start_width_mbs),
        .start_height_mbs(s_start_height_mbs),
        .pic_width_mbs   (width_reg),
        .conceal_ref     (conceal_ref_reg),
        .ref_base        (ref_base_reg),
        .ref_present     (ref_present_reg),
        .ref_fenced      (ref_fenced_reg),
        .fence_active    (fence_active_reg),
        .partner_progress(partner_progress),
        .abort_request   (aborted_reg),
        .s_mbi_valid     (mbi_out_valid[0]),
        .s_mbi_ready     (mbi_out_ready[0]),
        .s_mbi_data      (mbi_out_data[0]),
        .s_mvs_valid     (mvs_valid),
        .s_mvs_ready     (mvs_ready),
        .s_mvs_data      (mvs_data),
        .s_mvs_kind      (mvs_kind),
        .s_mvs_last      (mvs_last),
        .m_job_valid     (job_valid),
        .m_job_ready     (job_ready),
        .m_job_pred      (job_pred),
        .m_job_entry1    (job_entry1),
        .m_job_mv1_x     (job_mv1_x),
        .m_job_mv1_y     (job_mv1_y),
        .m_pw_valid      (pw_valid),
        .m_pw_ready      (pw_ready),
        .m_pw_data       (pw_data),
        .m_col_arvalid   (m_col_arvalid),
        .m_col_arready   (m_col_arready),
        .m_col_araddr    (m_col_araddr),
        .m_col_arlen     (m_col_arlen),
        .m_col_arid      (m_col_arid),
        .m_col_rvalid    (m_col_rvalid),
        .m_col_rready    (m_col_rready),
        .m_col_rlast     (m_col_rlast),
        .m_col_rdata     (m_col_rdata),
        .m_col_rresp     (m_col_rresp),
        .m_col_rid       (m_col_rid),
        .col_axi_idle    (col_axi_idle),
        .col_axi_error   (col_axi_error),
        .col_stall_fence (col_stall_fence),
        .col_error       (col_error),
        .m_job_entry     (job_entry),
        .m_job_mv_x      (job_mv_x),
        .m_job_mv_y      (job_mv_y),
        .m_job_mb_x      (job_mb_x),
        .m_job_mb_y      (job_mb_y),
        .m_job_blk_x     (job_blk_x),
        .m_job_blk_y     (job_blk_y),
        .m_job_width     (job_width),
        .m_job_height    (job_height),
        .m_job_mb_last   (job_mb_last),
        .m_mvi_valid     (raw_mvi_valid),
        .m_mvi_ready     (raw_mvi_ready),
        .m_mvi_data      (raw_mvi_data),
        .m_mvi_quad      (raw_mvi_quad),
        .m_mvi_mb_last   (raw_mvi_mb_last),
        .m_mrec_valid    (mrec_valid),
        .m_mrec_ready    (mrec_ready),
        .m_mrec_data     (mrec_data),
        .m_mrec_mb_addr  (mrec_mb_addr),
        .m_mrec_beat     (mrec_beat),
        .m_mrec_last     (mrec_last)
    );

    // Motion information waits for deblocking, which follows the
    // reconstruction, so the MV unit is not held back by it.
    lv_deep_fifo #(
        .WIDTH(MVI_FIFO_W),
        .DEPTH(MVI_FIFO_DEPTH)
    ) u_mvi_fifo (
        .clk    (clk),
        .rst_n  (unit_rst_n),
        .s_valid(raw_mvi_valid),
        .s_ready(raw_mvi_ready),
        .s_data ({raw_mvi_data, raw_mvi_quad, raw_mvi_mb_last}),
        .m_valid(mvi_valid),
        .m_ready(mvi_ready),
        .m_data ({mvi_data, mvi_quad, mvi_mb_last})
    );

    // ------------------------------------------------------------------------
    // Reference fetch and inter prediction
    // ------------------------------------------------------------------------
    wire         rw_valid;
    wire         rw_ready;
    wire [  1:0] rw_pred;
    wire [255:0] rw_data0;
    wire [255:0] rw_data1;
    wire [  1:0] rw_rows;
    wire         rw_plane;
    wire         rw_first;
    wire         rw_last;
    wire         rw_mb_last;
    wire [  2:0] rw_frac0_x;
    wire [  2:0] rw_frac0_y;
    wire [  2:0] rw_frac1_x;
    wire [  2:0] rw_frac1_y;
    wire [  1:0] rw_blk_x;
    wire [  1:0] rw_blk_y;
    wire [  1:0] rw_width;
    wire         ref_axi_error;
    wire         ref_stall_fence;
    wire         ref_stall_read;

    lv_ref_fetch u_ref_fetch (
        .clk             (clk),
        .rst_n           (unit_rst_n),
        .pic_start       (start_go),
        .pic_width_mbs   (s_start_width_mbs),
        .pic_height_mbs  (s_start_height_mbs),
        .ref_base        (ref_base_reg),
        .ref_fenced      (ref_fenced_reg),
        .fence_active    (fence_active_reg),
        .partner_progress(partner_progress),
        .abort_request   (aborted_reg),
        .s_job_valid     (job_valid),
        .s_job_ready     (job_ready),
        .s_job_pred      (job_pred),
        .s_job_entry     (job_entry),
        .s_job_mv_x      (job_mv_x),
        .s_job_mv_y      (job_mv_y),
        .s_job_entry1    (job_entry1),
        .s_job_mv1_x     (job_mv1_x),
        .s_job_mv1_y     (job_mv1_y),
        .s_job_mb_x      (job_mb_x),
        .s_job_mb_y      (job_mb_y),
        .s_job_blk_x     (job_blk_x),
        .s_job_blk_y     (job_blk_y),
        .s_job_width     (job_width),
        .s_job_height    (job_height),
        .s_job_mb_last   (job_mb_last),
        .m_ref_arvalid   (m_ref_arvalid),
        .m_ref_arready   (m_ref_arready),
        .m_ref_araddr    (m_ref_araddr),
        .m_ref_arlen     (m_ref_arlen),
        .m_ref_arid      (m_ref_arid),
        .m_ref_artile    (m_ref_artile),
        .m_ref_rvalid    (m_ref_rvalid),
        .m_ref_rready    (m_ref_rready),
        .m_ref_rlast     (m_ref_rlast),
        .m_ref_rdata     (m_ref_rdata),
        .m_ref_rresp     (m_ref_rresp),
        .m_ref_rid       (m_ref_rid),
        .rw_valid        (rw_valid),
        .rw_ready        (rw_ready),
        .rw_pred         (rw_pred),
        .rw_data0        (rw_data0),
        .rw_data1        (rw_data1),
        .rw_rows         (rw_rows),
        .rw_plane        (rw_plane),
        .rw_first        (rw_first),
        .rw_last         (rw_last),
        .rw_mb_last      (rw_mb_last),
        .rw_frac0_x      (rw_frac0_x),
        .rw_frac0_y      (rw_frac0_y),
        .rw_frac1_x      (rw_frac1_x),
        .rw_frac1_y      (rw_frac1_y),
        .rw_blk_x        (rw_blk_x),
        .rw_blk_y        (rw_blk_y),
        .rw_width        (rw_width),
        .cur_mb_addr     (cur_mb_addr),
        .ref_ids_idle    (ref_ids_idle),
        .axi_error       (ref_axi_error),
        .stall_fence     (ref_stall_fence),
        .stall_read      (ref_stall_read)
    );

    wire                       pred_valid;
    wire                       pred_ready;
    wire [`LV_PRED_BEAT_W-1:0] pred_data;
    wire [ `LV_PRED_BLK_W-1:0] pred_blk;
    wire                       pred_mb_last;

    lv_inter u_inter (
        .clk         (clk),
        .rst_n       (unit_rst_n),
        .rw_valid    (rw_valid),
        .rw_ready    (rw_ready),
        .rw_rows     (rw_rows),
        .rw_pred     (rw_pred),
        .rw_data0    (rw_data0),
        .rw_data1    (rw_data1),
        .rw_plane    (rw_plane),
        .rw_first    (rw_first),
        .rw_last     (rw_last),
        .rw_mb_last  (rw_mb_last),
        .rw_frac0_x  (rw_frac0_x),
        .rw_frac0_y  (rw_frac0_y),
        .rw_frac1_x  (rw_frac1_x),
        .rw_frac1_y  (rw_frac1_y),
        .rw_blk_x    (rw_blk_x),
        .rw_blk_y    (rw_blk_y),
        .rw_width    (rw_width),
        .s_pw_valid  (pw_valid),
        .s_pw_ready  (pw_ready),
        .s_pw_data   (pw_data),
        .pred_valid  (pred_valid),
        .pred_ready  (pred_ready),
        .pred_data   (pred_data),
        .pred_blk    (pred_blk),
        .pred_mb_last(pred_mb_last)
    );

    // ------------------------------------------------------------------------
    // Residual, intra prediction and reconstruction
    // ------------------------------------------------------------------------
    wire                      res_valid;
    wire                      res_ready;
    wire [  16*`LV_RES_W-1:0] res_data;
    wire [`LV_PRED_BLK_W-1:0] res_blk;
    wire                      res_zero;
    wire                      res_pcm;
    wire                      res_mb_last;

    lv_iqit u_iqit (
        .clk            (clk),
        .rst_n          (unit_rst_n),
        .s_mbi_valid    (mbi_out_valid[1]),
        .s_mbi_ready    (mbi_out_ready[1]),
        .s_mbi_data     (mbi_out_data[1]),
        .s_coef_valid   (coef_valid),
        .s_coef_ready   (coef_ready),
        .s_coef_data    (coef_data),
        .s_coef_cat     (coef_cat),
        .s_coef_idx     (coef_idx),
        .s_coef_beat    (coef_beat),
        .s_coef_blk_last(coef_blk_last),
        .s_coef_mb_last (coef_mb_last),
        .sl_wr_valid    (sl_wr_valid),
        .sl_wr_index    (sl_wr_index),
        .sl_wr_data     (sl_wr_data),
        .sl_flat        (sl_flat),
        .m_res_valid    (res_valid),
        .m_res_ready    (res_ready),
        .m_res_data     (res_data),
        .m_res_blk      (res_blk),
        .m_res_zero     (res_zero),
        .m_res_pcm      (res_pcm),
        .m_res_mb_last  (res_mb_last)
    );

    wire                       rec_valid;
    wire                       rec_ready;
    wire [`LV_PRED_BEAT_W-1:0] rec_data;
    wire [ `LV_PRED_BLK_W-1:0] rec_blk;
    wire                       rec_mb_last;
    wire [      `LV_MBI_W-1:0] rec_mbi;

    lv_intra #(
        .MAX_WIDTH_MBS(MAX_WIDTH_MBS)
    ) u_intra (
        .clk           (clk),
        .rst_n         (unit_rst_n),
        .pic_width_mbs (width_reg),
        .s_mbi_valid   (mbi_out_valid[2]),
        .s_mbi_ready   (mbi_out_ready[2]),
        .s_mbi_data    (mbi_out_data[2]),
        .s_res_valid   (res_valid),
        .s_res_ready   (res_ready),
        .s_res_data    (res_data),
        .s_res_blk     (res_blk),
        .s_res_zero    (res_zero),
        .s_res_pcm     (res_pcm),
        .s_res_mb_last (res_mb_last),
        .s_pred_valid  (pred_valid),
        .s_pred_ready  (pred_ready),
        .s_pred_data   (pred_data),
        .s_pred_blk    (pred_blk),
        .s_pred_mb_last(pred_mb_last),
        .m_rec_valid   (rec_valid),
        .m_rec_ready   (rec_ready),
        .m_rec_data    (rec_data),
        .m_rec_blk     (rec_blk),
        .m_rec_mb_last (rec_mb_last),
        .m_rec_mbi     (rec_mbi)
    );

    // ------------------------------------------------------------------------
    // Lead probe
    // ------------------------------------------------------------------------
    // lead_mbs is the MB of the tag check less the MBs that left the intra
    // unit, zero while the pixel path is ahead (intra MBs make no request).
    reg  [`LV_MBADDR_W-1:0] pixel_mbs_reg;
    wire [`LV_MBADDR_W-1:0] lead_gap = cur_mb_addr - pixel_mbs_reg;
    // Read by the performance testbench only.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [`LV_MBADDR_W-1:0] lead_mbs = lead_gap[`LV_MBADDR_W-1] ? {`LV_MBADDR_W{1'b0}} : lead_gap;
    /* verilator lint_on UNUSEDSIGNAL */

    always @(posedge clk) begin
        if (!rst_n || start_go) begin
            pixel_mbs_reg <= {`LV_MBADDR_W{1'b0}};
        end else if (rec_valid && rec_ready && rec_mb_last) begin
            pixel_mbs_reg <= pixel_mbs_reg + 1'b1;
        end
    end

    // ------------------------------------------------------------------------
    // Deblocking and write-back
    // ------------------------------------------------------------------------
    wire                       tile_valid;
    wire                       tile_ready;
    wire [`LV_TILE_BEAT_W-1:0] tile_data;
    wire                       tile_plane;
    wire [      `LV_MBX_W-1:0] tile_x;
    wire [     `LV_TROW_W-1:0] tile_row;
    wire                       tile_half;
    wire                       tile_last;

    wire                       deblock_rec_ready;
    wire                       rows_room;

    assign rec_ready = deblock_rec_ready && rows_room;

    lv_deblock #(
        .MAX_WIDTH_MBS(MAX_WIDTH_MBS)
    ) u_deblock (
        .clk           (clk),
        .rst_n         (unit_rst_n),
        .pic_width_mbs (width_reg),
        .pic_height_mbs(height_reg),
        .s_rec_valid   (rec_valid && rows_room),
        .s_rec_ready   (deblock_rec_ready),
        .s_rec_data    (rec_data),
        .s_rec_blk     (rec_blk),
        .s_rec_mb_last (rec_mb_last),
        .s_rec_mbi     (rec_mbi),
        .s_mvi_valid   (mvi_valid),
        .s_mvi_ready   (mvi_ready),
        .s_mvi_data    (mvi_data),
        .s_mvi_quad    (mvi_quad),
        .s_mvi_mb_last (mvi_mb_last),
        .m_tile_valid  (tile_valid),
        .m_tile_ready  (tile_ready),
        .m_tile_data   (tile_data),
        .m_tile_plane  (tile_plane),
        .m_tile_x      (tile_x),
        .m_tile_row    (tile_row),
        .m_tile_half   (tile_half),
        .m_tile_last   (tile_last)
    );

    wire                   wb_done_valid;
    wire [`LV_FLAGS_W-1:0] wb_done_flags;
    // The engine's own abort state tells an aborted picture.
    /* verilator lint_off UNUSEDSIGNAL */
    wire                   wb_done_aborted;
    /* verilator lint_on UNUSEDSIGNAL */
    wire                   wb_mb_done;
    wire                   wb_fill_rows_valid;
    wire [  `LV_MBY_W-1:0] wb_fill_first_row;
    wire [  `LV_MBX_W-1:0] wb_fill_first_col;
    wire                   wb_abort = (state_reg == STATE_ABORT_FILL);
    wire                   wb_done_ready = !wb_done_reg;
    // Compressor backpressure on the write-back input, for the RWS lift
    wire                   copy_write_wait;

    lv_writeback #(
        .HAS_RC(HAS_RC)
    ) u_writeback (
        .clk               (clk),
        .rst_n             (rst_n),
        .s_start_valid     (start_go),
        .s_start_ready     (wb_start_ready),
        .s_start_base      (s_start_out_base),
        .s_start_width_mbs (s_start_width_mbs),
        .s_start_height_mbs(s_start_height_mbs),
        .s_start_rc        (s_start_compressed),
        .abort_request     (wb_abort),
        .s_tile_valid      (tile_valid),
        .s_tile_ready      (tile_ready),
        .s_tile_data       (tile_data),
        .s_tile_plane      (tile_plane),
        .s_tile_x          (tile_x),
        .s_tile_row        (tile_row),
        .s_tile_half       (tile_half),
        .s_tile_last       (tile_last),
        .s_mrec_valid      (mrec_valid),
        .s_mrec_ready      (mrec_ready),
        .s_mrec_data       (mrec_data),
        .s_mrec_mb_addr    (mrec_mb_addr),
        .s_mrec_beat       (mrec_beat),
        .s_mrec_last       (mrec_last),
        .m_wb_awvalid      (m_wb_awvalid),
        .m_wb_awready      (m_wb_awready),
        .m_wb_awaddr       (m_wb_awaddr),
        .m_wb_awlen        (m_wb_awlen),
        .m_wb_awid         (m_wb_awid),
        .m_wb_wvalid       (m_wb_wvalid),
        .m_wb_wready       (m_wb_wready),
        .m_wb_wdata        (m_wb_wdata),
        .m_wb_wstrb        (m_wb_wstrb),
        .m_wb_wlast        (m_wb_wlast),
        .m_wb_bvalid       (m_wb_bvalid),
        .m_wb_bready       (m_wb_bready),
        .m_wb_bresp        (m_wb_bresp),
        .m_wb_bid          (m_wb_bid),
        .m_rc_awvalid      (m_rc_awvalid),
        .m_rc_awready      (m_rc_awready),
        .m_rc_awaddr       (m_rc_awaddr),
        .m_rc_awlen        (m_rc_awlen),
        .m_rc_awid         (m_rc_awid),
        .m_rc_wvalid       (m_rc_wvalid),
        .m_rc_wready       (m_rc_wready),
        .m_rc_wdata        (m_rc_wdata),
        .m_rc_wstrb        (m_rc_wstrb),
        .m_rc_wlast        (m_rc_wlast),
        .m_rc_bvalid       (m_rc_bvalid),
        .m_rc_bready       (m_rc_bready),
        .m_rc_bresp        (m_rc_bresp),
        .m_rc_bid          (m_rc_bid),
        .progress          (progress),
        .fill_rows_valid   (wb_fill_rows_valid),
        .fill_first_row    (wb_fill_first_row),
        .fill_first_col    (wb_fill_first_col),
        .mb_done           (wb_mb_done),
        .m_done_valid      (wb_done_valid),
        .m_done_ready      (wb_done_ready),
        .m_done_flags      (wb_done_flags),
        .m_done_aborted    (wb_done_aborted),
        .stall_rc_write    (copy_write_wait)
    );

    assign mb_done = wb_mb_done;

    // ------------------------------------------------------------------------
    // Watchdog and stall reasons
    // ------------------------------------------------------------------------
    // Cycles waiting for records, on a fence or on RWS are not counted. Once
    // the ED has finished, a record wait can only be for records that were lost.
    wire busy = (state_reg == STATE_RUN);
    wire fence_wait = ref_stall_fence || col_stall_fence;
    wire waiting = (rec_starved && !ring_final) || fence_wait || rws_block;
    wire expired = busy && (cycles_reg >= wd_limit_reg);

    assign stall_rec   = busy && rec_starved;
    assign stall_fence = busy && fence_wait;
    wire pixel_write_wait = (m_wb_awvalid && !m_wb_awready) || (m_wb_wvalid && !m_wb_wready);

    assign stall_write = pixel_write_wait || copy_write_wait;
    assign stall_read = busy && ref_stall_read;

    // Any stall but the wait on its own reference reads lifts the partner's
    // RWS block.
    assign rws_other_stall = !busy || rec_starved || fence_wait || stall_write;

    // ------------------------------------------------------------------------
    // Sequencer
    // ------------------------------------------------------------------------
    // The reference port is idle once every read ID is back in the fetch's
    // pool, which also covers IDs parked behind the port.
    wire reads_idle = rec_axi_idle && ref_ids_idle && col_axi_idle;
    wire fill_request = (state_reg == STATE_ABORT_READS) && ref_ids_idle && col_axi_idle;
    wire rows_settled;

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg        <= STATE_IDLE;
            fence_active_reg <= 1'b0;
            aborted_reg      <= 1'b0;
            flush_reg        <= 1'b0;
            rec_done_reg     <= 1'b0;
            wb_done_reg      <= 1'b0;
            cycles_reg       <= {`LV_CYC_W{1'b0}};
            mb_count_reg     <= {`LV_MBADDR_W{1'b0}};
        end else begin
            flush_reg <= 1'b0;
            if (start_go) begin
                fence_active_reg <= s_start_fence_active;
            end else if (fence_clear) begin
                fence_active_reg <= 1'b0;
            end
            if (busy && !waiting) begin
                cycles_reg <= cycles_reg + 1'b1;
            end
            if (wb_mb_done) begin
                mb_count_reg <= mb_count_reg + 1'b1;
            end
            if (rec_pic_done) begin
                rec_done_reg <= 1'b1;
            end
            if (wb_done_valid && wb_done_ready) begin
                wb_done_reg <= 1'b1;
            end
            case (state_reg)
                STATE_IDLE: begin
                    if (start_go) begin
                        state_reg    <= STATE_RUN;
                        aborted_reg  <= 1'b0;
                        rec_done_reg <= 1'b0;
                        wb_done_reg  <= 1'b0;
                        cycles_reg   <= {`LV_CYC_W{1'b0}};
                        mb_count_reg <= {`LV_MBADDR_W{1'b0}};
                    end
                end
                STATE_RUN: begin
                    if (expired) begin
                        state_reg   <= STATE_ABORT_READS;
                        aborted_reg <= 1'b1;
                    end else if (rec_done_reg && wb_done_reg && reads_idle) begin
                        state_reg <= STATE_DONE;
                    end
                end
                STATE_ABORT_READS: begin
                    // Reference reads stop and every response is taken before
                    // the pipeline is cleared and the fill starts. The record
                    // reader goes on discarding up to the end of picture.
                    if (fill_request) begin
                        state_reg <= STATE_ABORT_FILL;
                        flush_reg <= 1'b1;
                    end
                end
                STATE_ABORT_FILL: begin
                    if (wb_done_reg) begin
                        state_reg <= STATE_FINISH;
                    end
                end
                STATE_FINISH: begin
                    if (reads_idle && rec_start_ready && rows_settled) begin
                        state_reg <= STATE_DONE;
                    end
                end
                STATE_DONE: begin
                    if (m_done_ready) begin
                        state_reg <= STATE_IDLE;
                    end
                end
                default: begin
                    state_reg <= STATE_IDLE;
                end
            endcase
        end
    end

    always @(posedge clk) begin
        if (start_go) begin
            tag_reg          <= s_start_tag;
            width_reg        <= s_start_width_mbs;
            height_reg       <= s_start_height_mbs;
            wd_limit_reg     <= s_start_wd_limit;
            conceal_ref_reg  <= s_start_conceal_ref;
            conceal_copy_reg <= start_conceal_copy;
        end
        if (wb_done_valid && wb_done_ready) begin
            wb_flags_reg <= wb_done_flags;
        end
    end

    // A gray tile from the decompressor marks the picture
    reg decomp_error_reg;
    always @(posedge clk) begin
        if (!rst_n || start_go) begin
            decomp_error_reg <= 1'b0;
        end else if (decomp_error) begin
            decomp_error_reg <= 1'b1;
        end
    end

    // ------------------------------------------------------------------------
    // Results
    // ------------------------------------------------------------------------
    wire [`LV_MBADDR_W-1:0] total_mbs = total_count(width_reg, height_reg);
    function [`LV_MBADDR_W-1:0] total_count;
        input [`LV_MBX_W-1:0] width;
        input [`LV_MBY_W-1:0] height;
        begin
            total_count = width * height;
        end
    endfunction

    // ------------------------------------------------------------------------
    // Rows of the abort fill
    // ------------------------------------------------------------------------
    // Every MB from the write-back's first incomplete one on counts as
    // filled, and every row that holds one is marked. The boundary is taken
    // from progress at the fill request, as whole rows, and replaced by the
    // write-back's own row and column once its fill begins, since rows may
    // still finish while it drains. A write-back that had finished the
    // picture before the abort fills nothing, and the row from progress
    // stands.
    wire [   `LV_MBY_W-1:0] fill_row;
    wire [`LV_MBADDR_W-1:0] rows_decoded;

    lv_engine_rows #(
        .MAX_WIDTH_MBS(MAX_WIDTH_MBS)
    ) u_rows (
        .clk            (clk),
        .rst_n          (rst_n),
        .start          (start_go),
        .start_width_mbs(s_start_width_mbs),
        .width_mbs      (width_reg),
        .mb_taken       (rec_valid && rec_ready && rec_mb_last),
        .mb_concealed   (rec_mbi[`LV_MBI_CONCEAL]),
        .room           (rows_room),
        .progress       (progress),
        .fill_sample    (fill_request),
        .fill_rows_valid(wb_fill_rows_valid),
        .fill_first_row (wb_fill_first_row),
        .fill_first_col (wb_fill_first_col),
        .fill_row       (fill_row),
        .decoded        (rows_decoded),
        .settled        (rows_settled)
    );

    reg [`LV_ERRMAP_W-1:0] abort_rows;
    integer row;
    always @(*) begin
        for (row = 0; row < `LV_ERRMAP_W; row = row + 1) begin
            abort_rows[row] = aborted_reg && (row[8:0] < height_reg) && (row[8:0] >= fill_row);
        end
    end

    // Counts of an aborted picture, taken once the follower has reached the
    // fill row
    reg [`LV_MBADDR_W-1:0] abort_decoded_reg;
    reg [`LV_MBADDR_W-1:0] abort_concealed_reg;
    always @(posedge clk) begin
        if (state_reg == STATE_FINISH) begin
            abort_decoded_reg   <= rows_decoded;
            abort_concealed_reg <= total_mbs - rows_decoded;
        end
    end

    wire [`LV_MBADDR_W-1:0] concealed = aborted_reg ? abort_concealed_reg : rec_concealed;

    // The concealment reference counts as used when the record reader left
    // an MB without its record.
    wire conceal_used = conceal_copy_reg && (aborted_reg ? (rec_decoded != total_mbs) :
        (rec_concealed != {`LV_MBADDR_W{1'b0}}));
    wire [`LV_MAX_DPB-1:0] referenced = rec_ref_used
        | (conceal_used ? ({{(`LV_MAX_DPB - 1) {1'b0}}, 1'b1} << conceal_ref_reg[`LV_DPB_W-1:0])
        : {`LV_MAX_DPB{1'b0}});

    reg [`LV_FLAGS_W-1:0] flags;
    always @(*) begin
        flags = rec_flags | wb_flags_reg;
        flags[`LV_ERRF_DECOMP] = flags[`LV_ERRF_DECOMP] || decomp_error_reg;
        flags[`LV_ERRF_AXI]        = rec_flags[`LV_ERRF_AXI] || wb_flags_reg[`LV_ERRF_AXI]
            || ref_axi_error || col_axi_error;
        flags[`LV_ERRF_COLOCATED] = col_error;
        flags[`LV_ERRF_WD_RE] = aborted_reg;
        flags[`LV_ERRF_REF_ERROR] = |(referenced & ref_error_reg);
    end

    assign m_done_valid = (state_reg == STATE_DONE);
    assign m_done_tag = tag_reg;
    assign m_done_result    = aborted_reg ? `LV_RESULT_TIMEOUT :
        ((concealed != {`LV_MBADDR_W{1'b0}}) ? `LV_RESULT_CONCEALED : `LV_RESULT_DECODED);
    assign m_done_flags = flags;
    assign m_done_decoded = aborted_reg ? abort_decoded_reg : (total_mbs - rec_concealed);
    assign m_done_concealed = concealed;
    assign m_done_cycles = cycles_reg;
    assign m_done_errmap = rec_errmap | abort_rows;

endmodule
