// ============================================================================
// lv_slice_hdr.v : slice header parser and slice record
// ============================================================================
`include "lv_defs.vh"

module lv_slice_hdr (
    input wire clk,
    input wire rst_n,

    // Picture parameters from the descriptor
    input wire [ `LV_MBADDR_W-1:0] pic_mbs,
    // Whole descriptor words come in, and only the header fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [  `LV_FLAGS_W-1:0] pic_flags,
    input wire [             31:0] pic_sps,
    input wire [             31:0] pic_pps,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [    `LV_POC_W-1:0] pic_poc,
    input wire [             15:0] pic_frame_num,
    input wire [`LV_DPB_CNT_W-1:0] pic_num_dpb,
    input wire                     desc_beat_valid,
    input wire [              4:0] desc_beat_index,
    input wire [   `LV_MEM_DW-1:0] desc_beat_data,
    input wire                     list_init,

    // Slice control
    input  wire                    hdr_start,
    input  wire [`LV_MBADDR_W-1:0] min_first_mb,
    output wire                    hdr_done,
    output wire                    hdr_error,
    output wire [ `LV_FLAGS_W-1:0] hdr_code,

    // Bit window
    input  wire        bw_valid,
    // Every field is at most 32 bits, so the lower half is never read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [63:0] bw_bits,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        bw_overrun,
    input  wire [ 2:0] bw_bit_phase,
    input  wire [ 4:0] bw_nal_type,
    input  wire [ 1:0] bw_nal_ref_idc,
    output wire [ 5:0] bw_consume,

    // Slice and error records
    output wire                      m_rw_valid,
    input  wire                      m_rw_ready,
    output wire [`LV_REC_WORD_W-1:0] m_rw_data,
    output wire                      m_rw_last,

    // Slice-data parser start
    output wire                    sd_start,
    output wire [             1:0] sd_slice_type,
    output wire [`LV_MBADDR_W-1:0] sd_first_mb,
    output wire [    `LV_QP_W-1:0] sd_slice_qp,
    output wire [             1:0] sd_cabac_init_idc,
    output wire [`LV_REFIDX_W-1:0] sd_nref0,
    output wire [`LV_REFIDX_W-1:0] sd_nref1,
    output wire                    sd_direct_spatial
);

    // ------------------------------------------------------------------------
    // States
    // ------------------------------------------------------------------------
    // verilator lint_off UNUSEDPARAM
    `include "lv_slice_hdr_states.vh"
    // verilator lint_on UNUSEDPARAM

    localparam [4:0] NAL_IDR = 5'd5;

    // ------------------------------------------------------------------------
    // Picture parameters
    // ------------------------------------------------------------------------
    wire pic_cabac = pic_flags[`LV_DF_CABAC];
    wire dbk_ctrl = pic_flags[`LV_DF_DBK_CTRL];
    wire red_present = pic_flags[`LV_DF_REDUNDANT_CNT];
    wire wp_flag = pic_flags[`LV_DF_WP_FLAG];
    wire [1:0] wbipred = pic_flags[`LV_DF_WBIPRED];
    wire bottom_present = pic_flags[`LV_DF_BOTTOM_POC];
    wire delta_zero = pic_flags[`LV_DF_DELTA_POC_ZERO];
    wire frame_mbs_only = pic_flags[`LV_DF_FRAME_MBS_ONLY];
    // Both log2 fields hold the syntax value minus 4
    wire [4:0] log2_fn = {1'b0, pic_sps[`LV_DS_LOG2_FN]} + 5'd4;
    wire [4:0] log2_poc = {1'b0, pic_sps[`LV_DS_LOG2_POC]} + 5'd4;
    wire [1:0] poc_type = pic_sps[`LV_DS_POC_TYPE];
    wire [4:0] nal_type = pic_sps[`LV_DS_NAL_TYPE];
    wire [7:0] pps_id = pic_pps[`LV_DP_PPS_ID];
    wire [4:0] pps_nref0 = pic_pps[`LV_DP_NREF0];
    wire [4:0] pps_nref1 = pic_pps[`LV_DP_NREF1];
    wire [5:0] init_qp = pic_pps[`LV_DP_INIT_QP];

    // ------------------------------------------------------------------------
    // Slice registers
    // ------------------------------------------------------------------------
    reg [5:0] state_reg;
    reg act_reg;
    reg long_reg;
    reg [4:0] lead_reg;
    reg [31:0] value_reg;
    reg [2:0] align_count_reg;
    reg [`LV_MBADDR_W-1:0] first_mb_reg;
    reg [1:0] slice_type_reg;
    reg direct_reg;
    reg [4:0] nref0_reg;
    reg [4:0] nref1_reg;
    reg mod_list_reg;
    reg [1:0] mod_idc_reg;
    reg [2:0] luma_denom_reg;
    reg [2:0] chroma_denom_reg;
    reg wt_list_reg;
    reg [4:0] wt_index_reg;
    reg wt_cr_reg;
    reg [50:0] wt_word_reg;
    reg [2:0] mmco_reg;
    reg [1:0] cabac_init_reg;
    reg [5:0] qp_reg;
    reg [1:0] dbk_idc_reg;
    reg [3:0] alpha_reg;
    reg [3:0] beta_reg;
    reg [`LV_FLAGS_W-1:0] code_reg;
    reg held_reg;
    reg [`LV_FLAGS_W-1:0] held_code_reg;

    wire is_p = (slice_type_reg == `LV_SLICE_P);
    wire is_b = (slice_type_reg == `LV_SLICE_B);
    wire is_i = (slice_type_reg == `LV_SLICE_I);
    wire explicit = (is_p && wp_flag) || (is_b && wbipred == 2'd1);
    wire implicit = is_b && (wbipred == 2'd2);
    wire [ 1:0] wmode = explicit ? `LV_WMODE_EXPLICIT : implicit ? `LV_WMODE_IMPLICIT :
        `LV_WMODE_DEFAULT;

    // ------------------------------------------------------------------------
    // Field decode from the window head
    // ------------------------------------------------------------------------
    wire [2:0] align_bits;
    wire [4:0] long_lead;
    wire decode_done;
    wire decode_long;
    wire decode_bad;
    wire [31:0] decode_value;

    lv_slice_field u_field (
        .state_reg   (state_reg),
        .log2_fn     (log2_fn),
        .log2_poc    (log2_poc),
        .bw_bit_phase(bw_bit_phase),
        .head        (bw_bits[63:32]),
        .bw_valid    (bw_valid),
        .act_reg     (act_reg),
        .long_reg    (long_reg),
        .lead_reg    (lead_reg),
        .align_bits  (align_bits),
        .long_lead   (long_lead),
        .consume     (bw_consume),
        .decode_done (decode_done),
        .decode_long (decode_long),
        .decode_bad  (decode_bad),
        .decode_value(decode_value)
    );

    // Signed value of the registered code number
    wire [31:0] half = {1'b0, value_reg[31:1]};
    wire signed [32:0] se_value = value_reg[0] ? $signed(
        {1'b0, half + 32'd1}
    ) : -$signed(
        {1'b0, half}
    );
    wire se_byte = (se_value >= -33'sd128) && (se_value <= 33'sd127);
    wire se_dbk = (se_value >= -33'sd6) && (se_value <= 33'sd6);
    wire signed [33:0] qp_sum = $signed({28'd0, init_qp}) + se_value;
    wire ue_small = (value_reg[31:16] == 16'd0);

    // ------------------------------------------------------------------------
    // Reference lists
    // ------------------------------------------------------------------------
    wire lists_ready;
    reg list_load;
    reg mod_list_start;
    reg mod_req;
    wire mod_done;
    wire mod_error;
    wire list0_empty;
    wire list1_empty;
    wire [127:0] list0;
    wire [127:0] list1;

    lv_ref_list u_ref_list (
        .clk               (clk),
        .rst_n             (rst_n),
        .desc_beat_valid   (desc_beat_valid),
        .desc_beat_index   (desc_beat_index),
        .desc_beat_data    (desc_beat_data),
        .num_dpb           (pic_num_dpb),
        .cur_poc           (pic_poc),
        .cur_frame_num     (pic_frame_num),
        .log2_max_frame_num(log2_fn),
        .init_start        (list_init),
        .init_done         (lists_ready),
        .load              (list_load),
        .load_b            (is_b),
        .nref0             (nref0_reg),
        .nref1             (nref1_reg),
        .mod_list_start    (mod_list_start),
        .mod_list          (mod_list_reg),
        .mod_req           (mod_req),
        .mod_idc           (mod_idc_reg),
        .mod_value         (value_reg),
        .mod_done          (mod_done),
        .mod_error         (mod_error),
        .list0_empty       (list0_empty),
        .list1_empty       (list1_empty),
        .list0             (list0),
        .list1             (list1)
    );

    // ------------------------------------------------------------------------
    // Next states shared by several fields
    // ------------------------------------------------------------------------
    wire [5:0] st_after_dbk = pic_cabac ? S_ALIGN : S_CHECK;
    wire [5:0] st_after_marking = (pic_cabac && !is_i) ? S_CABAC_INIT : S_QP;
    wire [5:0] st_marking = (bw_nal_ref_idc == 2'd0) ? st_after_marking :
        (bw_nal_type == NAL_IDR) ? S_MARK_IDR : S_MARK_ADAPT;
    wire [5:0] st_after_lists = explicit ? S_WT_LDENOM : st_marking;
    wire [5:0] st_after_red = is_b ? S_DIRECT : is_p ? S_OVERRIDE : st_marking;
    wire [5:0] st_after_poc = red_present ? S_REDUNDANT : is_b ? S_DIRECT : is_p ? S_OVERRIDE :
        st_marking;
    wire [5:0] st_after_idr = (poc_type == 2'd0) ? S_POC_LSB :
        (poc_type == 2'd1 && !delta_zero) ? S_DPOC0 : st_after_poc;
    wire [5:0] st_after_field = (bw_nal_type == NAL_IDR) ? S_IDR_ID : st_after_idr;

    // Default weights of a new entry
    wire [50:0] wt_default;
    assign wt_default[`LV_WT_LUMA_W] = 9'd1 << luma_denom_reg;
    assign wt_default[`LV_WT_LUMA_O] = 8'd0;
    assign wt_default[`LV_WT_CB_W]   = 9'd1 << chroma_denom_reg;
    assign wt_default[`LV_WT_CB_O]   = 8'd0;
    assign wt_default[`LV_WT_CR_W]   = 9'd1 << chroma_denom_reg;
    assign wt_default[`LV_WT_CR_O]   = 8'd0;

    wire [4:0] wt_index_last = wt_list_reg ? nref1_reg : nref0_reg;

    // ------------------------------------------------------------------------
    // Slice and error records
    // ------------------------------------------------------------------------
    wire rec_done;
    reg rec_slice;
    reg rec_error;
    reg [`LV_FLAGS_W-1:0] fail_code;

    lv_slice_rec u_slice_rec (
        .clk           (clk),
        .rst_n         (rst_n),
        .wt_wr         (state_reg == S_WT_STORE),
        .wt_wr_addr    ({wt_list_reg, wt_index_reg}),
        .wt_wr_data    (wt_word_reg),
        .rec_slice     (rec_slice),
        .rec_error     (rec_error),
        .err_code      (fail_code),
        .rec_done      (rec_done),
        .first_mb      (first_mb_reg),
        .slice_type    (slice_type_reg),
        .dbk_idc       (dbk_idc_reg),
        .alpha         (alpha_reg),
        .beta          (beta_reg),
        .direct_spatial(direct_reg),
        .nref0         (nref0_reg),
        .nref1         (nref1_reg),
        .wmode         (wmode),
        .luma_denom    (luma_denom_reg),
        .chroma_denom  (chroma_denom_reg),
        .list0         (list0),
        .list1         (list1),
        .m_rw_valid    (m_rw_valid),
        .m_rw_ready    (m_rw_ready),
        .m_rw_data     (m_rw_data),
        .m_rw_last     (m_rw_last)
    );

    // ------------------------------------------------------------------------
    // Range check of the field just read
    // ------------------------------------------------------------------------
    wire [`LV_FLAGS_W-1:0] hdr_fail = `LV_FLAGS_W'd1 << `LV_ERRF_SLICE_HDR;
    wire [2:0] type_mod = (value_reg >= 32'd5) ? value_reg[2:0] - 3'd5 : value_reg[2:0];
    wire idr_nal = (bw_nal_type == NAL_IDR);
    wire all_ones = (value_reg == ((32'd1 << align_count_reg) - 32'd1));
    wire qp_bad = (qp_sum < 34'sd0) || (qp_sum > 34'sd51);

    reg field_bad;
    reg [`LV_FLAGS_W-1:0] field_code;
    always @(*) begin
        field_code = hdr_fail;
        case (state_reg)
            S_FIRST_MB: begin
                field_bad = (value_reg >= {15'd0, pic_mbs}) || (value_reg < {15'd0, min_first_mb});
                if (value_reg < {15'd0, pic_mbs}) begin
                    field_code = `LV_FLAGS_W'd1 << `LV_ERRF_MB_ORDER;
                end
            end
            S_SLICE_TYPE:
            field_bad = (value_reg > 32'd9) || (type_mod > 3'd2) || (idr_nal && type_mod != 3'd2) ||
                (bw_nal_type != nal_type);
            S_PPS_ID: begin
                field_bad  = (value_reg != {24'd0, pps_id});
                field_code = hdr_fail | (`LV_FLAGS_W'd1 << `LV_ERRF_PPS_ID);
            end
            S_FRAME_NUM: field_bad = (value_reg[15:0] != pic_frame_num);
            // Field pictures are outside the progressive subset
            S_FIELD_PIC: field_bad = value_reg[0];
            S_IDR_ID: field_bad = !ue_small;
            S_REDUNDANT: field_bad = (value_reg > 32'd127);
            S_NREF0, S_NREF1: field_bad = (value_reg > 32'd15);
            S_MOD_IDC: field_bad = (value_reg > 32'd3);
            S_WT_LDENOM, S_WT_CDENOM: field_bad = (value_reg > 32'd7);
            S_WT_LW, S_WT_LO, S_WT_CW, S_WT_CO: field_bad = !se_byte;
            S_MMCO: field_bad = (value_reg > 32'd6);
            S_CABAC_INIT, S_DBK_IDC: field_bad = (value_reg > 32'd2);
            S_QP: field_bad = qp_bad;
            S_ALPHA, S_BETA: field_bad = !se_dbk;
            // cabac_alignment_one_bit must all be one
            S_ALIGN: field_bad = !all_ones;
            default: field_bad = 1'b0;
        endcase
    end

    // A slice with a nonzero redundant_pic_cnt is skipped without error, so a
    // failed check of a field ahead of that count is held until the count is
    // read, and only a primary slice then fails with it. A field slice fails
    // at once, because bottom_field_flag is not read and the count cannot be
    // found.
    reg early_field;
    always @(*) begin
        case (state_reg)
            S_FIRST_MB, S_SLICE_TYPE, S_PPS_ID, S_FRAME_NUM, S_IDR_ID, S_POC_LSB, S_DPOC_BOTTOM,
            S_DPOC0, S_DPOC1:
            early_field = 1'b1;
            default: early_field = 1'b0;
        endcase
    end

    wire hold_check = red_present && early_field;
    wire held_fail = held_reg && (state_reg == S_REDUNDANT) && (value_reg == 32'd0);

    // ------------------------------------------------------------------------
    // State after a field
    // ------------------------------------------------------------------------
    wire list_more = is_b && !mod_list_reg;
    wire weight_more = (wt_index_reg != wt_index_last) || (is_b && !wt_list_reg);

    reg [5:0] field_next;
    always @(*) begin
        case (state_reg)
            S_FIRST_MB: field_next = S_SLICE_TYPE;
            S_SLICE_TYPE: field_next = S_PPS_ID;
            S_PPS_ID: field_next = S_FRAME_NUM;
            S_FRAME_NUM: field_next = frame_mbs_only ? st_after_field : S_FIELD_PIC;
            S_FIELD_PIC: field_next = st_after_field;
            S_IDR_ID: field_next = st_after_idr;
            S_POC_LSB: field_next = bottom_present ? S_DPOC_BOTTOM : st_after_poc;
            S_DPOC0: field_next = bottom_present ? S_DPOC1 : st_after_poc;
            S_DPOC_BOTTOM, S_DPOC1: field_next = st_after_poc;
            // Redundant coded slices are not decoded
            S_REDUNDANT: field_next = (value_reg != 32'd0) ? S_SKIP : st_after_red;
            S_DIRECT: field_next = S_OVERRIDE;
            S_OVERRIDE: field_next = value_reg[0] ? S_NREF0 : S_LIST_WAIT;
            S_NREF0: field_next = is_b ? S_NREF1 : S_LIST_WAIT;
            S_NREF1: field_next = S_LIST_WAIT;
            S_MOD_FLAG:
            field_next = value_reg[0] ? S_MOD_IDC : list_more ? S_MOD_FLAG : st_after_lists;
            S_MOD_IDC:
            field_next = (value_reg != 32'd3) ? S_MOD_VALUE : list_more ? S_MOD_FLAG :
                st_after_lists;
            S_MOD_VALUE: field_next = S_MOD_WAIT;
            S_WT_LDENOM: field_next = S_WT_CDENOM;
            S_WT_CDENOM: field_next = S_WT_LFLAG;
            S_WT_LFLAG: field_next = value_reg[0] ? S_WT_LW : S_WT_CFLAG;
            S_WT_LW: field_next = S_WT_LO;
            S_WT_LO: field_next = S_WT_CFLAG;
            S_WT_CFLAG: field_next = value_reg[0] ? S_WT_CW : S_WT_STORE;
            S_WT_CW: field_next = S_WT_CO;
            S_WT_CO: field_next = wt_cr_reg ? S_WT_STORE : S_WT_CW;
            S_MARK_IDR: field_next = st_after_marking;
            S_MARK_ADAPT: field_next = value_reg[0] ? S_MMCO : st_after_marking;
            S_MMCO: begin
                case (value_reg[2:0])
                    3'd0: field_next = st_after_marking;
                    3'd5: field_next = S_MMCO;
                    default: field_next = S_MMCO_A;
                endcase
            end
            S_MMCO_A: field_next = (mmco_reg == 3'd3) ? S_MMCO_B : S_MMCO;
            S_MMCO_B: field_next = S_MMCO;
            S_CABAC_INIT: field_next = S_QP;
            S_QP: field_next = dbk_ctrl ? S_DBK_IDC : st_after_dbk;
            S_DBK_IDC: field_next = (value_reg == 32'd1) ? st_after_dbk : S_ALPHA;
            S_ALPHA: field_next = S_BETA;
            S_BETA: field_next = st_after_dbk;
            S_ALIGN: field_next = S_CHECK;
            default: field_next = S_IDLE;
        endcase
    end

    // ------------------------------------------------------------------------
    // Parser state machine
    // ------------------------------------------------------------------------
    reg [5:0] state_next;
    reg       fail;

    always @(*) begin
        state_next     = state_reg;
        fail           = 1'b0;
        fail_code      = hdr_fail;
        rec_slice      = 1'b0;
        list_load      = 1'b0;
        mod_list_start = 1'b0;
        mod_req        = 1'b0;

        if (decode_bad) begin
            fail = 1'b1;
        end else if (act_reg) begin
            if ((field_bad && !hold_check) || held_fail) begin
                fail      = 1'b1;
                fail_code = field_code;
            end else begin
                state_next     = field_next;
                mod_req        = (state_reg == S_MOD_VALUE);
                mod_list_start = list_more && (field_next == S_MOD_FLAG);
            end
        end else begin
            case (state_reg)
                S_IDLE: begin
                    if (hdr_start) begin
                        state_next = S_FIRST_MB;
                    end
                end

                S_LIST_WAIT: begin
                    if (lists_ready) begin
                        list_load      = 1'b1;
                        mod_list_start = 1'b1;
                        state_next     = S_MOD_FLAG;
                    end
                end

                S_MOD_WAIT: begin
                    if (mod_done) begin
                        fail       = mod_error;
                        state_next = S_MOD_IDC;
                    end
                end

                S_WT_STORE: state_next = weight_more ? S_WT_LFLAG : st_marking;

                S_CHECK: begin
                    if (bw_overrun || (!is_i && list0_empty) || (is_b && list1_empty)) begin
                        fail = 1'b1;
                    end else begin
                        rec_slice  = 1'b1;
                        state_next = S_REC;
                    end
                end

                S_REC: begin
                    if (rec_done) begin
                        state_next = S_START;
                    end
                end

                S_START, S_SKIP: state_next = S_IDLE;

                S_ERR: begin
                    if (rec_done) begin
                        state_next = S_IDLE;
                    end
                end

                default: begin
                end
            endcase
        end

        // A held failure is the first of the slice
        if (held_reg) begin
            fail_code = held_code_reg;
        end

        if (fail) begin
            state_next = S_ERR;
        end
    end

    always @(*) begin
        rec_error = fail;
    end

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------
    reg hdr_done_reg;
    reg hdr_error_reg;
    reg sd_start_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg        <= S_IDLE;
            act_reg          <= 1'b0;
            long_reg         <= 1'b0;
            lead_reg         <= 5'd0;
            value_reg        <= 32'd0;
            align_count_reg  <= 3'd0;
            first_mb_reg     <= {`LV_MBADDR_W{1'b0}};
            slice_type_reg   <= `LV_SLICE_I;
            direct_reg       <= 1'b0;
            nref0_reg        <= 5'd0;
            nref1_reg        <= 5'd0;
            mod_list_reg     <= 1'b0;
            mod_idc_reg      <= 2'd0;
            luma_denom_reg   <= 3'd0;
            chroma_denom_reg <= 3'd0;
            wt_list_reg      <= 1'b0;
            wt_index_reg     <= 5'd0;
            wt_cr_reg        <= 1'b0;
            wt_word_reg      <= 51'd0;
            mmco_reg         <= 3'd0;
            cabac_init_reg   <= 2'd0;
            qp_reg           <= 6'd0;
            dbk_idc_reg      <= 2'd0;
            alpha_reg        <= 4'd0;
            beta_reg         <= 4'd0;
            code_reg         <= {`LV_FLAGS_W{1'b0}};
            held_reg         <= 1'b0;
            held_code_reg    <= {`LV_FLAGS_W{1'b0}};
            hdr_done_reg     <= 1'b0;
            hdr_error_reg    <= 1'b0;
            sd_start_reg     <= 1'b0;
        end else begin
            state_reg    <= state_next;
            hdr_done_reg <= 1'b0;
            sd_start_reg <= 1'b0;

            // Field sequencing
            if (decode_done) begin
                align_count_reg <= align_bits;
                act_reg <= 1'b1;
                long_reg <= 1'b0;
                value_reg <= decode_value;
            end else if (decode_long) begin
                long_reg <= 1'b1;
                lead_reg <= long_lead;
            end else begin
                act_reg <= 1'b0;
            end

            if (fail) begin
                code_reg <= fail_code;
                act_reg  <= 1'b0;
                long_reg <= 1'b0;
            end

            if (state_reg == S_IDLE && hdr_start) begin
                first_mb_reg <= min_first_mb;
            end

            // Failure held for redundant_pic_cnt
            if (state_reg == S_IDLE) begin
                held_reg <= 1'b0;
            end else if (act_reg && hold_check && field_bad && !held_reg) begin
                held_reg      <= 1'b1;
                held_code_reg <= field_code;
            end

            // Field values
            if (act_reg) begin
                case (state_reg)
                    S_FIRST_MB: begin
                        if (!field_bad) begin
                            first_mb_reg <= value_reg[`LV_MBADDR_W-1:0];
                        end
                    end
                    S_SLICE_TYPE: begin
                        slice_type_reg <= (type_mod == 3'd0) ? `LV_SLICE_P :
                            (type_mod == 3'd1) ? `LV_SLICE_B : `LV_SLICE_I;
                        nref0_reg <= pps_nref0;
                        nref1_reg <= pps_nref1;
                        direct_reg <= 1'b0;
                        cabac_init_reg <= 2'd0;
                        dbk_idc_reg <= 2'd0;
                        alpha_reg <= 4'd0;
                        beta_reg <= 4'd0;
                        luma_denom_reg <= 3'd0;
                        chroma_denom_reg <= 3'd0;
                    end
                    S_DIRECT:     direct_reg <= value_reg[0];
                    S_NREF0:      nref0_reg <= value_reg[4:0];
                    S_NREF1:      nref1_reg <= value_reg[4:0];
                    S_MOD_IDC:    mod_idc_reg <= value_reg[1:0];
                    S_WT_LDENOM:  luma_denom_reg <= value_reg[2:0];
                    S_WT_CDENOM: begin
                        chroma_denom_reg <= value_reg[2:0];
                        wt_list_reg      <= 1'b0;
                        wt_index_reg     <= 5'd0;
                    end
                    S_WT_LFLAG: begin
                        wt_word_reg <= wt_default;
                        wt_cr_reg   <= 1'b0;
                    end
                    S_WT_LW:      wt_word_reg[`LV_WT_LUMA_W] <= se_value[8:0];
                    S_WT_LO:      wt_word_reg[`LV_WT_LUMA_O] <= se_value[7:0];
                    S_WT_CW: begin
                        if (wt_cr_reg) begin
                            wt_word_reg[`LV_WT_CR_W] <= se_value[8:0];
                        end else begin
                            wt_word_reg[`LV_WT_CB_W] <= se_value[8:0];
                        end
                    end
                    S_WT_CO: begin
                        if (wt_cr_reg) begin
                            wt_word_reg[`LV_WT_CR_O] <= se_value[7:0];
                        end else begin
                            wt_word_reg[`LV_WT_CB_O] <= se_value[7:0];
                        end
                        wt_cr_reg <= 1'b1;
                    end
                    S_MMCO:       mmco_reg <= value_reg[2:0];
                    S_CABAC_INIT: cabac_init_reg <= value_reg[1:0];
                    S_QP:         qp_reg <= qp_sum[5:0];
                    S_DBK_IDC:    dbk_idc_reg <= value_reg[1:0];
                    S_ALPHA:      alpha_reg <= se_value[3:0];
                    S_BETA:       beta_reg <= se_value[3:0];
                    default: begin
                    end
                endcase
            end

            // List being modified
            if (state_reg == S_LIST_WAIT) begin
                mod_list_reg <= 1'b0;
            end else if (mod_list_start) begin
                mod_list_reg <= 1'b1;
            end

            // Next weight entry
            if (state_reg == S_WT_STORE) begin
                if (wt_index_reg != wt_index_last) begin
                    wt_index_reg <= wt_index_reg + 1'b1;
                end else begin
                    wt_list_reg  <= 1'b1;
                    wt_index_reg <= 5'd0;
                end
            end

            // Completion
            if (state_reg == S_START) begin
                hdr_done_reg  <= 1'b1;
                hdr_error_reg <= 1'b0;
                sd_start_reg  <= 1'b1;
            end
            if (state_reg == S_SKIP) begin
                hdr_done_reg  <= 1'b1;
                hdr_error_reg <= 1'b0;
            end
            if (state_reg == S_ERR && rec_done) begin
                hdr_done_reg  <= 1'b1;
                hdr_error_reg <= 1'b1;
            end
        end
    end

    assign hdr_done          = hdr_done_reg;
    assign hdr_error         = hdr_error_reg;
    assign hdr_code          = code_reg;
    assign sd_start          = sd_start_reg;
    assign sd_slice_type     = slice_type_reg;
    assign sd_first_mb       = first_mb_reg;
    assign sd_slice_qp       = qp_reg;
    assign sd_cabac_init_idc = cabac_init_reg;
    assign sd_nref0          = is_i ? 5'd0 : nref0_reg;
    assign sd_nref1          = is_b ? nref1_reg : 5'd0;
    assign sd_direct_spatial = direct_reg;

endmodule
