// ============================================================================
// lv_mvd.v : motion vector derivation, P and B
// ============================================================================
`include "lv_defs.vh"

// Waivers: only the fields that motion derivation needs are read from the MB
// information and the concealment entry, whose top bit only marks none.
/* verilator lint_off UNUSEDSIGNAL */
module lv_mvd #(
    parameter MAX_WIDTH_MBS = `LV_MAX_WIDTH_MBS
) (
    input wire clk,
    input wire rst_n,

    // Picture parameters
    input wire                     pic_start,
    input wire [    `LV_MBX_W-1:0] start_width_mbs,
    input wire [    `LV_MBY_W-1:0] start_height_mbs,
    input wire [    `LV_MBX_W-1:0] pic_width_mbs,
    input wire [`LV_DPB_CNT_W-1:0] conceal_ref,

    // Reference table and fence, for co-located reads
    input wire [`LV_MAX_DPB*`LV_ADDR_W-1:0] ref_base,
    input wire [           `LV_MAX_DPB-1:0] ref_present,
    input wire [           `LV_MAX_DPB-1:0] ref_fenced,
    input wire                              fence_active,
    input wire [            `LV_TROW_W-1:0] partner_progress,
    input wire                              abort_request,

    // MB information
    input  wire                 s_mbi_valid,
    output wire                 s_mbi_ready,
    input  wire [`LV_MBI_W-1:0] s_mbi_data,

    // Motion syntax
    input  wire                      s_mvs_valid,
    output wire                      s_mvs_ready,
    input  wire [`LV_REC_WORD_W-1:0] s_mvs_data,
    input  wire [               1:0] s_mvs_kind,
    input  wire                      s_mvs_last,

    // Partition motion to the reference fetch
    output wire                 m_job_valid,
    input  wire                 m_job_ready,
    output wire [          1:0] m_job_pred,
    output wire [`LV_DPB_W-1:0] m_job_entry,
    output wire [ `LV_MV_W-1:0] m_job_mv_x,
    output wire [ `LV_MV_W-1:0] m_job_mv_y,
    output wire [`LV_DPB_W-1:0] m_job_entry1,
    output wire [ `LV_MV_W-1:0] m_job_mv1_x,
    output wire [ `LV_MV_W-1:0] m_job_mv1_y,
    output wire [`LV_MBX_W-1:0] m_job_mb_x,
    output wire [`LV_MBY_W-1:0] m_job_mb_y,
    output wire [          1:0] m_job_blk_x,
    output wire [          1:0] m_job_blk_y,
    output wire [          1:0] m_job_width,
    output wire [          1:0] m_job_height,
    output wire                 m_job_mb_last,

    // Partition weights to the inter prediction
    output wire                m_pw_valid,
    input  wire                m_pw_ready,
    output wire [`LV_PW_W-1:0] m_pw_data,

    // Motion information to deblocking
    output wire                 m_mvi_valid,
    input  wire                 m_mvi_ready,
    output wire [`LV_MVI_W-1:0] m_mvi_data,
    output wire [          1:0] m_mvi_quad,
    output wire                 m_mvi_mb_last,

    // Motion records to the write-back
    output wire                    m_mrec_valid,
    input  wire                    m_mrec_ready,
    output wire [  `LV_MEM_DW-1:0] m_mrec_data,
    output wire [`LV_MBADDR_W-1:0] m_mrec_mb_addr,
    output wire [             1:0] m_mrec_beat,
    output wire                    m_mrec_last,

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

    // Status
    output wire col_axi_idle,
    output wire col_axi_error,
    output wire col_stall_fence,
    output reg  col_error
);
    /* verilator lint_on UNUSEDSIGNAL */
    // ------------------------------------------------------------------------
    // Constants
    // ------------------------------------------------------------------------
    localparam MV_W = `LV_MV_W;
    localparam VEC_W = 2 * MV_W;
    localparam SLICE_W = 16;
    // A block holds {list 1 {ref, vector}, list 0 {ref, vector}}.
    localparam LB = 6 + VEC_W;
    localparam BLOCK_W = 2 * LB;

    localparam PW_DEPTH = 8;

    // ------------------------------------------------------------------------
    // States
    // ------------------------------------------------------------------------
    localparam STATE_IDLE = 4'd0;
    localparam STATE_READ_FIRST = 4'd1;
    localparam STATE_LOADED = 4'd2;
    localparam STATE_GATHER = 4'd3;
    localparam STATE_SFETCH = 4'd4;
    localparam STATE_SCOMP = 4'd5;
    localparam STATE_COLWAIT = 4'd6;
    localparam STATE_DIRECT = 4'd7;
    localparam STATE_WALK = 4'd8;
    localparam STATE_FINISH = 4'd9;

    reg [3:0] state_reg;

    // ------------------------------------------------------------------------
    // Picture start
    // ------------------------------------------------------------------------
    // The start comes from the scheduler's handshake and fans out to every
    // picture reset, so it is registered at the boundary. The first MB of
    // the picture needs its records read first and comes far later.
    reg                 start_reg;
    reg [`LV_MBX_W-1:0] start_width_reg;
    reg [`LV_MBY_W-1:0] start_height_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            start_reg <= 1'b0;
        end else begin
            start_reg <= pic_start;
        end
    end

    always @(posedge clk) begin
        start_width_reg  <= start_width_mbs;
        start_height_reg <= start_height_mbs;
    end

    // ------------------------------------------------------------------------
    // Picture and slice tables
    // ------------------------------------------------------------------------
    wire idle_table_word = (state_reg == STATE_IDLE) && s_mvs_valid
        && ((s_mvs_kind == `LV_MVS_SLICE) || (s_mvs_kind == `LV_MVS_DPB));

    wire [`LV_MAX_DPB*`LV_POC_W-1:0] dpb_poc;
    wire [`LV_MAX_DPB-1:0] dpb_long;
    wire [`LV_POC_W-1:0] cur_poc;
    wire direct_8x8;
    wire slice_start;
    wire [1:0] slice_type;
    wire direct_spatial;
    wire [1:0] wmode;
    wire [2:0] luma_denom;
    wire [2:0] chroma_denom;
    wire [127:0] list0;
    wire [127:0] list1;
    wire [16*51-1:0] weights0;
    wire [16*51-1:0] weights1;
    wire [4:0] nref0;

    lv_mvd_tables u_tables (
        .clk           (clk),
        .rst_n         (rst_n),
        .word_valid    (idle_table_word),
        .word_kind     (s_mvs_kind),
        .word_data     (s_mvs_data),
        .word_last     (s_mvs_last),
        .dpb_poc       (dpb_poc),
        .dpb_long      (dpb_long),
        .cur_poc       (cur_poc),
        .direct_8x8    (direct_8x8),
        .slice_start   (slice_start),
        .slice_type    (slice_type),
        .direct_spatial(direct_spatial),
        .wmode         (wmode),
        .luma_denom    (luma_denom),
        .chroma_denom  (chroma_denom),
        .list0         (list0),
        .list1         (list1),
        .weights0      (weights0),
        .weights1      (weights1),
        .nref0         (nref0)
    );

    wire b_slice = (slice_type == `LV_SLICE_B);
    wire [`LV_DPB_W-1:0] col_entry = list1[3:0];

    // ------------------------------------------------------------------------
    // Current MB
    // ------------------------------------------------------------------------
    reg [`LV_MBADDR_W-1:0] mb_addr_reg;
    reg [`LV_MBX_W-1:0] mb_x_reg;
    reg [`LV_MBY_W-1:0] mb_y_reg;
    reg [`LV_KIND_W-1:0] mb_kind_reg;
    reg [1:0] mb_part_reg;
    reg mb_conceal_reg;
    reg [SLICE_W-1:0] mb_slice_reg;
    reg [15:0] mb_subs_reg;
    reg [39:0] mb_refs_reg;
    reg [1:0] mb_pred0_reg;
    reg [1:0] mb_pred1_reg;
    reg group_done_reg;

    wire                    mb_start = (state_reg == STATE_IDLE) && s_mvs_valid
        && (s_mvs_kind == `LV_MVS_MB) && s_mbi_valid;

    wire is_p = (mb_kind_reg == `LV_KIND_P) && !mb_conceal_reg;
    wire is_b = (mb_kind_reg == `LV_KIND_B) && !mb_conceal_reg;
    wire is_bdirect = ((mb_kind_reg == `LV_KIND_B_SKIP) || (mb_kind_reg == `LV_KIND_B_DIRECT))
        && !mb_conceal_reg;
    wire is_inter = is_p || is_b;
    wire is_skip = (mb_kind_reg == `LV_KIND_P_SKIP) && !mb_conceal_reg;
    wire is_copy = (mb_kind_reg == `LV_KIND_P_SKIP) && mb_conceal_reg;
    // B_Skip and B_Direct_16x16 walk as four direct sub-MBs, or as one 16x16
    // partition when all their blocks share their motion.
    wire dir_whole;
    wire split = (is_bdirect && !dir_whole) || (is_inter && (mb_part_reg == `LV_PART_8X8));

    always @(posedge clk) begin
        if (mb_start) begin
            mb_addr_reg    <= s_mbi_data[`LV_MBI_ADDR];
            mb_x_reg       <= s_mbi_data[`LV_MBI_X];
            mb_y_reg       <= s_mbi_data[`LV_MBI_Y];
            mb_kind_reg    <= s_mbi_data[`LV_MBI_KIND];
            mb_part_reg    <= s_mbi_data[`LV_MBI_PART];
            mb_conceal_reg <= s_mbi_data[`LV_MBI_CONCEAL];
            mb_slice_reg   <= s_mbi_data[`LV_MBI_SLICE];
            mb_subs_reg    <= s_mvs_data[63:48];
            mb_refs_reg    <= s_mvs_data[39:0];
            mb_pred0_reg   <= s_mvs_data[`LV_MVS_PRED0];
            mb_pred1_reg   <= s_mvs_data[`LV_MVS_PRED1];
        end
    end

    // ------------------------------------------------------------------------
    // Vector differences of the MB, read before the walk
    // ------------------------------------------------------------------------
    reg [VEC_W-1:0] mvd_mem[0:31];
    reg [3:0] mvd_word_reg;
    wire gather_state = (state_reg == STATE_READ_FIRST) || (state_reg == STATE_LOADED)
        || (state_reg == STATE_GATHER);
    wire gather_pop = gather_state && !group_done_reg && s_mvs_valid;

    always @(posedge clk) begin
        if (mb_start) begin
            mvd_word_reg <= 4'd0;
        end else if (gather_pop) begin
            mvd_word_reg <= mvd_word_reg + 1'b1;
            mvd_mem[{mvd_word_reg, 1'b0}] <= s_mvs_data[31:0];
            mvd_mem[{mvd_word_reg, 1'b1}] <= s_mvs_data[63:32];
        end
    end

    reg  [           4:0] l0_ptr_reg;
    reg  [           4:0] l1_ptr_reg;

    // ------------------------------------------------------------------------
    // Direct motion of the MB
    // ------------------------------------------------------------------------
    wire [16*BLOCK_W-1:0] dir_blocks;
    wire [           3:0] dir_uniform;

    // ------------------------------------------------------------------------
    // Partition walk
    // ------------------------------------------------------------------------
    reg  [           1:0] quad_reg;
    reg  [           1:0] sub_reg;
    wire                  spatial_fetch = (state_reg == STATE_SFETCH);
    wire                  finish_go;

    wire [           1:0] part_x;
    wire [           1:0] part_y;
    wire [           1:0] part_w;
    wire [           1:0] part_h;
    wire [           2:0] part_shape;
    wire [           1:0] part_pred;
    wire [           3:0] part_ref0;
    wire [           3:0] part_ref1;
    wire                  part_direct;
    wire                  last_sub;
    wire                  last_part;
    wire [           3:0] direct_quads;
    wire                  any_direct;
    wire [           4:0] l0_count;

    lv_mvd_part u_part (
        .is_p         (is_p),
        .is_b         (is_b),
        .is_bdirect   (is_bdirect),
        .split        (split),
        .spatial_fetch(spatial_fetch),
        .mb_part      (mb_part_reg),
        .mb_subs      (mb_subs_reg),
        .mb_refs      (mb_refs_reg),
        .mb_pred0     (mb_pred0_reg),
        .mb_pred1     (mb_pred1_reg),
        .quad         (quad_reg),
        .sub          (sub_reg),
        .dir_uniform  (dir_uniform),
        .part_x       (part_x),
        .part_y       (part_y),
        .part_w       (part_w),
        .part_h       (part_h),
        .part_shape   (part_shape),
        .part_pred    (part_pred),
        .part_ref0    (part_ref0),
        .part_ref1    (part_ref1),
        .part_direct  (part_direct),
        .last_sub     (last_sub),
        .last_part    (last_part),
        .direct_quads (direct_quads),
        .any_direct   (any_direct),
        .l0_count     (l0_count)
    );

    wire [3:0] part_index = {part_y, part_x};

    // ------------------------------------------------------------------------
    // Neighbour fetch
    // ------------------------------------------------------------------------
    wire [16*BLOCK_W-1:0] cur_flat;
    wire [15:0] decoded_reg;
    wire [BLOCK_W:0] fetch_a;
    wire [BLOCK_W:0] fetch_b;
    wire [BLOCK_W:0] fetch_c;
    wire [BLOCK_W:0] fetch_d;

    lv_mvd_nbr #(
        .MAX_WIDTH_MBS(MAX_WIDTH_MBS)
    ) u_nbr (
        .clk          (clk),
        .mb_start     (mb_start),
        .start_x      (s_mbi_data[`LV_MBI_X]),
        .read_first   (state_reg == STATE_READ_FIRST),
        .loaded       (state_reg == STATE_LOADED),
        .finish       (finish_go),
        .mb_x         (mb_x_reg),
        .mb_y         (mb_y_reg),
        .mb_slice     (mb_slice_reg),
        .pic_width_mbs(pic_width_mbs),
        .cur_flat     (cur_flat),
        .decoded      (decoded_reg),
        .part_x       (part_x),
        .part_y       (part_y),
        .part_w       (part_w),
        .fetch_a      (fetch_a),
        .fetch_b      (fetch_b),
        .fetch_c      (fetch_c),
        .fetch_d      (fetch_d)
    );

    // The walk fetches partition n+1 while partition n is computed, and n's
    // result is forwarded to any neighbour of n+1 that it covers.
    reg comp_valid_reg;
    reg fetched_all_reg;
    wire walk_state = (state_reg == STATE_WALK);
    wire job_in_ready;
    wire [3:0] pw_count;
    wire [2:0] pw_pending;
    wire pw_room = ({1'b0, pw_count} + {2'd0, pw_pending}) < (PW_DEPTH - 1);
    wire compute_go = walk_state && comp_valid_reg && job_in_ready && pw_room;
    wire fetch_state = walk_state && !fetched_all_reg;
    wire fetch_go = (fetch_state && (!comp_valid_reg || compute_go)) || spatial_fetch;

    wire uses0 = is_inter && !part_direct && part_pred[0];
    wire uses1 = is_inter && !part_direct && part_pred[1];

    wire [VEC_W-1:0] mvd0_next = uses0 ? mvd_mem[l0_ptr_reg] : {VEC_W{1'b0}};
    wire [VEC_W-1:0] mvd1_next = uses1 ? mvd_mem[l1_ptr_reg] : {VEC_W{1'b0}};

    // ------------------------------------------------------------------------
    // Partition datapath
    // ------------------------------------------------------------------------
    wire fetch_last_reg;
    wire [5:0] sref0_reg;
    wire [5:0] sref1_reg;
    wire [VEC_W-1:0] smv0_reg;
    wire [VEC_W-1:0] smv1_reg;

    lv_mvd_out #(
        .PW_DEPTH(PW_DEPTH)
    ) u_out (
        .clk           (clk),
        .rst_n         (rst_n),
        .mb_start      (mb_start),
        .is_p          (is_p),
        .is_skip       (is_skip),
        .is_copy       (is_copy),
        .conceal_ref   (conceal_ref),
        .mb_x          (mb_x_reg),
        .mb_y          (mb_y_reg),
        .fetch_go      (fetch_go),
        .compute_go    (compute_go),
        .scomp         (state_reg == STATE_SCOMP),
        .fetch_a       (fetch_a),
        .fetch_b       (fetch_b),
        .fetch_c       (fetch_c),
        .fetch_d       (fetch_d),
        .part_x        (part_x),
        .part_y        (part_y),
        .part_w        (part_w),
        .part_h        (part_h),
        .part_ref0     (part_ref0),
        .part_ref1     (part_ref1),
        .part_pred     (part_pred),
        .part_direct   (part_direct),
        .part_shape    (part_shape),
        .last_part     (last_part),
        .mvd0_next     (mvd0_next),
        .mvd1_next     (mvd1_next),
        .dir_block     (dir_blocks[BLOCK_W*part_index+:BLOCK_W]),
        .list0         (list0),
        .list1         (list1),
        .wmode         (wmode),
        .luma_denom    (luma_denom),
        .chroma_denom  (chroma_denom),
        .weights0      (weights0),
        .weights1      (weights1),
        .dpb_poc       (dpb_poc),
        .dpb_long      (dpb_long),
        .cur_poc       (cur_poc),
        .cur_flat      (cur_flat),
        .decoded_reg   (decoded_reg),
        .fetch_last_reg(fetch_last_reg),
        .sref0_reg     (sref0_reg),
        .sref1_reg     (sref1_reg),
        .smv0_reg      (smv0_reg),
        .smv1_reg      (smv1_reg),
        .job_in_ready  (job_in_ready),
        .pw_count      (pw_count),
        .pw_pending    (pw_pending),
        .m_job_valid   (m_job_valid),
        .m_job_ready   (m_job_ready),
        .m_job_pred    (m_job_pred),
        .m_job_entry   (m_job_entry),
        .m_job_mv_x    (m_job_mv_x),
        .m_job_mv_y    (m_job_mv_y),
        .m_job_entry1  (m_job_entry1),
        .m_job_mv1_x   (m_job_mv1_x),
        .m_job_mv1_y   (m_job_mv1_y),
        .m_job_mb_x    (m_job_mb_x),
        .m_job_mb_y    (m_job_mb_y),
        .m_job_blk_x   (m_job_blk_x),
        .m_job_blk_y   (m_job_blk_y),
        .m_job_width   (m_job_width),
        .m_job_height  (m_job_height),
        .m_job_mb_last (m_job_mb_last),
        .m_pw_valid    (m_pw_valid),
        .m_pw_ready    (m_pw_ready),
        .m_pw_data     (m_pw_data)
    );

    // ------------------------------------------------------------------------
    // Co-located records
    // ------------------------------------------------------------------------
    wire [4*168-1:0] col_quads_reg;
    wire col_ready;
    wire col_none_reg;
    wire col_fence_hold;

    lv_mvd_col u_col (
        .clk             (clk),
        .rst_n           (rst_n),
        .pic_start       (start_reg),
        .pic_width_mbs   (start_width_reg),
        .pic_height_mbs  (start_height_reg),
        .ref_base        (ref_base),
        .ref_present     (ref_present),
        .ref_fenced      (ref_fenced),
        .fence_active    (fence_active),
        .partner_progress(partner_progress),
        .abort_request   (abort_request),
        .slice_start     (slice_start),
        .b_slice         (b_slice),
        .entry           (col_entry),
        .mb_start        (mb_start),
        .start_addr      (s_mbi_data[`LV_MBI_ADDR]),
        .start_x         (s_mbi_data[`LV_MBI_X]),
        .start_y         (s_mbi_data[`LV_MBI_Y]),
        .mb_addr         (mb_addr_reg),
        .quads           (col_quads_reg),
        .ready           (col_ready),
        .none            (col_none_reg),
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
        .axi_idle        (col_axi_idle),
        .axi_error       (col_axi_error),
        .stall_fence     (col_fence_hold)
    );

    // The unit stalls on the fence when it waits for a record that the
    // fence holds back.
    assign col_stall_fence = col_fence_hold && !col_ready
        && ((state_reg == STATE_COLWAIT) || (state_reg == STATE_FINISH));

    // ------------------------------------------------------------------------
    // Direct derivation
    // ------------------------------------------------------------------------
    wire direct_busy;
    wire direct_map_error;
    wire direct_start = (state_reg == STATE_COLWAIT) && col_ready;

    lv_mvd_direct u_direct (
        .clk      (clk),
        .rst_n    (rst_n),
        .start    (direct_start),
        .busy     (direct_busy),
        .spatial  (direct_spatial),
        .quads    (direct_quads),
        .inference(direct_8x8),
        .sref0    (sref0_reg),
        .sref1    (sref1_reg),
        .smv0     (smv0_reg),
        .smv1     (smv1_reg),
        .col      (col_quads_reg),
        .nref0    (nref0),
        .list0    (list0),
        .col_entry(col_entry),
        .dpb_poc  (dpb_poc),
        .dpb_long (dpb_long),
        .cur_poc  (cur_poc),
        .blocks   (dir_blocks),
        .uniform  (dir_uniform),
        .whole    (dir_whole),
        .map_error(direct_map_error)
    );

    always @(posedge clk) begin
        if (!rst_n || start_reg) begin
            col_error <= 1'b0;
        end else if ((direct_start && col_none_reg) || ((state_reg == STATE_DIRECT)
                && !direct_busy && direct_map_error)) begin
            col_error <= 1'b1;
        end
    end

    // ------------------------------------------------------------------------
    // Walk control
    // ------------------------------------------------------------------------
    wire emit_free;
    wire has_parts = is_inter || is_skip || is_copy || is_bdirect;
    assign finish_go = (state_reg == STATE_FINISH) && emit_free && col_ready;
    wire gather_done = group_done_reg || (gather_pop && s_mvs_last);

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg      <= STATE_IDLE;
            quad_reg       <= 2'd0;
            sub_reg        <= 2'd0;
            group_done_reg <= 1'b0;
            l0_ptr_reg     <= 5'd0;
            l1_ptr_reg     <= 5'd0;
        end else begin
            if (gather_pop && s_mvs_last) begin
                group_done_reg <= 1'b1;
            end
            case (state_reg)
                STATE_IDLE: begin
                    if (mb_start) begin
                        state_reg      <= (s_mbi_data[`LV_MBI_X] == {`LV_MBX_W{1'b0}}) ?
                            STATE_READ_FIRST : STATE_LOADED;
                        quad_reg <= 2'd0;
                        sub_reg <= 2'd0;
                        group_done_reg <= s_mvs_last;
                    end
                end
                STATE_READ_FIRST: begin
                    state_reg <= STATE_LOADED;
                end
                STATE_LOADED: begin
                    state_reg  <= STATE_GATHER;
                    l0_ptr_reg <= 5'd0;
                    l1_ptr_reg <= is_p ? 5'd0 : l0_count;
                end
                STATE_GATHER: begin
                    if (gather_done) begin
                        if (!has_parts) begin
                            state_reg <= STATE_FINISH;
                        end else if (any_direct) begin
                            state_reg <= direct_spatial ? STATE_SFETCH : STATE_COLWAIT;
                        end else begin
                            state_reg <= STATE_WALK;
                        end
                    end
                end
                STATE_SFETCH: begin
                    state_reg <= STATE_SCOMP;
                end
                STATE_SCOMP: begin
                    state_reg <= STATE_COLWAIT;
                end
                STATE_COLWAIT: begin
                    if (col_ready) begin
                        state_reg <= STATE_DIRECT;
                    end
                end
                STATE_DIRECT: begin
                    if (!direct_busy) begin
                        state_reg <= STATE_WALK;
                    end
                end
                STATE_WALK: begin
                    if (compute_go && fetch_last_reg) begin
                        state_reg <= STATE_FINISH;
                    end
                end
                STATE_FINISH: begin
                    if (finish_go) begin
                        state_reg <= STATE_IDLE;
                    end
                end
                default: begin
                    state_reg <= STATE_IDLE;
                end
            endcase
            if (fetch_go && walk_state) begin
                if (uses0) begin
                    l0_ptr_reg <= l0_ptr_reg + 1'b1;
                end
                if (uses1) begin
                    l1_ptr_reg <= l1_ptr_reg + 1'b1;
                end
                if (last_sub) begin
                    sub_reg  <= 2'd0;
                    quad_reg <= quad_reg + 1'b1;
                end else begin
                    sub_reg <= sub_reg + 1'b1;
                end
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            comp_valid_reg  <= 1'b0;
            fetched_all_reg <= 1'b0;
        end else if (mb_start) begin
            comp_valid_reg  <= 1'b0;
            fetched_all_reg <= 1'b0;
        end else begin
            if (fetch_go && walk_state) begin
                comp_valid_reg  <= 1'b1;
                fetched_all_reg <= last_part;
            end else if (compute_go) begin
                comp_valid_reg <= 1'b0;
            end
        end
    end

    assign s_mbi_ready = mb_start;
    assign s_mvs_ready = idle_table_word || mb_start || gather_pop;

    // ------------------------------------------------------------------------
    // Motion information and record emission
    // ------------------------------------------------------------------------
    lv_mvd_emit u_emit (
        .clk           (clk),
        .rst_n         (rst_n),
        .load          (finish_go),
        .free          (emit_free),
        .mb_addr       (mb_addr_reg),
        .copy          (is_copy),
        .copy_entry    (conceal_ref[3:0]),
        .list0         (list0),
        .list1         (list1),
        .blocks        (cur_flat),
        .dpb_poc       (dpb_poc),
        .dpb_long      (dpb_long),
        .m_mvi_valid   (m_mvi_valid),
        .m_mvi_ready   (m_mvi_ready),
        .m_mvi_data    (m_mvi_data),
        .m_mvi_quad    (m_mvi_quad),
        .m_mvi_mb_last (m_mvi_mb_last),
        .m_mrec_valid  (m_mrec_valid),
        .m_mrec_ready  (m_mrec_ready),
        .m_mrec_data   (m_mrec_data),
        .m_mrec_mb_addr(m_mrec_mb_addr),
        .m_mrec_beat   (m_mrec_beat),
        .m_mrec_last   (m_mrec_last)
    );

endmodule
