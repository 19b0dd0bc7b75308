// ============================================================================
// lv_rec_emit.v : MB information, motion syntax and record sequencing
// ============================================================================
`include "lv_defs.vh"

// Whole record words arrive and only their fields are read.
/* verilator lint_off UNUSEDSIGNAL */
module lv_rec_emit (
    input wire clk,
    input wire rst_n,
    input wire conceal_copy,

    // Jobs from the record checker
    input  wire         s_job_valid,
    output wire         s_job_ready,
    input  wire [264:0] s_job_data,

    // Record buffer banks
    output wire [  3:0] bank_rd_en,
    output wire [ 27:0] bank_rd_row,
    input  wire [255:0] bank_rd_data,
    output wire         list_half,
    output wire [  4:0] list_ordinal,
    input  wire [`LV_BLK_ENTRY_W-1:0] list_entry,
    input  wire [`LV_BLK_ENTRY_W-1:0] list_next_entry,
    input  wire [3*`LV_BLK_ENTRY_W-1:0] list_heads0,
    input  wire [3*`LV_BLK_ENTRY_W-1:0] list_heads1,
    output wire         release_valid,
    output wire         release_half,
    output wire         pic_done,

    // MB information
    output wire                 m_mbi_valid,
    input  wire                 m_mbi_ready,
    output wire [`LV_MBI_W-1:0] m_mbi_data,

    // Coefficients
    output wire                       m_coef_valid,
    input  wire                       m_coef_ready,
    output wire [`LV_COEF_BEAT_W-1:0] m_coef_data,
    output wire [      `LV_CAT_W-1:0] m_coef_cat,
    output wire [                3:0] m_coef_idx,
    output wire [                2:0] m_coef_beat,
    output wire                       m_coef_blk_last,
    output wire                       m_coef_mb_last,

    // Motion syntax
    output wire                      m_mvs_valid,
    input  wire                      m_mvs_ready,
    output wire [`LV_REC_WORD_W-1:0] m_mvs_data,
    output wire [               1:0] m_mvs_kind,
    output wire                      m_mvs_last,

    // Scaling lists
    output wire                      sl_wr_valid,
    output wire [               4:0] sl_wr_index,
    output wire [`LV_REC_WORD_W-1:0] sl_wr_data,
    output wire                      sl_flat
);
    /* verilator lint_on UNUSEDSIGNAL */
    // ------------------------------------------------------------------------
    // Constants
    // ------------------------------------------------------------------------
    localparam WORD_W = `LV_REC_WORD_W;

    localparam JOB_PIC = 3'd0;
    localparam JOB_SLICE = 3'd1;
    localparam JOB_MB = 3'd2;
    localparam JOB_CONCEAL = 3'd3;
    localparam JOB_END = 3'd4;

    localparam STATE_IDLE = 4'd0;
    localparam STATE_DPB = 4'd1;
    localparam STATE_SCALING = 4'd2;
    localparam STATE_LISTS = 4'd3;
    localparam STATE_MB_HEAD = 4'd4;
    localparam STATE_MVD = 4'd5;
    localparam STATE_BLOCKS = 4'd6;
    localparam STATE_PCM = 4'd7;
    localparam STATE_DRAIN = 4'd8;
    localparam STATE_PIC_HEAD = 4'd9;
    localparam STATE_SLICE_HEAD = 4'd10;

    localparam CONCEAL_QP = 6'd26;
    localparam DC_MODE = 2'd2;

    // ------------------------------------------------------------------------
    // Job queue
    // ------------------------------------------------------------------------
    wire         job_valid;
    wire [264:0] job_data;
    wire [  2:0] job_count_unused;
    wire         take_job;

    lv_fifo #(
        .WIDTH(265),
        .DEPTH(4)
    ) u_jobs (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(s_job_valid),
        .s_ready(s_job_ready),
        .s_data (s_job_data),
        .m_valid(job_valid),
        .m_ready(take_job),
        .m_data (job_data),
        .count  (job_count_unused)
    );

    // ------------------------------------------------------------------------
    // Job registers
    // ------------------------------------------------------------------------
    reg  [          3:0] state_reg;
    reg  [          2:0] job_type_reg;
    reg                  job_half_reg;
    reg  [         16:0] job_addr_reg;
    reg  [`LV_MBX_W-1:0] job_x_reg;
    reg  [`LV_MBY_W-1:0] job_y_reg;
    reg  [         15:0] job_slice_reg;
    reg                  job_first_reg;
    reg                  job_last_reg;
    reg  [         15:0] job_nz_reg;
    // Only the MB fields of the header word are read.
    /* verilator lint_off UNUSEDSIGNAL */
    reg  [   WORD_W-1:0] job_word0_reg;
    /* verilator lint_on UNUSEDSIGNAL */
    // Bits 43:40 of word 1 are unused and carry the MB predictions onward.
    /* verilator lint_off UNUSEDSIGNAL */
    reg  [   WORD_W-1:0] job_word1_reg;
    /* verilator lint_on UNUSEDSIGNAL */
    reg  [   WORD_W-1:0] job_word2_reg;

    wire       [       2:0] in_type = job_data[264:262];
    wire       [WORD_W-1:0] in_word0 = job_data[191:128];

    // Picture and slice fields
    reg                     cip_reg;
    reg        [       4:0] cqp_offset_reg;
    reg        [       4:0] cqp_offset2_reg;
    reg                     flat_reg;
    reg        [       1:0] dbk_idc_reg;
    reg        [       3:0] alpha_reg;
    reg        [       3:0] beta_reg;

    assign sl_flat = flat_reg;

    // ------------------------------------------------------------------------
    // MB fields
    // ------------------------------------------------------------------------
    wire [5:0] nmvd = job_word0_reg[`LV_MB_NMVD];
    wire [8:0] length = job_word0_reg[`LV_REC_LEN];
    wire [8:0] mvd_end = 9'd3 + {4'd0, nmvd[5:1]} + {8'd0, nmvd[0]};
    wire       is_pcm = job_word0_reg[`LV_MB_KIND] == `LV_KIND_I_PCM;
    wire       mb_job = (job_type_reg == JOB_MB);
    wire       has_mvd = mb_job && (nmvd != 6'd0);
    wire       no_blocks = !mb_job || (length == mvd_end);

    // ------------------------------------------------------------------------
    // Coefficient unpack
    // ------------------------------------------------------------------------
    wire       unpack_start;
    wire       unpack_walking;
    wire       unpack_last;
    wire       unpack_idle;
    wire       unpack_read_go;
    wire [8:0] unpack_read_index;
    wire       pcm_go;
    wire       pcm_ready;
    reg  [8:0] pcm_count_reg;
    wire [WORD_W-1:0] word0;

    // An MB without vector differences or I_PCM samples starts its walk as
    // its job is taken.
    wire [5:0] in_nmvd = in_word0[`LV_MB_NMVD];
    wire early_start = take_job && ((in_type == JOB_CONCEAL) || ((in_type == JOB_MB)
        && (in_nmvd == 6'd0) && (in_word0[`LV_MB_KIND] != `LV_KIND_I_PCM)));
    wire early_none = (in_type == JOB_CONCEAL) || (in_word0[`LV_REC_LEN] == 9'd3);

    wire start_half = early_start ? job_data[261] : job_half_reg;

    lv_rec_unpack u_unpack (
        .clk            (clk),
        .rst_n          (rst_n),
        .start          (unpack_start),
        .start_half     (start_half),
        .start_heads    (start_half ? list_heads1 : list_heads0),
        .start_block    (early_start ? 9'd3 : mvd_end),
        .start_length   (early_start ? in_word0[`LV_REC_LEN] : length),
        .start_none     (early_start ? early_none : no_blocks),
        .walking        (unpack_walking),
        .last_issue     (unpack_last),
        .idle           (unpack_idle),
        .list_half      (list_half),
        .list_ordinal   (list_ordinal),
        .list_entry     (list_entry),
        .list_next      (list_next_entry),
        .read_go        (unpack_read_go),
        .read_index     (unpack_read_index),
        .bank_rd_data   (bank_rd_data),
        .pcm_go         (pcm_go),
        .pcm_word       (word0),
        .pcm_count      (pcm_count_reg),
        .pcm_ready      (pcm_ready),
        .m_coef_valid   (m_coef_valid),
        .m_coef_ready   (m_coef_ready),
        .m_coef_data    (m_coef_data),
        .m_coef_cat     (m_coef_cat),
        .m_coef_idx     (m_coef_idx),
        .m_coef_beat    (m_coef_beat),
        .m_coef_blk_last(m_coef_blk_last),
        .m_coef_mb_last (m_coef_mb_last)
    );

    // ------------------------------------------------------------------------
    // Record buffer window: four consecutive words from a word index
    // ------------------------------------------------------------------------
    reg [8:0] window_index_reg;
    reg window_valid_reg;
    wire [2:0] window_consume;
    wire window_start;
    wire [8:0] window_start_index;
    wire [8:0] window_index = window_start ? window_start_index :
        window_index_reg + {6'd0, window_consume};
    wire window_go = window_start || (window_consume != 3'd0);
    wire [8:0] read_index = unpack_read_go ? unpack_read_index : window_index;
    wire read_half = unpack_read_go ? list_half : (take_job ? job_data[261] : job_half_reg);

    reg [27:0] rows;
    reg [1:0] bank_offset;
    // Only the row bits of the word index address a bank.
    /* verilator lint_off UNUSEDSIGNAL */
    reg [8:0] bank_word;
    /* verilator lint_on UNUSEDSIGNAL */
    integer bank;
    always @(*) begin
        for (bank = 0; bank < 4; bank = bank + 1) begin
            bank_offset = bank[1:0] - read_index[1:0];
            bank_word = read_index + {7'd0, bank_offset};
            rows[7*bank+:7] = {read_half, bank_word[7:2]};
        end
    end
    assign bank_rd_en  = {4{window_go || unpack_read_go}};
    assign bank_rd_row = rows;

    always @(posedge clk) begin
        if (!rst_n) begin
            window_valid_reg <= 1'b0;
            window_index_reg <= 9'd0;
        end else if (unpack_read_go) begin
            window_valid_reg <= 1'b0;
        end else if (window_go) begin
            window_valid_reg <= 1'b1;
            window_index_reg <= window_index;
        end else if (state_reg == STATE_IDLE) begin
            window_valid_reg <= 1'b0;
        end
    end

    wire [1:0] word0_bank = window_index_reg[1:0];
    assign word0 = bank_rd_data[WORD_W*word0_bank+:WORD_W];

    // ------------------------------------------------------------------------
    // Output registers
    // ------------------------------------------------------------------------
    reg                  mbi_valid_reg;
    reg  [`LV_MBI_W-1:0] mbi_data_reg;
    reg                  mvs_valid_reg;
    reg  [   WORD_W-1:0] mvs_data_reg;
    reg  [          1:0] mvs_kind_reg;
    reg                  mvs_last_reg;
    reg                  sl_valid_reg;
    reg  [          4:0] sl_index_reg;
    reg  [   WORD_W-1:0] sl_data_reg;

    wire                 mbi_free = !mbi_valid_reg || m_mbi_ready;
    wire                 mvs_free = !mvs_valid_reg || m_mvs_ready;

    // ------------------------------------------------------------------------
    // Sequencer
    // ------------------------------------------------------------------------
    wire dpb_go = (state_reg == STATE_DPB) && window_valid_reg && mvs_free;
    wire scaling_go = (state_reg == STATE_SCALING) && window_valid_reg;
    wire lists_go = (state_reg == STATE_LISTS) && window_valid_reg && mvs_free;
    wire mvd_go = (state_reg == STATE_MVD) && window_valid_reg && mvs_free;
    assign pcm_go = (state_reg == STATE_PCM) && window_valid_reg && pcm_ready;
    wire mb_head_go = (state_reg == STATE_MB_HEAD) && mbi_free && mvs_free;
    wire mvd_last = mvd_go && (window_index_reg + 1'b1 == mvd_end);

    // The next MB job is taken in the cycle of the last block read, so the
    // reads go on without a gap. Picture and slice jobs read the buffer at
    // once and wait for the walk to end.
    wire walk_over = !unpack_walking || unpack_last;
    wire mb_done = walk_over && ((state_reg == STATE_BLOCKS) || ((state_reg == STATE_MB_HEAD)
        && mb_head_go && !has_mvd && !(mb_job && is_pcm)));
    wire in_mb = (in_type == JOB_MB) || (in_type == JOB_CONCEAL);
    assign take_job = job_valid && ((state_reg == STATE_IDLE) || (mb_done && in_mb));

    assign window_consume = (dpb_go || scaling_go || lists_go || mvd_go || pcm_go) ? 3'd1 : 3'd0;

    // After the last difference the blocks or the empty beat go to the
    // unpack, and I_PCM words follow in the window.
    assign unpack_start = early_start || (mvd_last && !is_pcm);

    reg       start_read;
    reg [8:0] start_index;
    assign window_start       = start_read;
    assign window_start_index = start_index;

    reg release_pulse;
    reg release_half_reg;
    reg done_pulse;
    assign release_valid = release_pulse;
    assign release_half  = release_half_reg;
    assign pic_done      = done_pulse;

    always @(*) begin
        start_read  = 1'b0;
        start_index = 9'd0;
        if (take_job && ((in_type == JOB_PIC) || (in_type == JOB_SLICE))) begin
            start_read  = 1'b1;
            start_index = 9'd1;
        end else if (mb_head_go && (has_mvd || (mb_job && is_pcm))) begin
            start_read  = 1'b1;
            start_index = has_mvd ? 9'd3 : mvd_end;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg       <= STATE_IDLE;
            release_pulse   <= 1'b0;
            done_pulse      <= 1'b0;
            cip_reg         <= 1'b0;
            cqp_offset_reg  <= 5'd0;
            cqp_offset2_reg <= 5'd0;
            flat_reg        <= 1'b1;
        end else begin
            release_pulse <= 1'b0;
            done_pulse    <= 1'b0;
            case (state_reg)
                STATE_PIC_HEAD: begin
                    if (mvs_free) begin
                        state_reg <= STATE_DPB;
                    end
                end
                STATE_SLICE_HEAD: begin
                    if (mvs_free) begin
                        state_reg <= STATE_LISTS;
                    end
                end
                STATE_DPB: begin
                    if (dpb_go && (window_index_reg == 9'd17)) begin
                        state_reg <= STATE_SCALING;
                    end
                end
                STATE_SCALING: begin
                    if (scaling_go && (window_index_reg == 9'd45)) begin
                        state_reg     <= STATE_IDLE;
                        release_pulse <= 1'b1;
                    end
                end
                STATE_LISTS: begin
                    if (lists_go && (window_index_reg + 1'b1 == length)) begin
                        state_reg     <= STATE_IDLE;
                        release_pulse <= 1'b1;
                    end
                end
                STATE_MB_HEAD: begin
                    if (mb_head_go) begin
                        pcm_count_reg <= 9'd0;
                        if (has_mvd) begin
                            state_reg <= STATE_MVD;
                        end else if (mb_job && is_pcm) begin
                            state_reg <= STATE_PCM;
                        end else if (mb_done) begin
                            state_reg     <= STATE_IDLE;
                            release_pulse <= mb_job;
                        end else begin
                            state_reg <= STATE_BLOCKS;
                        end
                    end
                end
                STATE_MVD: begin
                    if (mvd_last) begin
                        state_reg <= is_pcm ? STATE_PCM : STATE_BLOCKS;
                    end
                end
                STATE_BLOCKS: begin
                    if (mb_done) begin
                        state_reg     <= STATE_IDLE;
                        release_pulse <= mb_job;
                    end
                end
                STATE_PCM: begin
                    if (pcm_go) begin
                        pcm_count_reg <= pcm_count_reg + 1'b1;
                        if (pcm_count_reg == 9'd47) begin
                            state_reg     <= STATE_IDLE;
                            release_pulse <= 1'b1;
                        end
                    end
                end
                STATE_DRAIN: begin
                    // The end of picture waits for the last dense block and
                    // every output register.
                    if (unpack_idle && !mbi_valid_reg && !mvs_valid_reg) begin
                        state_reg  <= STATE_IDLE;
                        done_pulse <= 1'b1;
                    end
                end
                default: begin
                    state_reg <= STATE_IDLE;
                end
            endcase

            // Next job, from idle or at the last block read
            if (take_job) begin
                case (in_type)
                    JOB_PIC:   state_reg <= STATE_PIC_HEAD;
                    JOB_SLICE: state_reg <= STATE_SLICE_HEAD;
                    JOB_END:   state_reg <= STATE_DRAIN;
                    default:   state_reg <= STATE_MB_HEAD;
                endcase
                // The picture fields hold from a picture's record to its
                // end, so a picture whose record was not stored has the
                // defaults rather than the fields of the picture before it.
                if (in_type == JOB_PIC) begin
                    cip_reg         <= in_word0[`LV_PIC_CIP];
                    cqp_offset_reg  <= in_word0[`LV_PIC_CQP_OFFSET];
                    cqp_offset2_reg <= in_word0[`LV_PIC_CQP_OFFSET2];
                    flat_reg        <= !in_word0[`LV_PIC_SCALING];
                end else if (in_type == JOB_END) begin
                    cip_reg         <= 1'b0;
                    cqp_offset_reg  <= 5'd0;
                    cqp_offset2_reg <= 5'd0;
                    flat_reg        <= 1'b1;
                end
                if (in_type == JOB_SLICE) begin
                    dbk_idc_reg <= in_word0[`LV_SLC_DBK_IDC];
                    alpha_reg   <= in_word0[`LV_SLC_ALPHA];
                    beta_reg    <= in_word0[`LV_SLC_BETA];
                end
            end
        end
    end

    always @(posedge clk) begin
        if (take_job) begin
            job_type_reg  <= in_type;
            job_half_reg  <= job_data[261];
            job_addr_reg  <= job_data[260:244];
            job_x_reg     <= job_data[243:235];
            job_y_reg     <= job_data[234:226];
            job_slice_reg <= job_data[225:210];
            job_first_reg <= job_data[209];
            job_last_reg  <= job_data[208];
            job_nz_reg    <= job_data[207:192];
            job_word0_reg <= in_word0;
            job_word1_reg <= job_data[127:64];
            job_word2_reg <= job_data[63:0];
        end
        // The half in use is released a cycle after its last read.
        release_half_reg <= job_half_reg;
    end

    // ------------------------------------------------------------------------
    // MB information
    // ------------------------------------------------------------------------
    reg [`LV_MBI_W-1:0] mbi_next;
    always @(*) begin
        mbi_next                      = {`LV_MBI_W{1'b0}};
        mbi_next[`LV_MBI_ADDR]        = job_addr_reg;
        mbi_next[`LV_MBI_X]           = job_x_reg;
        mbi_next[`LV_MBI_Y]           = job_y_reg;
        mbi_next[`LV_MBI_CIP]         = cip_reg;
        mbi_next[`LV_MBI_SLICE]       = job_slice_reg;
        mbi_next[`LV_MBI_CQP_OFFSET]  = cqp_offset_reg;
        mbi_next[`LV_MBI_CQP_OFFSET2] = cqp_offset2_reg;
        mbi_next[`LV_MBI_FIRST]       = job_first_reg;
        mbi_next[`LV_MBI_LAST]        = job_last_reg;
        if (job_type_reg == JOB_CONCEAL) begin
            mbi_next[`LV_MBI_KIND]     = conceal_copy ? `LV_KIND_P_SKIP : `LV_KIND_I_16X16;
            mbi_next[`LV_MBI_I16_MODE] = DC_MODE;
            mbi_next[`LV_MBI_QP]       = CONCEAL_QP;
            mbi_next[`LV_MBI_DBK_IDC]  = 2'd1;
            mbi_next[`LV_MBI_CONCEAL]  = 1'b1;
        end else begin
            mbi_next[`LV_MBI_KIND]        = job_word0_reg[`LV_MB_KIND];
            mbi_next[`LV_MBI_T8X8]        = job_word0_reg[`LV_MB_T8X8];
            mbi_next[`LV_MBI_CBP_LUMA]    = job_word0_reg[`LV_MB_CBP_LUMA];
            mbi_next[`LV_MBI_CBP_CHROMA]  = job_word0_reg[`LV_MB_CBP_CHROMA];
            mbi_next[`LV_MBI_QP]          = job_word0_reg[`LV_MB_QP];
            mbi_next[`LV_MBI_I16_MODE]    = job_word0_reg[`LV_MB_I16_MODE];
            mbi_next[`LV_MBI_CHROMA_MODE] = job_word0_reg[`LV_MB_CHROMA_MODE];
            mbi_next[`LV_MBI_INTRA_MODES] = job_word2_reg;
            mbi_next[`LV_MBI_DBK_IDC]     = dbk_idc_reg;
            mbi_next[`LV_MBI_ALPHA]       = alpha_reg;
            mbi_next[`LV_MBI_BETA]        = beta_reg;
            mbi_next[`LV_MBI_NZ_LUMA]     = job_nz_reg;
            mbi_next[`LV_MBI_PART]        = job_word0_reg[`LV_MB_PART];
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            mbi_valid_reg <= 1'b0;
        end else if (mb_head_go) begin
            mbi_valid_reg <= 1'b1;
        end else if (m_mbi_ready) begin
            mbi_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (mb_head_go) begin
            mbi_data_reg <= mbi_next;
        end
    end

    // ------------------------------------------------------------------------
    // Motion syntax and scaling lists
    // ------------------------------------------------------------------------
    wire group_head_go = ((state_reg == STATE_PIC_HEAD) || (state_reg == STATE_SLICE_HEAD))
        && mvs_free;
    wire mvs_load = dpb_go || lists_go || mvd_go || mb_head_go || group_head_go;

    always @(posedge clk) begin
        if (!rst_n) begin
            mvs_valid_reg <= 1'b0;
            sl_valid_reg  <= 1'b0;
        end else begin
            if (mvs_load) begin
                mvs_valid_reg <= 1'b1;
            end else if (m_mvs_ready) begin
                mvs_valid_reg <= 1'b0;
            end
            sl_valid_reg <= scaling_go;
        end
    end

    always @(posedge clk) begin
        if (mvs_load) begin
            if (group_head_go) begin
                // A picture or slice group starts with the record's word 0.
                mvs_data_reg <= job_word0_reg;
                mvs_kind_reg <= (state_reg == STATE_PIC_HEAD) ? `LV_MVS_DPB : `LV_MVS_SLICE;
                mvs_last_reg <= 1'b0;
            end else if (mb_head_go) begin
                mvs_data_reg <= (job_type_reg == JOB_CONCEAL) ? {WORD_W{1'b0}} : {
                    job_word1_reg[63:44],
                    job_word0_reg[`LV_MB_PRED0],
                    job_word0_reg[`LV_MB_PRED1],
                    job_word1_reg[39:0]
                };
                mvs_kind_reg <= `LV_MVS_MB;
                mvs_last_reg <= !has_mvd;
            end else begin
                mvs_data_reg <= word0;
                if (dpb_go) begin
                    mvs_kind_reg <= `LV_MVS_DPB;
                    mvs_last_reg <= (window_index_reg == 9'd17);
                end else if (lists_go) begin
                    mvs_kind_reg <= `LV_MVS_SLICE;
                    mvs_last_reg <= (window_index_reg + 1'b1 == length);
                end else begin
                    mvs_kind_reg <= `LV_MVS_MVD;
                    mvs_last_reg <= mvd_last;
                end
            end
        end
        if (scaling_go) begin
            sl_index_reg <= window_index_reg[4:0] - 5'd18;
            sl_data_reg  <= word0;
        end
    end

    assign m_mbi_valid = mbi_valid_reg;
    assign m_mbi_data  = mbi_data_reg;
    assign m_mvs_valid = mvs_valid_reg;
    assign m_mvs_data  = mvs_data_reg;
    assign m_mvs_kind  = mvs_kind_reg;
    assign m_mvs_last  = mvs_last_reg;
    assign sl_wr_valid = sl_valid_reg;
    assign sl_wr_index = sl_index_reg;
    assign sl_wr_data  = sl_data_reg;

endmodule
