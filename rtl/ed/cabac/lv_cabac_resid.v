// ============================================================================
// lv_cabac_resid.v : CABAC residual block parser
// ============================================================================
`include "lv_defs.vh"
`include "lv_cabac_ops.vh"

module lv_cabac_resid (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     advance,
    input  wire                     enable,
    input  wire                     cancel,
    input  wire                     start_if0,
    input  wire                     start_if1,
    input  wire                     bin0,
    input  wire                     bin1,
    input  wire [              3:0] cbp_luma,
    input  wire [              1:0] cbp_chroma,
    input  wire                     mb_i16,
    input  wire                     mb_t8x8,
    input  wire                     mb_intra,
    input  wire                     avail_left,
    input  wire                     avail_above,
    input  wire [              3:0] left_luma_col,
    input  wire                     left_luma_dc,
    input  wire [              1:0] left_chroma_dc,
    input  wire [              3:0] left_chroma_col,
    input  wire [              3:0] above_luma_row,
    input  wire                     above_luma_dc,
    input  wire [              1:0] above_chroma_dc,
    input  wire [              3:0] above_chroma_row,
    output wire                     active,
    // Results for a first bin of 0 and of 1
    output wire                     done_if0,
    output wire                     done_if1,
    output wire                     error_if0,
    output wire                     error_if1,
    output wire                     error_pending,
    output wire [     `LV_OP_W-1:0] op_mode_if0,
    output wire [     `LV_OP_W-1:0] op_mode_if1,
    output wire [`LV_CTX_IDX_W-1:0] ctx_if0,
    output wire [`LV_CTX_IDX_W-1:0] ctx_if1,
    output wire                     header_valid,
    output wire [             63:0] header_data,
    output wire [              5:0] header_reserve,
    output wire                     entry_valid,
    output wire [              5:0] entry_slot,
    output wire [             31:0] entry_data,
    output wire                     entry_zero_high,
    output wire [             15:0] cbf_luma,
    output wire                     cbf_luma_dc,
    output wire [              1:0] cbf_chroma_dc,
    output wire [              7:0] cbf_chroma_ac
);

    // ------------------------------------------------------------------------
    // Block sequence and phases
    // ------------------------------------------------------------------------
    localparam SEQ_LUMA_DC = 5'd0;
    localparam SEQ_LUMA0 = 5'd1;
    localparam SEQ_CB_DC = 5'd17;
    localparam SEQ_CR_DC = 5'd18;
    localparam SEQ_CB_AC0 = 5'd19;
    localparam SEQ_CR_AC0 = 5'd23;
    localparam SEQ_COUNT = 27;

    localparam PH_CBF = 3'd0;
    localparam PH_SIG = 3'd1;
    localparam PH_LAST = 3'd2;
    localparam PH_ABS = 3'd3;
    localparam PH_SUFFIX = 3'd4;
    localparam PH_SIGN = 3'd5;

    // Largest coeff_abs_level_minus1, so that a level fits 16 bits
    localparam LEVEL_MAX = 17'd32767;
    localparam SUFFIX_K_MAX = 5'd14;

    // ------------------------------------------------------------------------
    // Helpers
    // ------------------------------------------------------------------------
    // Last scan index, maxNumCoeff minus one
    function [5:0] last_index;
        input [2:0] cat;
        begin
            case (cat)
                3'd1, 3'd4: last_index = 6'd14;
                3'd3:       last_index = 6'd3;
                3'd5:       last_index = 6'd63;
                default:    last_index = 6'd15;
            endcase
        end
    endfunction

    // Raster position of a luma 4x4 block index
    function [3:0] luma_raster;
        input [3:0] blk;
        begin
            luma_raster = {blk[3], blk[1], blk[2], blk[0]};
        end
    endfunction

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------
    reg                 active_reg;
    reg [SEQ_COUNT-1:0] coded_reg;
    reg [          4:0] seq_reg;
    reg [          2:0] phase_reg;
    reg [          5:0] coef_reg;
    reg [          6:0] count_reg;
    reg [          3:0] abs_bin_reg;
    reg [         16:0] abs_value_reg;
    reg                 unary_reg;
    reg [          4:0] k_reg;
    reg [          4:0] fixed_left_reg;
    reg [          2:0] gt1_reg;
    reg [          2:0] eq1_reg;
    reg [          6:0] ncoef_reg;
    reg [         15:0] cbf_luma_reg;
    reg                 cbf_dc_reg;
    reg [          1:0] cbf_chroma_dc_reg;
    reg [          7:0] cbf_chroma_ac_reg;
    reg [          5:0] stack_mem         [0:63];
    reg [          2:0] cat_reg;
    reg [          9:0] cbf_ctx_reg;


    assign active        = active_reg;
    assign cbf_luma      = cbf_luma_reg;
    assign cbf_luma_dc   = cbf_dc_reg;
    assign cbf_chroma_dc = cbf_chroma_dc_reg;
    assign cbf_chroma_ac = cbf_chroma_ac_reg;

    // ------------------------------------------------------------------------
    // Current block
    // ------------------------------------------------------------------------
    wire [2:0] cur_cat = cat_reg;
    wire [5:0] cur_last_index = last_index(cur_cat);
    wire [5:0] cur_pos_offset = ((cur_cat == 3'd1) || (cur_cat == 3'd4)) ? 6'd1 : 6'd0;
    wire [5:0] stack_top = stack_mem[count_reg[5:0]-6'd1];

    reg  [3:0] cur_cat_code;
    reg  [3:0] cur_blk_idx;
    always @* begin
        case (cur_cat)
            3'd0:    cur_cat_code = `LV_CAT_LUMA_DC;
            3'd1:    cur_cat_code = `LV_CAT_LUMA_AC;
            3'd2:    cur_cat_code = `LV_CAT_LUMA_4X4;
            3'd5:    cur_cat_code = `LV_CAT_LUMA_8X8;
            3'd3:    cur_cat_code = (seq_reg == SEQ_CR_DC) ? `LV_CAT_CR_DC : `LV_CAT_CB_DC;
            default: cur_cat_code = (seq_reg >= SEQ_CR_AC0) ? `LV_CAT_CR_AC : `LV_CAT_CB_AC;
        endcase
        if ((seq_reg >= SEQ_LUMA0) && (seq_reg < SEQ_CB_DC)) begin
            cur_blk_idx = mb_t8x8 ? {2'b00, seq_reg[3:2] - 2'd0} : (seq_reg[3:0] - 4'd1);
        end else if (seq_reg >= SEQ_CB_AC0) begin
            cur_blk_idx = {2'b00, seq_reg[1:0] - 2'd3};
        end else begin
            cur_blk_idx = 4'd0;
        end
    end

    // ------------------------------------------------------------------------
    // First blocks of the MB
    // ------------------------------------------------------------------------
    wire [`LV_CBN_W-1:0] mb;
    assign mb[`LV_CBN_I16]       = mb_i16;
    assign mb[`LV_CBN_T8X8]      = mb_t8x8;
    assign mb[`LV_CBN_INTRA]     = mb_intra;
    assign mb[`LV_CBN_AVAIL_L]   = avail_left;
    assign mb[`LV_CBN_AVAIL_A]   = avail_above;
    assign mb[`LV_CBN_L_LUMA_DC] = left_luma_dc;
    assign mb[`LV_CBN_A_LUMA_DC] = above_luma_dc;
    assign mb[`LV_CBN_L_LUMA]    = left_luma_col;
    assign mb[`LV_CBN_A_LUMA]    = above_luma_row;
    assign mb[`LV_CBN_L_CDC]     = left_chroma_dc;
    assign mb[`LV_CBN_A_CDC]     = above_chroma_dc;
    assign mb[`LV_CBN_L_CAC]     = left_chroma_col;
    assign mb[`LV_CBN_A_CAC]     = above_chroma_row;

    wire [SEQ_COUNT-1:0] start_mask_reg;
    wire [          4:0] start_seq_reg;
    wire [          2:0] start_cat_reg;
    wire                 start_sig_reg;
    wire [          9:0] start_ctx_reg;
    wire [          4:0] start_after_seq_reg;
    wire                 start_after_none_reg;
    wire [          2:0] start_after_cat_reg;
    wire                 start_after_sig_reg;
    wire [          9:0] start_after_ctx_reg;

    lv_cabac_resid_start u_start (
        .clk                 (clk),
        .cbp_luma            (cbp_luma),
        .cbp_chroma          (cbp_chroma),
        .mb                  (mb),
        .start_mask_reg      (start_mask_reg),
        .start_seq_reg       (start_seq_reg),
        .start_cat_reg       (start_cat_reg),
        .start_sig_reg       (start_sig_reg),
        .start_ctx_reg       (start_ctx_reg),
        .start_after_seq_reg (start_after_seq_reg),
        .start_after_none_reg(start_after_none_reg),
        .start_after_cat_reg (start_after_cat_reg),
        .start_after_sig_reg (start_after_sig_reg),
        .start_after_ctx_reg (start_after_ctx_reg)
    );

    // ------------------------------------------------------------------------
    // Next coded block, a cycle ahead
    // ------------------------------------------------------------------------
    // The block after the current one and the context of its first bin are
    // registered with the state, so that a block end only selects them.
    reg  [4:0] after_seq_reg;
    reg        after_none_reg;
    reg  [2:0] after_cat_reg;
    reg        after_sig_reg;
    reg  [9:0] after_ctx_reg;

    // At a block end no flag is set, so the block after the next one is
    // found from registers.
    wire [4:0] end_seq;
    wire       end_none;
    wire [2:0] end_cat;
    wire       end_sig;
    wire [9:0] end_ctx;

    lv_cabac_blk_next u_end (
        .coded        (coded_reg),
        .from         (after_seq_reg + 5'd1),
        .cbf_luma     (cbf_luma_reg),
        .cbf_chroma_ac(cbf_chroma_ac_reg),
        .mb           (mb),
        .seq          (end_seq),
        .none         (end_none),
        .cat          (end_cat),
        .sig_first    (end_sig),
        .ctx          (end_ctx)
    );

    // ------------------------------------------------------------------------
    // Next state for either value of the first bin
    // ------------------------------------------------------------------------
    wire                     active_spec         [0:1];
    wire [              4:0] seq_spec            [0:1];
    wire [              2:0] phase_spec          [0:1];
    wire [              5:0] coef_spec           [0:1];
    wire [              6:0] count_spec          [0:1];
    wire [              3:0] abs_bin_spec        [0:1];
    wire [             16:0] abs_value_spec      [0:1];
    wire                     unary_spec          [0:1];
    wire [              4:0] k_spec              [0:1];
    wire [              4:0] fixed_left_spec     [0:1];
    wire [              2:0] gt1_spec            [0:1];
    wire [              2:0] eq1_spec            [0:1];
    wire [              6:0] ncoef_spec          [0:1];
    wire [             15:0] cbf_luma_spec       [0:1];
    wire                     cbf_dc_spec         [0:1];
    wire [              1:0] cbf_chroma_dc_spec  [0:1];
    wire [              7:0] cbf_chroma_ac_spec  [0:1];
    wire                     stack_push_spec     [0:1];
    wire [              5:0] stack_push_pos_spec [0:1];
    wire                     header_valid_spec   [0:1];
    wire [             63:0] header_data_spec    [0:1];
    wire [              5:0] header_reserve_spec [0:1];
    wire                     entry_valid_spec    [0:1];
    wire [              5:0] entry_slot_spec     [0:1];
    wire [             31:0] entry_data_spec     [0:1];
    wire                     entry_zero_high_spec[0:1];
    wire                     done_spec           [0:1];
    wire                     error_spec          [0:1];
    wire [     `LV_OP_W-1:0] op_mode_spec        [0:1];
    wire [`LV_CTX_IDX_W-1:0] ctx_spec            [0:1];
    wire                     suffix_error_spec   [0:1];
    wire [              2:0] cat_spec            [0:1];
    wire [              9:0] cbf_ctx_spec        [0:1];
    wire [              4:0] after_seq_spec      [0:1];
    wire                     after_none_spec     [0:1];
    wire [              2:0] after_cat_spec      [0:1];
    wire                     after_sig_spec      [0:1];
    wire [              9:0] after_ctx_spec      [0:1];
    reg                      suffix_error_reg;

    genvar spec;
    generate
        for (spec = 0; spec < 2; spec = spec + 1) begin : g_spec
            wire                        spec_bin0 = (spec != 0);
            wire                        spec_start = (spec != 0) ? start_if1 : start_if0;
            // Every result is used or registered only when the engine
            // advances, so advance is left out of the successor state. This
            // keeps it off the path into the next block's registers.
            wire                        start_now = spec_start;
            reg     [             15:0] cbf_luma_body;
            reg     [              7:0] cbf_chroma_ac_body;
            reg     [              2:0] cat_next;
            reg     [              9:0] cbf_ctx_next;
            reg                         active_next;
            reg     [              4:0] seq_next;
            reg     [              2:0] phase_next;
            reg     [              5:0] coef_next;
            reg     [              6:0] count_next;
            reg     [              3:0] abs_bin_next;
            reg     [             16:0] abs_value_next;
            reg                         unary_next;
            reg     [              4:0] k_next;
            reg     [              4:0] fixed_left_next;
            reg     [              2:0] gt1_next;
            reg     [              2:0] eq1_next;
            reg     [              6:0] ncoef_next;
            reg     [             15:0] cbf_luma_next;
            reg                         cbf_dc_next;
            reg     [              1:0] cbf_chroma_dc_next;
            reg     [              7:0] cbf_chroma_ac_next;
            reg                         stack_push;
            reg     [              5:0] stack_push_pos;
            reg                         out_header_valid;
            reg     [             63:0] out_header_data;
            reg     [              5:0] out_header_reserve;
            reg                         out_entry_valid;
            reg     [              5:0] out_entry_slot;
            reg     [             31:0] out_entry_data;
            reg                         out_entry_zero_high;
            reg                         done;
            reg                         error;
            reg     [     `LV_OP_W-1:0] op_mode_next;
            reg     [`LV_CTX_IDX_W-1:0] ctx_next;

            reg     [             31:0] entry;
            reg     [             15:0] level_abs;
            reg                         suffix_exit;
            reg                         suffix_error;
            reg                         block_end;
            integer                     n;
            wire                        ueg_unary;
            wire    [              4:0] ueg_k;
            wire    [              4:0] ueg_fixed_left;
            wire    [             16:0] ueg_value;
            wire                        ueg_done;
            wire                        ueg_error;

            // Level suffix, k = 0
            lv_cabac_ueg #(
                .K_MAX    (SUFFIX_K_MAX),
                .VALUE_MAX(LEVEL_MAX)
            ) u_suffix (
                .bin0           (spec_bin0),
                .bin1           (bin1),
                .unary          (unary_reg),
                .k              (k_reg),
                .fixed_left     (fixed_left_reg),
                .value          (abs_value_reg),
                .unary_next     (ueg_unary),
                .k_next         (ueg_k),
                .fixed_left_next(ueg_fixed_left),
                .value_next     (ueg_value),
                .done           (ueg_done),
                .error          (ueg_error)
            );

            always @* begin
                active_next         = active_reg;
                seq_next            = seq_reg;
                phase_next          = phase_reg;
                coef_next           = coef_reg;
                count_next          = count_reg;
                abs_bin_next        = abs_bin_reg;
                abs_value_next      = abs_value_reg;
                unary_next          = unary_reg;
                k_next              = k_reg;
                fixed_left_next     = fixed_left_reg;
                gt1_next            = gt1_reg;
                eq1_next            = eq1_reg;
                ncoef_next          = ncoef_reg;
                cbf_luma_next       = cbf_luma_reg;
                cbf_dc_next         = cbf_dc_reg;
                cbf_chroma_dc_next  = cbf_chroma_dc_reg;
                cbf_chroma_ac_next  = cbf_chroma_ac_reg;
                stack_push          = 1'b0;
                stack_push_pos      = coef_reg;
                out_header_valid    = 1'b0;
                out_header_data     = 64'h0;
                out_header_reserve  = 6'd0;
                out_entry_valid     = 1'b0;
                out_entry_slot      = 6'd0;
                out_entry_data      = 32'h0;
                out_entry_zero_high = 1'b0;
                done                = 1'b0;
                error               = 1'b0;
                entry               = 32'h0;
                level_abs           = abs_value_reg[15:0] + 16'd1;
                suffix_exit         = 1'b0;
                suffix_error        = 1'b0;
                block_end           = 1'b0;
                cat_next            = cat_reg;
                cbf_ctx_next        = cbf_ctx_reg;

                if (active_reg && enable) begin
                    case (phase_reg)
                        PH_CBF: begin
                            if (spec_bin0) begin
                                phase_next = PH_SIG;
                                coef_next  = 6'd0;
                                count_next = 7'd0;
                                if (seq_reg == SEQ_LUMA_DC) begin
                                    cbf_dc_next = 1'b1;
                                end else if (seq_reg < SEQ_CB_DC) begin
                                    cbf_luma_next[luma_raster(seq_reg[3:0]-4'd1)] = 1'b1;
                                end else if (seq_reg < SEQ_CB_AC0) begin
                                    cbf_chroma_dc_next[seq_reg[0]?1'b0 : 1'b1] = 1'b1;
                                end else begin
                                    cbf_chroma_ac_next[seq_reg[2:0]-3'd3] = 1'b1;
                                end
                            end else begin
                                block_end = 1'b1;
                            end
                        end
                        PH_SIG: begin
                            if (spec_bin0) begin
                                stack_push     = 1'b1;
                                stack_push_pos = coef_reg;
                                count_next     = count_reg + 7'd1;
                                phase_next     = PH_LAST;
                            end else if (coef_reg == cur_last_index - 6'd1) begin
                                stack_push     = 1'b1;
                                stack_push_pos = cur_last_index;
                                count_next     = count_reg + 7'd1;
                                phase_next     = PH_ABS;
                            end else begin
                                coef_next = coef_reg + 6'd1;
                            end
                        end
                        PH_LAST: begin
                            if (spec_bin0) begin
                                phase_next = PH_ABS;
                            end else if (coef_reg == cur_last_index - 6'd1) begin
                                stack_push     = 1'b1;
                                stack_push_pos = cur_last_index;
                                count_next     = count_reg + 7'd1;
                                phase_next     = PH_ABS;
                            end else begin
                                coef_next  = coef_reg + 6'd1;
                                phase_next = PH_SIG;
                            end
                        end
                        PH_ABS: begin
                            if (!spec_bin0) begin
                                abs_value_next = {13'd0, abs_bin_reg};
                                phase_next     = PH_SIGN;
                            end else if (abs_bin_reg == 4'd13) begin
                                abs_value_next  = 17'd14;
                                unary_next      = 1'b1;
                                k_next          = 5'd0;
                                fixed_left_next = 5'd0;
                                phase_next      = PH_SUFFIX;
                            end else begin
                                abs_bin_next = abs_bin_reg + 4'd1;
                            end
                        end
                        PH_SUFFIX: begin
                            abs_value_next  = ueg_value;
                            unary_next      = ueg_unary;
                            k_next          = ueg_k;
                            fixed_left_next = ueg_fixed_left;
                            suffix_exit     = ueg_done;
                            suffix_error    = ueg_error;
                        end
                        default: begin
                            // Sign, then the entry goes out
                            if ((abs_value_reg == LEVEL_MAX) && !spec_bin0) begin
                                error = 1'b1;
                            end
                            entry[`LV_COEF_POS]   = stack_top + cur_pos_offset;
                            entry[`LV_COEF_LEVEL] = spec_bin0 ? (16'd0 - level_abs) : level_abs;
                            // Levels come highest position first, so each entry takes
                            // its slot from the end of the block.
                            out_entry_valid       = 1'b1;
                            out_entry_slot        = count_reg[5:0] - 6'd1;
                            out_entry_data        = entry;
                            out_entry_zero_high   = (count_reg == ncoef_reg) && ncoef_reg[0];
                            if (abs_value_reg == 17'd0) begin
                                eq1_next = (eq1_reg == 3'd4) ? eq1_reg : eq1_reg + 3'd1;
                            end else begin
                                gt1_next = (gt1_reg == 3'd4) ? gt1_reg : gt1_reg + 3'd1;
                            end
                            count_next   = count_reg - 7'd1;
                            abs_bin_next = 4'd0;
                            if (count_reg == 7'd1) begin
                                block_end = 1'b1;
                            end else begin
                                phase_next = PH_ABS;
                            end
                        end
                    endcase

                    // Block header once the significance map is complete
                    if (((phase_reg == PH_SIG) || (phase_reg == PH_LAST)) && (phase_next == PH_ABS)) begin
                        out_header_valid               = 1'b1;
                        out_header_data                = 64'h0;
                        out_header_data[`LV_BLK_CAT]   = cur_cat_code;
                        out_header_data[`LV_BLK_IDX]   = cur_blk_idx;
                        out_header_data[`LV_BLK_NCOEF] = count_next;
                        out_header_reserve             = count_next[6:1] + {5'd0, count_next[0]};
                        ncoef_next                     = count_next;
                        abs_bin_next                   = 4'd0;
                        gt1_next                       = 3'd0;
                        eq1_next                       = 3'd0;
                    end

                    if (block_end) begin
                        coef_next = 6'd0;
                        count_next = 7'd0;
                        seq_next = after_seq_reg;
                        cat_next = after_cat_reg;
                        cbf_ctx_next = after_ctx_reg;
                        if (after_none_reg) begin
                            active_next = 1'b0;
                            done        = 1'b1;
                        end else if (after_sig_reg) begin
                            phase_next = PH_SIG;
                        end else begin
                            phase_next = PH_CBF;
                        end
                    end
                end

                cbf_luma_body      = cbf_luma_next;
                cbf_chroma_ac_body = cbf_chroma_ac_next;

                // A new MB takes over the state
                if (start_now) begin
                    active_next = 1'b1;
                    seq_next = start_seq_reg;
                    cat_next = start_cat_reg;
                    cbf_ctx_next = start_ctx_reg;
                    phase_next = start_sig_reg ? PH_SIG : PH_CBF;
                    coef_next = 6'd0;
                    count_next = 7'd0;
                    gt1_next = 3'd0;
                    eq1_next = 3'd0;
                    cbf_luma_next = 16'h0;
                    cbf_dc_next = 1'b0;
                    cbf_chroma_dc_next = 2'b00;
                    cbf_chroma_ac_next = 8'h0;
                    if (mb_t8x8) begin
                        for (n = 0; n < 16; n = n + 1) begin
                            cbf_luma_next[n] = cbp_luma[{n[3], n[1]}];
                        end
                    end
                end
            end

            // ------------------------------------------------------------------------
            // Block after, within the same block
            // ------------------------------------------------------------------------
            // The flag just decoded may be a neighbor of the block after, so
            // its context is formed again.
            wire [4:0] stay_seq;
            wire       stay_none;
            wire [2:0] stay_cat;
            wire       stay_sig;
            wire [9:0] stay_ctx;

            lv_cabac_blk_next u_stay (
                .coded        (coded_reg),
                .from         (after_seq_reg),
                .cbf_luma     (cbf_luma_body),
                .cbf_chroma_ac(cbf_chroma_ac_body),
                .mb           (mb),
                .seq          (stay_seq),
                .none         (stay_none),
                .cat          (stay_cat),
                .sig_first    (stay_sig),
                .ctx          (stay_ctx)
            );

            /* verilator lint_off UNUSEDSIGNAL */
            wire unused_stay = ^{stay_seq, stay_none, stay_cat, stay_sig};
            /* verilator lint_on UNUSEDSIGNAL */

            // ------------------------------------------------------------------------
            // Context of the next bin
            // ------------------------------------------------------------------------
            // A new block takes the registered context of its first bin, so
            // only the bins inside a block form theirs here.
            wire [9:0] map_ctx;
            wire [9:0] level_ctx;

            lv_cabac_coef_ctx u_coef_ctx (
                .cat      (cur_cat),
                .coef     (coef_next),
                .last     (phase_next == PH_LAST),
                .abs_bin  (abs_bin_next),
                .gt1      (gt1_next),
                .eq1      (eq1_next),
                .map_ctx  (map_ctx),
                .level_ctx(level_ctx)
            );

            always @* begin
                op_mode_next = `LV_OP_NONE;
                ctx_next     = 10'd0;
                if (active_next && (start_now || block_end)) begin
                    op_mode_next = `LV_OP_REG;
                    ctx_next     = cbf_ctx_next;
                end else if (active_next) begin
                    case (phase_next)
                        PH_CBF: begin
                            op_mode_next = `LV_OP_REG;
                            ctx_next     = cbf_ctx_reg;
                        end
                        PH_SIG, PH_LAST: begin
                            op_mode_next = `LV_OP_REG;
                            ctx_next     = map_ctx;
                        end
                        PH_ABS: begin
                            op_mode_next = `LV_OP_REG;
                            ctx_next     = level_ctx;
                        end
                        PH_SUFFIX: begin
                            op_mode_next = ((unary_next && (k_next != 5'd0)) ||
                                            (!unary_next && (fixed_left_next >= 5'd2))) ?
                                `LV_OP_BYP2 : `LV_OP_BYP1;
                        end
                        default: begin
                            op_mode_next = `LV_OP_BYP1;
                        end
                    endcase
                end
            end

            assign cat_spec[spec] = cat_next;
            assign cbf_ctx_spec[spec] = cbf_ctx_next;
            assign after_seq_spec[spec] = spec_start ? start_after_seq_reg :
                (block_end ? end_seq : after_seq_reg);
            assign after_none_spec[spec] = spec_start ? start_after_none_reg :
                (block_end ? end_none : after_none_reg);
            assign after_cat_spec[spec] = spec_start ? start_after_cat_reg :
                (block_end ? end_cat : after_cat_reg);
            assign after_sig_spec[spec] = spec_start ? start_after_sig_reg :
                (block_end ? end_sig : after_sig_reg);
            assign after_ctx_spec[spec] = spec_start ? start_after_ctx_reg :
                (block_end ? end_ctx : stay_ctx);
            assign active_spec[spec] = active_next;
            assign seq_spec[spec] = seq_next;
            // The suffix's way out and its range checks depend on the second
            // bypass bin, so they are kept out of the next context and the
            // errors. The bin after a suffix is always bypass.
            assign phase_spec[spec] = (suffix_exit && (phase_next == PH_SUFFIX)) ? PH_SIGN :
                phase_next;
            assign suffix_error_spec[spec] = suffix_error;
            assign coef_spec[spec] = coef_next;
            assign count_spec[spec] = count_next;
            assign abs_bin_spec[spec] = abs_bin_next;
            assign abs_value_spec[spec] = abs_value_next;
            assign unary_spec[spec] = unary_next;
            assign k_spec[spec] = k_next;
            assign fixed_left_spec[spec] = fixed_left_next;
            assign gt1_spec[spec] = gt1_next;
            assign eq1_spec[spec] = eq1_next;
            assign ncoef_spec[spec] = ncoef_next;
            assign cbf_luma_spec[spec] = cbf_luma_next;
            assign cbf_dc_spec[spec] = cbf_dc_next;
            assign cbf_chroma_dc_spec[spec] = cbf_chroma_dc_next;
            assign cbf_chroma_ac_spec[spec] = cbf_chroma_ac_next;
            assign stack_push_spec[spec] = stack_push;
            assign stack_push_pos_spec[spec] = stack_push_pos;
            assign header_valid_spec[spec] = out_header_valid;
            assign header_data_spec[spec] = out_header_data;
            assign header_reserve_spec[spec] = out_header_reserve;
            assign entry_valid_spec[spec] = out_entry_valid;
            assign entry_slot_spec[spec] = out_entry_slot;
            assign entry_data_spec[spec] = out_entry_data;
            assign entry_zero_high_spec[spec] = out_entry_zero_high;
            assign done_spec[spec] = done;
            assign error_spec[spec] = error || suffix_error_reg;
            assign op_mode_spec[spec] = op_mode_next;
            assign ctx_spec[spec] = ctx_next;
        end
    endgenerate

    assign header_valid = header_valid_spec[bin0];
    assign header_data = header_data_spec[bin0];
    assign header_reserve = header_reserve_spec[bin0];
    assign entry_valid = entry_valid_spec[bin0];
    assign entry_slot = entry_slot_spec[bin0];
    assign entry_data = entry_data_spec[bin0];
    assign entry_zero_high = entry_zero_high_spec[bin0];
    assign done_if0 = done_spec[0];
    assign done_if1 = done_spec[1];
    assign error_if0 = error_spec[0];
    assign error_if1 = error_spec[1];
    assign op_mode_if0 = op_mode_spec[0];
    assign op_mode_if1 = op_mode_spec[1];
    assign ctx_if0 = ctx_spec[0];
    assign ctx_if1 = ctx_spec[1];
    wire start_taken = bin0 ? start_if1 : start_if0;
    wire error_taken = error_spec[bin0];

    // ------------------------------------------------------------------------
    // State update
    // ------------------------------------------------------------------------
    // A bad level suffix is raised as an error on the bin after it.
    assign error_pending = suffix_error_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            suffix_error_reg <= 1'b0;
        end else if (advance) begin
            suffix_error_reg <= suffix_error_spec[bin0] && !cancel;
        end
    end

    always @(posedge clk) begin
        if (stack_push_spec[bin0] && advance && enable) begin
            stack_mem[count_reg[5:0]] <= stack_push_pos_spec[bin0];
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            active_reg        <= 1'b0;
            coded_reg         <= {SEQ_COUNT{1'b0}};
            seq_reg           <= 5'd0;
            phase_reg         <= PH_CBF;
            coef_reg          <= 6'd0;
            count_reg         <= 7'd0;
            abs_bin_reg       <= 4'd0;
            abs_value_reg     <= 17'd0;
            unary_reg         <= 1'b0;
            k_reg             <= 5'd0;
            fixed_left_reg    <= 5'd0;
            gt1_reg           <= 3'd0;
            eq1_reg           <= 3'd0;
            ncoef_reg         <= 7'd0;
            cbf_luma_reg      <= 16'h0;
            cbf_dc_reg        <= 1'b0;
            cbf_chroma_dc_reg <= 2'b00;
            cbf_chroma_ac_reg <= 8'h0;
            cat_reg           <= 3'd0;
            cbf_ctx_reg       <= 10'd0;
            after_seq_reg     <= 5'd0;
            after_none_reg    <= 1'b1;
            after_cat_reg     <= 3'd0;
            after_sig_reg     <= 1'b0;
            after_ctx_reg     <= 10'd0;
        end else if (advance && !cancel && (enable || start_taken)) begin
            if (start_taken) begin
                coded_reg <= start_mask_reg;
            end
            cat_reg           <= cat_spec[bin0];
            cbf_ctx_reg       <= cbf_ctx_spec[bin0];
            after_seq_reg     <= after_seq_spec[bin0];
            after_none_reg    <= after_none_spec[bin0];
            after_cat_reg     <= after_cat_spec[bin0];
            after_sig_reg     <= after_sig_spec[bin0];
            after_ctx_reg     <= after_ctx_spec[bin0];
            active_reg        <= active_spec[bin0] && !error_taken;
            seq_reg           <= seq_spec[bin0];
            phase_reg         <= phase_spec[bin0];
            coef_reg          <= coef_spec[bin0];
            count_reg         <= count_spec[bin0];
            abs_bin_reg       <= abs_bin_spec[bin0];
            abs_value_reg     <= abs_value_spec[bin0];
            unary_reg         <= unary_spec[bin0];
            k_reg             <= k_spec[bin0];
            fixed_left_reg    <= fixed_left_spec[bin0];
            gt1_reg           <= gt1_spec[bin0];
            eq1_reg           <= eq1_spec[bin0];
            ncoef_reg         <= ncoef_spec[bin0];
            cbf_luma_reg      <= cbf_luma_spec[bin0];
            cbf_dc_reg        <= cbf_dc_spec[bin0];
            cbf_chroma_dc_reg <= cbf_chroma_dc_spec[bin0];
            cbf_chroma_ac_reg <= cbf_chroma_ac_spec[bin0];
        end
    end

endmodule
