// ============================================================================
// lv_cavlc.v : CAVLC slice-data parser
// ============================================================================
`include "lv_defs.vh"

module lv_cavlc #(
    parameter MAX_WIDTH_MBS = `LV_MAX_WIDTH_MBS,
    parameter COL_W         = (MAX_WIDTH_MBS <= 2) ? 1 : $clog2(MAX_WIDTH_MBS)
) (
    input  wire                      clk,
    input  wire                      rst_n,
    // Bit window
    input  wire                      bw_valid,
    input  wire [              63:0] bw_bits,
    input  wire [               6:0] bw_rbsp_left,
    output reg  [               5:0] bw_consume,
    input  wire                      bw_overrun,
    input  wire [               2:0] bw_bit_phase,
    // Slice parameters
    input  wire                      sd_start,
    input  wire [               1:0] sd_slice_type,
    input  wire [  `LV_MBADDR_W-1:0] sd_first_mb,
    input  wire [      `LV_QP_W-1:0] sd_slice_qp,
    // verilator lint_off UNUSEDSIGNAL
    // Shared with the CABAC parser, CAVLC slice data does not depend on them
    input  wire [               1:0] sd_cabac_init_idc,
    input  wire                      sd_direct_spatial,
    input  wire                      sd_cip,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [  `LV_REFIDX_W-1:0] sd_nref0,
    input  wire [  `LV_REFIDX_W-1:0] sd_nref1,
    input  wire [     `LV_MBX_W-1:0] sd_width_mbs,
    input  wire [     `LV_MBY_W-1:0] sd_height_mbs,
    input  wire                      sd_t8x8_mode,
    input  wire                      sd_direct_8x8,
    output reg                       sd_done,
    output reg                       sd_done_error,
    output reg  [              15:0] sd_done_code,
    output reg  [  `LV_MBADDR_W-1:0] sd_done_last_mb,
    // Record words
    output wire                      m_rw_valid,
    input  wire                      m_rw_ready,
    output wire [`LV_REC_WORD_W-1:0] m_rw_data,
    output wire                      m_rw_last
);

    // ------------------------------------------------------------------------
    // States
    // ------------------------------------------------------------------------
    localparam [4:0] S_IDLE = 5'd0;
    localparam [4:0] S_SETUP = 5'd1;
    localparam [4:0] S_SKIP_RUN = 5'd2;
    localparam [4:0] S_SKIP_MB = 5'd3;
    localparam [4:0] S_MB_TYPE = 5'd4;
    localparam [4:0] S_PCM_ALIGN = 5'd5;
    localparam [4:0] S_PCM_HDR = 5'd6;
    localparam [4:0] S_PCM_DATA = 5'd7;
    localparam [4:0] S_T8_INTRA = 5'd8;
    localparam [4:0] S_PRED_MODE = 5'd9;
    localparam [4:0] S_CHROMA = 5'd10;
    localparam [4:0] S_SUB_TYPE = 5'd11;
    localparam [4:0] S_REF = 5'd12;
    localparam [4:0] S_MVD = 5'd13;
    localparam [4:0] S_CBP = 5'd14;
    localparam [4:0] S_T8_INTER = 5'd15;
    localparam [4:0] S_QPD = 5'd16;
    localparam [4:0] S_HDR = 5'd17;
    localparam [4:0] S_RESID_GO = 5'd18;
    localparam [4:0] S_RESID = 5'd19;
    localparam [4:0] S_MB_END = 5'd20;
    localparam [4:0] S_NEXT = 5'd21;
    localparam [4:0] S_ERR = 5'd22;
    localparam [4:0] S_ERR_END = 5'd23;
    localparam [4:0] S_DRAIN = 5'd24;
    localparam [4:0] S_SKIP_NEXT = 5'd25;

    localparam [1:0] CMD_WORD = 2'd0;
    localparam [1:0] CMD_END = 2'd2;
    localparam [1:0] CMD_ERR = 2'd3;

    localparam [1:0] ERR_NONE = 2'd0;
    localparam [1:0] ERR_ENTROPY = 2'd1;
    localparam [1:0] ERR_OVERRUN = 2'd2;
    localparam [1:0] ERR_ORDER = 2'd3;

    localparam [`LV_MBADDR_W-1:0] NO_MB = {`LV_MBADDR_W{1'b1}};

    // ------------------------------------------------------------------------
    // Slice and MB state
    // ------------------------------------------------------------------------
    reg  [             4:0] state_reg;
    reg  [             1:0] slice_type_reg;
    reg  [`LV_MBADDR_W-1:0] first_mb_reg;
    reg  [`LV_REFIDX_W-1:0] nref0_reg;
    reg  [`LV_REFIDX_W-1:0] nref1_reg;
    reg  [   `LV_MBX_W-1:0] width_reg;
    reg  [`LV_MBADDR_W-1:0] pic_size_reg;
    reg                     t8x8_mode_reg;
    reg                     direct_8x8_reg;
    reg  [`LV_MBADDR_W-1:0] addr_reg;
    reg  [   `LV_MBX_W-1:0] mb_x_reg;
    reg  [`LV_MBADDR_W-1:0] rem_reg;
    reg  [             3:0] step_reg;
    reg  [    `LV_QP_W-1:0] qp_reg;
    reg                     qp_pending_reg;
    reg  [             7:0] qp_delta_reg;
    reg  [   `LV_MBY_W-1:0] height_reg;
    reg  [`LV_MBADDR_W-1:0] last_mb_reg;
    reg  [            31:0] run_left_reg;
    reg  [             6:0] count_reg;
    reg  [             1:0] err_reg;
    reg                     err_pending_reg;
    reg  [             1:0] err_found_reg;
    reg  [             6:0] err_span_reg;
    reg  [             6:0] err_left_reg;
    reg                     eg_long_reg;
    reg  [             4:0] eg_zeros_reg;

    reg  [            31:0] pcm_low_reg;
    reg  [            31:0] pcm_high_reg;
    reg                     pcm_word_valid_reg;

    wire                    slice_i = (slice_type_reg == `LV_SLICE_I);
    wire                    slice_b = (slice_type_reg == `LV_SLICE_B);

    wire                    type_bad;
    wire                    type_nxn;
    wire                    type_pcm;
    wire                    type_direct;
    wire                    type_eight;
    wire                    type_intra;
    wire                    sub_bad;
    wire [             5:0] cbp_value;
    wire                    t8x8_allowed;
    wire                    ref_present;
    wire                    ref_single;
    wire                    ref_bad;
    wire                    loop_uses;
    wire                    loop_last;
    wire                    mvd_last;
    wire                    mb_intra16;
    wire                    mb_pcm;
    wire                    mb_t8x8;
    wire [             3:0] mb_cbp_luma;
    wire [             1:0] mb_cbp_chroma;
    wire [            63:0] header_word;
    wire [            63:0] sub_ref_word;
    wire [            63:0] modes_word;
    wire [            63:0] mvd_word;
    wire [             6:0] header_words;

    reg  [             4:0] state_next;
    reg  [             6:0] error_span;
    reg  [             1:0] err_next;
    reg  [             5:0] fsm_consume;
    reg                     fsm_moves;
    reg                     use_eg;
    reg                     advance_mb;

    // ------------------------------------------------------------------------
    // Exp-Golomb decode
    // ------------------------------------------------------------------------
    wire [             5:0] eg_zeros;
    wire                    eg_done;
    wire                    eg_need_long;
    wire                    eg_invalid;
    wire [             5:0] eg_length;
    wire [            31:0] eg_code;
    wire [            31:0] eg_word;
    wire [            31:0] eg_signed;

    lv_cavlc_expg u_expg (
        .head        (bw_bits[63:32]),
        .long_pending(eg_long_reg),
        .long_zeros  (eg_zeros_reg),
        .zeros       (eg_zeros),
        .done        (eg_done),
        .need_long   (eg_need_long),
        .invalid     (eg_invalid),
        .length      (eg_length),
        .code_num    (eg_code),
        .code_word   (eg_word),
        .signed_value(eg_signed)
    );

    // ------------------------------------------------------------------------
    // Neighbor counts and residual decoder
    // ------------------------------------------------------------------------
    // Availability is registered a cycle after the address moves, which keeps
    // the address compares off the coeff_token path. The first residual block
    // of an MB is decoded several cycles after its address is set.
    wire left_avail_now = (mb_x_reg != {`LV_MBX_W{1'b0}}) && (addr_reg > first_mb_reg);
    wire [`LV_MBADDR_W:0] above_addr = {1'b0, addr_reg} - {9'd0, width_reg};
    wire above_avail_now = !above_addr[`LV_MBADDR_W] &&
        (above_addr[`LV_MBADDR_W-1:0] >= first_mb_reg);
    reg left_avail;
    reg above_avail;

    always @(posedge clk) begin
        if (!rst_n) begin
            left_avail  <= 1'b0;
            above_avail <= 1'b0;
        end else begin
            left_avail  <= left_avail_now;
            above_avail <= above_avail_now;
        end
    end

    wire [4:0] resid_slot;
    wire [2:0] nc_table;
    wire count_wr_en;
    wire [4:0] count_wr_value;
    reg nbr_clear;
    reg nbr_read;
    reg mb_end;

    lv_cavlc_nbr #(
        .MAX_WIDTH_MBS(MAX_WIDTH_MBS)
    ) u_nbr (
        .clk           (clk),
        .rst_n         (rst_n),
        .clear         (nbr_clear),
        .mb_x          (mb_x_reg[COL_W-1:0]),
        .left_avail    (left_avail),
        .above_avail   (above_avail),
        .above_read    (nbr_read),
        .slot          (resid_slot),
        .nc_table      (nc_table),
        .count_wr_en   (count_wr_en),
        .count_wr_slot (resid_slot),
        .count_wr_value(count_wr_value),
        .mb_end        (mb_end),
        .mb_end_pcm    (mb_pcm && (state_reg != S_SKIP_MB))
    );

    wire        resid_busy;
    wire        resid_done;
    wire        resid_error;
    wire [ 5:0] resid_error_span;
    wire [ 5:0] resid_consume;
    reg         resid_start;
    reg         resid_abort;
    wire [ 1:0] bank_sel;
    wire [ 1:0] bank_group;
    wire        t1_wr_en;
    wire [ 1:0] t1_count;
    wire [ 2:0] t1_signs;
    wire        level_wr_en;
    wire [ 3:0] level_wr_index;
    wire [16:0] level_wr_code;
    wire [ 1:0] level_bank;
    wire [ 1:0] level_group;
    wire        run_clear;
    wire        run_wr_en;
    wire [ 3:0] run_wr_index;
    wire [ 3:0] run_wr_value;
    wire        start_wr_en;
    wire [ 3:0] start_wr_value;
    wire        bank_claim;
    wire [ 3:0] bank_free;
    wire        resid_cmd_valid;
    wire [65:0] resid_cmd_data;
    wire        cmd_ready;

    lv_cavlc_resid u_resid (
        .clk           (clk),
        .rst_n         (rst_n),
        .start         (resid_start),
        .abort         (resid_abort),
        .intra16       (mb_intra16),
        .eight         (mb_t8x8),
        .cbp_luma      (mb_cbp_luma),
        .cbp_chroma    (mb_cbp_chroma),
        .busy          (resid_busy),
        .done          (resid_done),
        .error         (resid_error),
        .error_span    (resid_error_span),
        .bits_valid    (bw_valid && (state_reg == S_RESID) && !err_pending_reg),
        .bits          (bw_bits),
        .consume       (resid_consume),
        .slot          (resid_slot),
        .nc_table      (nc_table),
        .count_wr_en   (count_wr_en),
        .count_wr_value(count_wr_value),
        .bank_sel      (bank_sel),
        .bank_group    (bank_group),
        .t1_wr_en      (t1_wr_en),
        .t1_count      (t1_count),
        .t1_signs      (t1_signs),
        .level_wr_en   (level_wr_en),
        .level_wr_index(level_wr_index),
        .level_wr_code (level_wr_code),
        .level_bank    (level_bank),
        .level_group   (level_group),
        .run_clear     (run_clear),
        .run_wr_en     (run_wr_en),
        .run_wr_index  (run_wr_index),
        .run_wr_value  (run_wr_value),
        .start_wr_en   (start_wr_en),
        .start_wr_value(start_wr_value),
        .bank_claim    (bank_claim),
        .bank_free     (bank_free),
        .m_cmd_valid   (resid_cmd_valid),
        .m_cmd_ready   (cmd_ready),
        .m_cmd_data    (resid_cmd_data)
    );

    // ------------------------------------------------------------------------
    // Record output
    // ------------------------------------------------------------------------
    reg         fsm_cmd_valid;
    reg  [ 1:0] fsm_cmd_type;
    reg  [63:0] fsm_cmd_word;
    wire        emit_idle;
    wire        fsm_push = fsm_cmd_valid && !resid_cmd_valid && cmd_ready;

    lv_cavlc_emit u_emit (
        .clk           (clk),
        .rst_n         (rst_n),
        .s_cmd_valid   (resid_cmd_valid || fsm_cmd_valid),
        .s_cmd_ready   (cmd_ready),
        .s_cmd_data    (resid_cmd_valid ? resid_cmd_data : {fsm_cmd_type, fsm_cmd_word}),
        .bank_sel      (bank_sel),
        .bank_group    (bank_group),
        .t1_wr_en      (t1_wr_en),
        .t1_count      (t1_count),
        .t1_signs      (t1_signs),
        .level_wr_en   (level_wr_en),
        .level_wr_index(level_wr_index),
        .level_wr_code (level_wr_code),
        .level_bank    (level_bank),
        .level_group   (level_group),
        .run_clear     (run_clear),
        .run_wr_en     (run_wr_en),
        .run_wr_index  (run_wr_index),
        .run_wr_value  (run_wr_value),
        .count_wr_en   (count_wr_en),
        .count_wr_value(count_wr_value),
        .start_wr_en   (start_wr_en),
        .start_wr_value(start_wr_value),
        .bank_claim    (bank_claim),
        .bank_free     (bank_free),
        .m_rw_valid    (m_rw_valid),
        .m_rw_ready    (m_rw_ready),
        .m_rw_data     (m_rw_data),
        .m_rw_last     (m_rw_last),
        .idle          (emit_idle)
    );

    // ------------------------------------------------------------------------
    // MB record words
    // ------------------------------------------------------------------------
    reg [63:0] skip_word;
    reg [63:0] err_word;

    always @(*) begin
        skip_word                 = 64'd0;
        skip_word[`LV_REC_TYPE]   = `LV_REC_MB;
        skip_word[`LV_MB_ADDR]    = addr_reg;
        skip_word[`LV_MB_KIND]    = slice_b ? `LV_KIND_B_SKIP : `LV_KIND_P_SKIP;
        skip_word[`LV_MB_QP]      = qp_reg;

        err_word                  = 64'd0;
        err_word[`LV_REC_TYPE]    = `LV_REC_ERR;
        err_word[`LV_REC_LEN]     = 9'd1;
        err_word[`LV_ERR_MB_ADDR] = addr_reg;
        err_word[`LV_ERR_CODE]    = error_code(err_reg);

    end

    function [15:0] error_code;
        input [1:0] err;
        begin
            case (err)
                ERR_ENTROPY: error_code = 16'd1 << `LV_ERRF_ENTROPY;
                ERR_OVERRUN: error_code = 16'd1 << `LV_ERRF_OVERRUN;
                ERR_ORDER:   error_code = 16'd1 << `LV_ERRF_MB_ORDER;
                default:     error_code = 16'd0;
            endcase
        end
    endfunction

    // ------------------------------------------------------------------------
    // QP update, modulo 52 without a divider
    // ------------------------------------------------------------------------
    // The delta is added one cycle after it is read, and the header word
    // takes the sum while it is pending.
    wire [7:0] qp_sum = {2'd0, qp_reg} + qp_delta_reg;
    wire [7:0] qp_wrapped = qp_sum[7] ? (qp_sum + 8'd52) :
        (qp_sum >= 8'd52) ? (qp_sum - 8'd52) : qp_sum;
    wire qpd_bad = (eg_code > 32'd52) || (eg_code == 32'd51);
    wire mvd_bad = eg_code > 32'd65536;

    // ------------------------------------------------------------------------
    // MB prediction syntax
    // ------------------------------------------------------------------------
    wire element_ok = bw_valid && !err_pending_reg;
    wire ref_ready = ref_single || eg_done;

    lv_cavlc_mb u_mb (
        .clk(clk),
        .rst_n(rst_n),
        .slice_type(slice_type_reg),
        .nref0(nref0_reg),
        .nref1(nref1_reg),
        .t8x8_mode(t8x8_mode_reg),
        .direct_8x8(direct_8x8_reg),
        .addr(addr_reg),
        .qp(qp_pending_reg ? qp_wrapped[`LV_QP_W-1:0] : qp_reg),
        .head(bw_bits[63:60]),
        .code_num(eg_code),
        .code_word(eg_word),
        .signed_value(eg_signed[15:0]),
        .count(count_reg[4:0]),
        .type_load((state_reg == S_MB_TYPE) && element_ok && eg_done),
        .t8x8_load(((state_reg == S_T8_INTRA) || (state_reg == S_T8_INTER)) && element_ok),
        .mode_load((state_reg == S_PRED_MODE) && element_ok),
        .chroma_load((state_reg == S_CHROMA) && element_ok && eg_done),
        .sub_load((state_reg == S_SUB_TYPE) && element_ok && eg_done),
        .ref_step    ((state_reg == S_REF) && !err_pending_reg &&
                      (!ref_present || (bw_valid && ref_ready))),
        .mvd_step    ((state_reg == S_MVD) && !err_pending_reg &&
                      (!loop_uses || (bw_valid && eg_done))),
        .cbp_load((state_reg == S_CBP) && element_ok && eg_done),
        .type_bad(type_bad),
        .type_nxn(type_nxn),
        .type_pcm(type_pcm),
        .type_direct(type_direct),
        .type_eight(type_eight),
        .type_intra(type_intra),
        .sub_bad(sub_bad),
        .cbp_value(cbp_value),
        .t8x8_allowed(t8x8_allowed),
        .ref_present(ref_present),
        .ref_single(ref_single),
        .ref_bad(ref_bad),
        .loop_uses(loop_uses),
        .loop_last(loop_last),
        .mvd_last(mvd_last),
        .intra16(mb_intra16),
        .pcm_mb(mb_pcm),
        .t8x8(mb_t8x8),
        .cbp_luma(mb_cbp_luma),
        .cbp_chroma(mb_cbp_chroma),
        .header_word(header_word),
        .sub_ref_word(sub_ref_word),
        .modes_word(modes_word),
        .mvd_word(mvd_word),
        .header_words(header_words)
    );

    // ------------------------------------------------------------------------
    // MB address stepping
    // ------------------------------------------------------------------------
    wire last_col = (mb_x_reg + 9'd1 == width_reg);
    wire [`LV_MBADDR_W-1:0] addr_next = addr_reg + 1'b1;
    wire [32:0] skip_end = {16'd0, addr_reg} + {1'b0, eg_code};
    wire [`LV_MBADDR_W+8:0] div_term = {17'd0, width_reg} << step_reg;
    wire [2:0] pcm_pad = 3'd0 - bw_bit_phase;
    wire [7:0] pcm_pad_bits = bw_bits[63:56] >> (4'd8 - {1'b0, pcm_pad});
    wire [31:0] pcm_bytes = {bw_bits[39:32], bw_bits[47:40], bw_bits[55:48], bw_bits[63:56]};

    // ------------------------------------------------------------------------
    // Control
    // ------------------------------------------------------------------------

    // Bit errors are taken only in states that read the window, so a queued
    // record word is never withdrawn.
    wire parsing = (state_reg != S_IDLE) && (state_reg != S_SETUP) && (state_reg != S_SKIP_MB) &&
        (state_reg != S_PCM_HDR) && (state_reg != S_PCM_DATA) && (state_reg != S_HDR) &&
        (state_reg != S_MB_END) && (state_reg != S_ERR) && (state_reg != S_ERR_END) &&
        (state_reg != S_DRAIN) && (state_reg != S_RESID_GO);

    always @(*) begin
        if (err_pending_reg) begin
            bw_consume = 6'd0;
        end else if (state_reg == S_RESID) begin
            bw_consume = resid_consume;
        end else begin
            bw_consume = fsm_consume;
        end
    end

    always @(*) begin
        state_next    = state_reg;
        err_next      = ERR_NONE;
        fsm_consume   = 6'd0;
        use_eg        = 1'b0;
        fsm_cmd_valid = 1'b0;
        fsm_cmd_type  = CMD_WORD;
        fsm_cmd_word  = 64'd0;
        nbr_read      = 1'b0;
        mb_end        = 1'b0;
        advance_mb    = 1'b0;
        resid_start   = 1'b0;
        case (state_reg)
            S_SKIP_RUN: begin
                if (bw_valid) begin
                    use_eg = 1'b1;
                    if (eg_invalid) begin
                        err_next = ERR_ENTROPY;
                    end else if (eg_done && (skip_end > {16'd0, pic_size_reg})) begin
                        err_next = ERR_ORDER;
                    end
                    if (eg_done) begin
                        state_next = (eg_word == 32'd1) ? S_MB_TYPE : S_SKIP_MB;
                    end
                end
            end
            S_SKIP_MB: begin
                fsm_cmd_valid = 1'b1;
                case (count_reg[1:0])
                    2'd0: fsm_cmd_word = skip_word;
                    2'd3: fsm_cmd_type = CMD_END;
                    default: fsm_cmd_word = 64'd0;
                endcase
                if (fsm_push && (count_reg[1:0] == 2'd3)) begin
                    mb_end     = 1'b1;
                    advance_mb = 1'b1;
                    if (run_left_reg == 32'd1) begin
                        state_next = S_SKIP_NEXT;
                    end
                end
            end
            S_MB_TYPE: begin
                nbr_read = 1'b1;
                if (bw_valid) begin
                    use_eg = 1'b1;
                    if (eg_invalid || (eg_done && type_bad)) begin
                        err_next = ERR_ENTROPY;
                    end
                    if (eg_done) begin
                        if (type_nxn) begin
                            state_next = t8x8_mode_reg ? S_T8_INTRA : S_PRED_MODE;
                        end else if (type_pcm) begin
                            state_next = S_PCM_ALIGN;
                        end else if (type_intra) begin
                            state_next = S_CHROMA;
                        end else if (type_direct) begin
                            state_next = S_CBP;
                        end else if (type_eight) begin
                            state_next = S_SUB_TYPE;
                        end else begin
                            state_next = S_REF;
                        end
                    end
                end
            end
            S_PCM_ALIGN: begin
                if (bw_valid) begin
                    if (pcm_pad_bits != 8'd0) begin
                        err_next = ERR_ENTROPY;
                    end
                    fsm_consume = {3'd0, pcm_pad};
                    state_next  = S_PCM_HDR;
                end
            end
            S_PCM_HDR: begin
                fsm_cmd_valid = 1'b1;
                case (count_reg[1:0])
                    2'd0: fsm_cmd_word = header_word;
                    default: fsm_cmd_word = 64'd0;
                endcase
                if (fsm_push && (count_reg[1:0] == 2'd2)) begin
                    state_next = S_PCM_DATA;
                end
            end
            S_PCM_DATA: begin
                // A sample word is queued from registers, so its valid never
                // depends on the window.
                fsm_cmd_valid = pcm_word_valid_reg;
                fsm_cmd_word  = {pcm_high_reg, pcm_low_reg};
                if (!pcm_word_valid_reg || fsm_push) begin
                    if (count_reg == 7'd96) begin
                        state_next = S_MB_END;
                    end else if (bw_valid) begin
                        fsm_consume = 6'd32;
                    end
                end
            end
            S_T8_INTRA: begin
                if (bw_valid) begin
                    fsm_consume = 6'd1;
                    state_next  = S_PRED_MODE;
                end
            end
            S_PRED_MODE: begin
                if (bw_valid) begin
                    fsm_consume = bw_bits[63] ? 6'd1 : 6'd4;
                    if (count_reg + 7'd1 == (mb_t8x8 ? 7'd4 : 7'd16)) begin
                        state_next = S_CHROMA;
                    end
                end
            end
            S_CHROMA: begin
                if (bw_valid) begin
                    use_eg = 1'b1;
                    if (eg_invalid || (eg_done && (eg_code > 32'd3))) begin
                        err_next = ERR_ENTROPY;
                    end
                    if (eg_done) begin
                        state_next = mb_intra16 ? S_QPD : S_CBP;
                    end
                end
            end
            S_SUB_TYPE: begin
                if (bw_valid) begin
                    use_eg = 1'b1;
                    if (eg_invalid || (eg_done && sub_bad)) begin
                        err_next = ERR_ENTROPY;
                    end
                    if (eg_done && (count_reg[1:0] == 2'd3)) begin
                        state_next = S_REF;
                    end
                end
            end
            S_REF: begin
                if (!ref_present) begin
                    if (loop_last) begin
                        state_next = S_MVD;
                    end
                end else if (bw_valid) begin
                    if (ref_single) begin
                        fsm_consume = 6'd1;
                    end else begin
                        use_eg = 1'b1;
                    end
                    if ((!ref_single && eg_invalid) || (ref_ready && ref_bad)) begin
                        err_next = ERR_ENTROPY;
                    end
                    if (ref_ready && loop_last) begin
                        state_next = S_MVD;
                    end
                end
            end
            S_MVD: begin
                if (!loop_uses) begin
                    if (loop_last) begin
                        state_next = S_CBP;
                    end
                end else if (bw_valid) begin
                    use_eg = 1'b1;
                    if (eg_invalid || (eg_done && mvd_bad)) begin
                        err_next = ERR_ENTROPY;
                    end
                    if (eg_done && mvd_last) begin
                        state_next = S_CBP;
                    end
                end
            end
            S_CBP: begin
                if (bw_valid) begin
                    use_eg = 1'b1;
                    if (eg_invalid || (eg_done && (eg_code > 32'd47))) begin
                        err_next = ERR_ENTROPY;
                    end
                    if (eg_done) begin
                        state_next = S_HDR;
                        if ((cbp_value[3:0] != 4'd0) && t8x8_allowed) begin
                            state_next = S_T8_INTER;
                        end else if (cbp_value != 6'd0) begin
                            state_next = S_QPD;
                        end
                    end
                end
            end
            S_T8_INTER: begin
                if (bw_valid) begin
                    fsm_consume = 6'd1;
                    state_next  = S_QPD;
                end
            end
            S_QPD: begin
                if (bw_valid) begin
                    use_eg = 1'b1;
                    if (eg_invalid || (eg_done && qpd_bad)) begin
                        err_next = ERR_ENTROPY;
                    end
                    if (eg_done) begin
                        state_next = S_HDR;
                    end
                end
            end
            S_HDR: begin
                fsm_cmd_valid = 1'b1;
                case (count_reg)
                    7'd0: fsm_cmd_word = header_word;
                    7'd1: fsm_cmd_word = sub_ref_word;
                    7'd2: fsm_cmd_word = modes_word;
                    default: fsm_cmd_word = mvd_word;
                endcase
                if (fsm_push && (count_reg + 7'd1 == header_words)) begin
                    state_next = S_RESID_GO;
                end
            end
            S_RESID_GO: begin
                resid_start = 1'b1;
                state_next  = S_RESID;
            end
            S_RESID: begin
                if (resid_error) begin
                    err_next = ERR_ENTROPY;
                end
                if (resid_done) begin
                    state_next = S_MB_END;
                end
            end
            S_MB_END: begin
                fsm_cmd_valid = 1'b1;
                fsm_cmd_type  = CMD_END;
                if (fsm_push) begin
                    mb_end     = 1'b1;
                    advance_mb = 1'b1;
                    state_next = S_NEXT;
                end
            end
            S_NEXT, S_SKIP_NEXT: begin
                if (bw_valid) begin
                    if ((bw_rbsp_left != 7'd0) && (addr_reg >= pic_size_reg)) begin
                        err_next = ERR_ORDER;
                    end
                    if (bw_rbsp_left == 7'd0) begin
                        state_next = S_DRAIN;
                    end else if (slice_i || (state_reg == S_SKIP_NEXT)) begin
                        state_next = S_MB_TYPE;
                    end else begin
                        state_next = S_SKIP_RUN;
                    end
                end
            end
            S_ERR: begin
                fsm_cmd_valid = 1'b1;
                fsm_cmd_type  = CMD_ERR;
                fsm_cmd_word  = err_word;
                if (fsm_push) begin
                    state_next = S_ERR_END;
                end
            end
            S_ERR_END: begin
                fsm_cmd_valid = 1'b1;
                fsm_cmd_type  = CMD_END;
                if (fsm_push) begin
                    state_next = S_DRAIN;
                end
            end
            default: ;
        endcase
        // A whole Exp-Golomb code, or the zeros of a long one, is never empty,
        // so a valid code always moves the window.
        fsm_moves = use_eg ? !eg_invalid : (fsm_consume != 6'd0);
        if (use_eg && eg_invalid) begin
            fsm_consume = 6'd0;
        end else if (use_eg) begin
            fsm_consume = eg_length;
        end
        if (parsing && bw_overrun) begin
            err_next = ERR_OVERRUN;
        end

        // A failure found in this cycle is acted on in the next one, so the
        // range checks stay off the consume and state paths. That cycle
        // does nothing but enter S_ERR.
        if (err_pending_reg) begin
            state_next    = S_ERR;
            err_next      = ERR_NONE;
            fsm_consume   = 6'd0;
            fsm_moves     = 1'b0;
            use_eg        = 1'b0;
            fsm_cmd_valid = 1'b0;
            nbr_read      = 1'b0;
            mb_end        = 1'b0;
            advance_mb    = 1'b0;
            resid_start   = 1'b0;
        end
    end

    // Bits an element looked at when it failed
    always @(*) begin
        if (state_reg == S_RESID) begin
            error_span = {1'b0, resid_error_span};
        end else if (state_reg == S_PCM_ALIGN) begin
            error_span = {4'd0, pcm_pad};
        end else if (eg_invalid) begin
            error_span = 7'd32;
        end else begin
            error_span = {1'b0, eg_length};
        end
    end

    always @(*) begin
        resid_abort = err_pending_reg;
        nbr_clear   = (state_reg == S_IDLE);
    end

    // ------------------------------------------------------------------------
    // State update
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg          <= S_IDLE;
            slice_type_reg     <= `LV_SLICE_I;
            first_mb_reg       <= {`LV_MBADDR_W{1'b0}};
            nref0_reg          <= {`LV_REFIDX_W{1'b0}};
            nref1_reg          <= {`LV_REFIDX_W{1'b0}};
            width_reg          <= {`LV_MBX_W{1'b0}};
            pic_size_reg       <= {`LV_MBADDR_W{1'b0}};
            t8x8_mode_reg      <= 1'b0;
            direct_8x8_reg     <= 1'b0;
            addr_reg           <= {`LV_MBADDR_W{1'b0}};
            mb_x_reg           <= {`LV_MBX_W{1'b0}};
            rem_reg            <= {`LV_MBADDR_W{1'b0}};
            step_reg           <= 4'd0;
            qp_reg             <= {`LV_QP_W{1'b0}};
            qp_pending_reg     <= 1'b0;
            qp_delta_reg       <= 8'd0;
            height_reg         <= {`LV_MBY_W{1'b0}};
            last_mb_reg        <= NO_MB;
            run_left_reg       <= 32'd0;
            count_reg          <= 7'd0;
            err_reg            <= ERR_NONE;
            err_pending_reg    <= 1'b0;
            err_found_reg      <= ERR_NONE;
            err_span_reg       <= 7'd0;
            err_left_reg       <= 7'd0;
            eg_long_reg        <= 1'b0;
            eg_zeros_reg       <= 5'd0;
            sd_done            <= 1'b0;
            sd_done_error      <= 1'b0;
            sd_done_code       <= 16'd0;
            sd_done_last_mb    <= {`LV_MBADDR_W{1'b0}};
            pcm_word_valid_reg <= 1'b0;
        end else begin
            sd_done <= 1'b0;
            if (state_reg != state_next) begin
                state_reg <= state_next;
                count_reg <= 7'd0;
            end else if ((fsm_push && (state_reg != S_PCM_DATA)) || fsm_moves ||
                         (state_reg == S_REF) ||
                         (state_reg == S_MVD)) begin
                count_reg <= count_reg + 7'd1;
            end

            // Long Exp-Golomb codes
            if (use_eg && eg_need_long) begin
                eg_long_reg  <= 1'b1;
                eg_zeros_reg <= eg_zeros[4:0];
            end else if (use_eg && eg_done) begin
                eg_long_reg <= 1'b0;
            end
            if (state_reg == S_IDLE) begin
                eg_long_reg <= 1'b0;
            end

            // An element that failed on bits at or past the rbsp_stop_one_bit
            // was cut by the end of the NAL unit, so it counts as an overrun.
            // The failure inputs are taken every cycle, and only the pending
            // flag depends on whether a check failed.
            if (!err_pending_reg) begin
                err_pending_reg <= (err_next != ERR_NONE);
                err_found_reg   <= err_next;
                err_span_reg    <= error_span;
                err_left_reg    <= bw_rbsp_left;
            end else begin
                err_pending_reg <= 1'b0;
                if ((err_found_reg == ERR_ENTROPY) && (err_left_reg < err_span_reg)) begin
                    err_reg <= ERR_OVERRUN;
                end else begin
                    err_reg <= err_found_reg;
                end
            end

            case (state_reg)
                S_IDLE: begin
                    if (sd_start) begin
                        slice_type_reg <= sd_slice_type;
                        first_mb_reg   <= sd_first_mb;
                        nref0_reg      <= sd_nref0;
                        nref1_reg      <= sd_nref1;
                        width_reg      <= sd_width_mbs;
                        height_reg     <= sd_height_mbs;
                        t8x8_mode_reg  <= sd_t8x8_mode;
                        direct_8x8_reg <= sd_direct_8x8;
                        addr_reg       <= sd_first_mb;
                        rem_reg        <= sd_first_mb;
                        mb_x_reg       <= {`LV_MBX_W{1'b0}};
                        step_reg       <= 4'd8;
                        qp_reg         <= sd_slice_qp;
                        last_mb_reg    <= NO_MB;
                        err_reg        <= ERR_NONE;
                        state_reg      <= S_SETUP;
                    end
                end
                S_SETUP: begin
                    // Column of first_mb_in_slice by restoring division
                    if ({9'd0, rem_reg} >= div_term) begin
                        rem_reg <= rem_reg - div_term[`LV_MBADDR_W-1:0];
                    end
                    step_reg <= step_reg - 4'd1;
                    if (step_reg == 4'd8) begin
                        pic_size_reg <= width_reg * height_reg;
                    end
                    if (step_reg == 4'd0) begin
                        mb_x_reg <= rem_reg[`LV_MBX_W-1:0];
                        if ({9'd0, rem_reg} >= div_term) begin
                            mb_x_reg <= rem_reg[`LV_MBX_W-1:0] - width_reg;
                        end
                        if (first_mb_reg >= pic_size_reg) begin
                            err_reg   <= ERR_ORDER;
                            state_reg <= S_ERR;
                        end else begin
                            state_reg <= slice_i ? S_MB_TYPE : S_SKIP_RUN;
                        end
                    end
                end
                S_DRAIN: begin
                    if (emit_idle && !sd_done) begin
                        sd_done         <= 1'b1;
                        sd_done_error   <= (err_reg != ERR_NONE);
                        sd_done_code    <= error_code(err_reg);
                        sd_done_last_mb <= last_mb_reg;
                        state_reg       <= S_IDLE;
                    end
                end
                default: ;
            endcase

            if ((state_reg == S_PCM_DATA) && (fsm_consume != 6'd0) && count_reg[0]) begin
                pcm_word_valid_reg <= 1'b1;
            end else if (fsm_push || (state_reg != S_PCM_DATA)) begin
                pcm_word_valid_reg <= 1'b0;
            end

            if (state_reg == S_SKIP_RUN && eg_done && bw_valid) begin
                run_left_reg <= eg_code;
            end
            if (state_reg == S_SKIP_MB && mb_end) begin
                run_left_reg <= run_left_reg - 32'd1;
            end
            if (mb_end) begin
                last_mb_reg <= addr_reg;
            end
            if (advance_mb) begin
                addr_reg <= addr_next;
                mb_x_reg <= last_col ? {`LV_MBX_W{1'b0}} : (mb_x_reg + 9'd1);
            end
            qp_pending_reg <= (state_reg == S_QPD) && eg_done && bw_valid && !err_pending_reg;
            if ((state_reg == S_QPD) && eg_done && bw_valid) begin
                qp_delta_reg <= eg_signed[7:0];
            end
            if (qp_pending_reg) begin
                qp_reg <= qp_wrapped[`LV_QP_W-1:0];
            end
        end
    end

    // I_PCM sample words
    always @(posedge clk) begin
        if (!rst_n) begin
            pcm_low_reg  <= 32'd0;
            pcm_high_reg <= 32'd0;
        end else if ((state_reg == S_PCM_DATA) && (fsm_consume != 6'd0)) begin
            if (count_reg[0]) begin
                pcm_high_reg <= pcm_bytes;
            end else begin
                pcm_low_reg <= pcm_bytes;
            end
        end
    end

    // Unused upper bits of wide intermediates
    // verilator lint_off UNUSEDSIGNAL
    wire unused_bits = &{qp_wrapped[7:6], eg_zeros[5], skip_end[32], eg_signed[31:16], resid_busy};
    // verilator lint_on UNUSEDSIGNAL

endmodule
