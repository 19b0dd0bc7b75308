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
    input  wire                     start_armed,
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
    output wire [              1:0] inc_if0,
    output wire [              1:0] inc_if1,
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
    // Block sequence and first phase
    // ------------------------------------------------------------------------
    localparam SEQ_LUMA0 = 5'd1;
    localparam SEQ_CB_DC = 5'd17;
    localparam SEQ_CR_DC = 5'd18;
    localparam SEQ_CB_AC0 = 5'd19;
    localparam SEQ_CR_AC0 = 5'd23;
    localparam SEQ_COUNT = 27;

    localparam PH_CBF = 3'd0;
    localparam PH_SIGN = 3'd5;

    localparam LEVEL_MAX = 17'd32767;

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

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------
    reg                       active_reg;
    reg [      SEQ_COUNT-1:0] coded_reg;
    reg [                4:0] seq_reg;
    reg [                2:0] phase_reg;
    reg [                5:0] coef_reg;
    reg [                6:0] count_reg;
    reg [                3:0] abs_bin_reg;
    reg [               16:0] abs_value_reg;
    reg                       unary_reg;
    reg [                4:0] k_reg;
    reg [                4:0] fixed_left_reg;
    reg [                2:0] gt1_reg;
    reg [                2:0] eq1_reg;
    reg [                6:0] ncoef_reg;
    reg [               15:0] cbf_luma_reg;
    reg                       cbf_dc_reg;
    reg [                1:0] cbf_chroma_dc_reg;
    reg [                7:0] cbf_chroma_ac_reg;
    reg [                5:0] stack_mem         [0:63];
    reg [                2:0] cat_reg;
    reg [`LV_CTX_FIRST_W-1:0] cbf_ctx_reg;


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

    wire [      SEQ_COUNT-1:0] start_mask_reg;
    wire [                4:0] start_seq_reg;
    wire [                2:0] start_cat_reg;
    wire                       start_sig_reg;
    wire [`LV_CTX_FIRST_W-1:0] start_ctx_reg;
    wire [                4:0] start_after_seq_reg;
    wire                       start_after_none_reg;
    wire [                2:0] start_after_cat_reg;
    wire                       start_after_sig_reg;
    wire [`LV_CTX_FIRST_W-1:0] start_after_ctx_reg;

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
    reg  [                4:0] after_seq_reg;
    reg                        after_none_reg;
    reg  [                2:0] after_cat_reg;
    reg                        after_sig_reg;
    reg  [`LV_CTX_FIRST_W-1:0] after_ctx_reg;

    // At a block end no flag is set, so the block after the next one is
    // found from registers.
    wire [                4:0] end_seq;
    wire                       end_none;
    wire [                2:0] end_cat;
    wire                       end_sig;
    wire [`LV_CTX_FIRST_W-1:0] end_ctx;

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
    wire                       active_spec         [0:1];
    wire [                4:0] seq_spec            [0:1];
    wire [                2:0] phase_spec          [0:1];
    wire [                5:0] coef_spec           [0:1];
    wire [                6:0] count_spec          [0:1];
    wire [                3:0] abs_bin_spec        [0:1];
    wire [               16:0] abs_value_spec      [0:1];
    wire                       unary_spec          [0:1];
    wire [                4:0] k_spec              [0:1];
    wire [                4:0] fixed_left_spec     [0:1];
    wire [                2:0] gt1_spec            [0:1];
    wire [                2:0] eq1_spec            [0:1];
    wire [                6:0] ncoef_spec          [0:1];
    wire [               15:0] cbf_luma_spec       [0:1];
    wire                       cbf_dc_spec         [0:1];
    wire [                1:0] cbf_chroma_dc_spec  [0:1];
    wire [                7:0] cbf_chroma_ac_spec  [0:1];
    wire                       stack_push_spec     [0:1];
    wire [                5:0] stack_push_pos_spec [0:1];
    wire                       header_valid_spec   [0:1];
    wire [               63:0] header_data_spec    [0:1];
    wire [                5:0] header_reserve_spec [0:1];
    wire                       entry_valid_spec    [0:1];
    wire [                5:0] entry_slot_spec     [0:1];
    wire [               31:0] entry_data_spec     [0:1];
    wire                       entry_zero_high_spec[0:1];
    wire                       done_spec           [0:1];
    wire                       error_spec          [0:1];
    wire [       `LV_OP_W-1:0] op_mode_spec        [0:1];
    wire [  `LV_CTX_IDX_W-1:0] ctx_spec            [0:1];
    wire [                1:0] inc_spec            [0:1];
    wire                       suffix_error_spec   [0:1];
    wire [                2:0] cat_spec            [0:1];
    wire [`LV_CTX_FIRST_W-1:0] cbf_ctx_spec        [0:1];
    wire [                4:0] after_seq_spec      [0:1];
    wire                       after_none_spec     [0:1];
    wire [                2:0] after_cat_spec      [0:1];
    wire                       after_sig_spec      [0:1];
    wire [`LV_CTX_FIRST_W-1:0] after_ctx_spec      [0:1];
    reg                        suffix_error_reg;
    wire                       suffix_failed;

    genvar spec;
    generate
        for (spec = 0; spec < 2; spec = spec + 1) begin : g_spec
            lv_cabac_resid_next #(
                .BIN(spec)
            ) u_next (
                .enable               (enable),
                .start                ((spec != 0) ? start_if1 : start_if0),
                .start_armed          (start_armed),
                .bin1                 (bin1),
                .cbp_luma             (cbp_luma),
                .mb_t8x8              (mb_t8x8),
                .mb                   (mb),
                .coded_reg            (coded_reg),
                .active_reg           (active_reg),
                .seq_reg              (seq_reg),
                .phase_reg            (phase_reg),
                .coef_reg             (coef_reg),
                .count_reg            (count_reg),
                .abs_bin_reg          (abs_bin_reg),
                .abs_value_reg        (abs_value_reg),
                .unary_reg            (unary_reg),
                .k_reg                (k_reg),
                .fixed_left_reg       (fixed_left_reg),
                .gt1_reg              (gt1_reg),
                .eq1_reg              (eq1_reg),
                .ncoef_reg            (ncoef_reg),
                .cbf_luma_reg         (cbf_luma_reg),
                .cbf_dc_reg           (cbf_dc_reg),
                .cbf_chroma_dc_reg    (cbf_chroma_dc_reg),
                .cbf_chroma_ac_reg    (cbf_chroma_ac_reg),
                .cat_reg              (cat_reg),
                .cbf_ctx_reg          (cbf_ctx_reg),
                .suffix_failed        (suffix_failed),
                .after_seq_reg        (after_seq_reg),
                .after_none_reg       (after_none_reg),
                .after_cat_reg        (after_cat_reg),
                .after_sig_reg        (after_sig_reg),
                .after_ctx_reg        (after_ctx_reg),
                .end_seq              (end_seq),
                .end_none             (end_none),
                .end_cat              (end_cat),
                .end_sig              (end_sig),
                .end_ctx              (end_ctx),
                .start_seq_reg        (start_seq_reg),
                .start_cat_reg        (start_cat_reg),
                .start_sig_reg        (start_sig_reg),
                .start_ctx_reg        (start_ctx_reg),
                .start_after_seq_reg  (start_after_seq_reg),
                .start_after_none_reg (start_after_none_reg),
                .start_after_cat_reg  (start_after_cat_reg),
                .start_after_sig_reg  (start_after_sig_reg),
                .start_after_ctx_reg  (start_after_ctx_reg),
                .cur_cat              (cur_cat),
                .cur_last_index       (cur_last_index),
                .cur_pos_offset       (cur_pos_offset),
                .cur_cat_code         (cur_cat_code),
                .cur_blk_idx          (cur_blk_idx),
                .stack_top            (stack_top),
                .cat_after            (cat_spec[spec]),
                .cbf_ctx_after        (cbf_ctx_spec[spec]),
                .after_seq_after      (after_seq_spec[spec]),
                .after_none_after     (after_none_spec[spec]),
                .after_cat_after      (after_cat_spec[spec]),
                .after_sig_after      (after_sig_spec[spec]),
                .after_ctx_after      (after_ctx_spec[spec]),
                .active_after         (active_spec[spec]),
                .seq_after            (seq_spec[spec]),
                .phase_after          (phase_spec[spec]),
                .suffix_error_after   (suffix_error_spec[spec]),
                .coef_after           (coef_spec[spec]),
                .count_after          (count_spec[spec]),
                .abs_bin_after        (abs_bin_spec[spec]),
                .abs_value_after      (abs_value_spec[spec]),
                .unary_after          (unary_spec[spec]),
                .k_after              (k_spec[spec]),
                .fixed_left_after     (fixed_left_spec[spec]),
                .gt1_after            (gt1_spec[spec]),
                .eq1_after            (eq1_spec[spec]),
                .ncoef_after          (ncoef_spec[spec]),
                .cbf_luma_after       (cbf_luma_spec[spec]),
                .cbf_dc_after         (cbf_dc_spec[spec]),
                .cbf_chroma_dc_after  (cbf_chroma_dc_spec[spec]),
                .cbf_chroma_ac_after  (cbf_chroma_ac_spec[spec]),
                .stack_push_after     (stack_push_spec[spec]),
                .stack_push_pos_after (stack_push_pos_spec[spec]),
                .header_valid_after   (header_valid_spec[spec]),
                .header_data_after    (header_data_spec[spec]),
                .header_reserve_after (header_reserve_spec[spec]),
                .entry_valid_after    (entry_valid_spec[spec]),
                .entry_slot_after     (entry_slot_spec[spec]),
                .entry_data_after     (entry_data_spec[spec]),
                .entry_zero_high_after(entry_zero_high_spec[spec]),
                .done_after           (done_spec[spec]),
                .error_after          (error_spec[spec]),
                .op_mode_after        (op_mode_spec[spec]),
                .ctx_after            (ctx_spec[spec]),
                .inc_after            (inc_spec[spec])
            );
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
    assign inc_if0 = inc_spec[0];
    assign inc_if1 = inc_spec[1];
    wire start_taken = bin0 ? start_if1 : start_if0;
    wire error_taken = error_spec[bin0];

    // ------------------------------------------------------------------------
    // State update
    // ------------------------------------------------------------------------
    // A bad level suffix is raised as an error on the bin after it. A level
    // past the limit is found there from the value register, which keeps the
    // suffix sum off the path into the error flag. The limit term needs the
    // enable, because after an overrun the state of the cancelled bin stays
    // until the next start, which it would otherwise fail.
    assign suffix_failed = suffix_error_reg ||
        (active_reg && enable && (phase_reg == PH_SIGN) && (abs_value_reg > LEVEL_MAX));
    assign error_pending = suffix_failed;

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
            cbf_ctx_reg       <= {`LV_CTX_FIRST_W{1'b0}};
            after_seq_reg     <= 5'd0;
            after_none_reg    <= 1'b1;
            after_cat_reg     <= 3'd0;
            after_sig_reg     <= 1'b0;
            after_ctx_reg     <= {`LV_CTX_FIRST_W{1'b0}};
        end else if (advance && (enable || start_taken)) begin
            // The cancel of an overrun comes as late as the bin, so it is kept
            // out of these registers and the cancelled bin is taken as
            // decoded. The next start loads them again.
            active_reg <= active_spec[bin0] && !error_taken;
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
