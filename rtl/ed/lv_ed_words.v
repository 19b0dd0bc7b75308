// ============================================================================
// lv_ed_words.v : entropy decoder record words and their select
// ============================================================================
`include "lv_defs.vh"

module lv_ed_words (
    input  wire [     `LV_TAG_W-1:0] tag_reg,
    input  wire [     `LV_MBX_W-1:0] width_mbs,
    input  wire [     `LV_MBY_W-1:0] height_mbs,
    // Flags that the picture record does not carry
    // verilator lint_off UNUSEDSIGNAL
    input  wire [   `LV_FLAGS_W-1:0] desc_flags_reg,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [ `LV_DPB_CNT_W-1:0] desc_num_dpb_reg,
    input  wire [               4:0] desc_cqp_offset_reg,
    input  wire [               4:0] desc_cqp_offset2_reg,
    input  wire [     `LV_POC_W-1:0] desc_poc_reg,
    input  wire [               4:0] beat_index_reg,
    input  wire [    `LV_MEM_DW-1:0] beat_data_reg,
    input  wire [               1:0] word_index_reg,
    input  wire [  `LV_MBADDR_W-1:0] rec_mb_count,
    input  wire [   `LV_FLAGS_W-1:0] eop_flags_reg,
    output wire                      beat_words,
    output wire [               1:0] beat_last_word,
    // Record word select
    input  wire                      own_pic,
    input  wire                      own_eop,
    input  wire                      in_hdr,
    input  wire                      in_data,
    input  wire                      cabac,
    input  wire                      hdr_rw_valid,
    input  wire [`LV_REC_WORD_W-1:0] hdr_rw_data,
    input  wire                      hdr_rw_last,
    input  wire                      cabac_rw_valid,
    input  wire [`LV_REC_WORD_W-1:0] cabac_rw_data,
    input  wire                      cabac_rw_last,
    input  wire                      cavlc_rw_valid,
    input  wire [`LV_REC_WORD_W-1:0] cavlc_rw_data,
    input  wire                      cavlc_rw_last,
    output reg                       rw_valid,
    output reg  [`LV_REC_WORD_W-1:0] rw_data,
    output reg                       rw_last
);

    localparam [4:0] BEAT_PIC = 5'd1;
    localparam [4:0] BEAT_DPB_FIRST = 5'd2;
    localparam [4:0] BEAT_DPB_LAST = 5'd5;
    localparam [4:0] BEAT_SL_FIRST = 5'd8;
    localparam [4:0] BEAT_SL_LAST = 5'd14;

    localparam [63:0] FLAT_SCALING = {8{8'd16}};

    reg [63:0] pic_word;
    wire [63:0] eop_word;

    // ------------------------------------------------------------------------
    // Picture record from the descriptor beats
    // ------------------------------------------------------------------------
    wire beat_dpb = (beat_index_reg >= BEAT_DPB_FIRST) && (beat_index_reg <= BEAT_DPB_LAST);
    wire beat_sl = (beat_index_reg >= BEAT_SL_FIRST) && (beat_index_reg <= BEAT_SL_LAST);
    assign beat_last_word = (beat_index_reg == BEAT_PIC) ? 2'd1 : 2'd3;
    assign beat_words = (beat_index_reg == BEAT_PIC) || beat_dpb || beat_sl;
    wire [63:0] beat_word = beat_data_reg[{word_index_reg, 6'd0}+:64];
    wire [ 3:0] dpb_entry = {beat_index_reg[1:0] - 2'd2, word_index_reg};

    wire [63:0] pic_word0;
    assign pic_word0[`LV_REC_TYPE]        = `LV_REC_PIC;
    assign pic_word0[`LV_REC_LEN]         = `LV_PIC_WORDS;
    assign pic_word0[`LV_PIC_TAG]         = tag_reg;
    assign pic_word0[`LV_PIC_WIDTH]       = width_mbs;
    assign pic_word0[`LV_PIC_HEIGHT]      = height_mbs;
    assign pic_word0[`LV_PIC_IDR]         = desc_flags_reg[`LV_DF_IDR];
    assign pic_word0[`LV_PIC_REFERENCE]   = desc_flags_reg[`LV_DF_REFERENCE];
    assign pic_word0[`LV_PIC_CABAC]       = desc_flags_reg[`LV_DF_CABAC];
    assign pic_word0[`LV_PIC_T8X8_MODE]   = desc_flags_reg[`LV_DF_T8X8_MODE];
    assign pic_word0[`LV_PIC_CIP]         = desc_flags_reg[`LV_DF_CIP];
    assign pic_word0[`LV_PIC_DIRECT_8X8]  = desc_flags_reg[`LV_DF_DIRECT_8X8];
    assign pic_word0[`LV_PIC_WP_FLAG]     = desc_flags_reg[`LV_DF_WP_FLAG];
    assign pic_word0[`LV_PIC_WBIPRED]     = desc_flags_reg[`LV_DF_WBIPRED];
    assign pic_word0[`LV_PIC_NUM_DPB]     = desc_num_dpb_reg;
    assign pic_word0[`LV_PIC_CQP_OFFSET]  = desc_cqp_offset_reg;
    assign pic_word0[`LV_PIC_CQP_OFFSET2] = desc_cqp_offset2_reg;
    assign pic_word0[`LV_PIC_SCALING]     = desc_flags_reg[`LV_DF_SCALING];
    assign pic_word0[3:0]                 = 4'd0;

    wire [1:0] dpb_mark = beat_word[`LV_DE_MARK];
    wire dpb_used = ({1'b0, dpb_entry} < desc_num_dpb_reg) && (dpb_mark != `LV_MARK_UNUSED);
    wire [63:0] dpb_word = {
        29'd0, 1'b0, dpb_used && (dpb_mark == `LV_MARK_LONG), dpb_used, beat_word[63:32]
    };

    always @(*) begin
        if (beat_index_reg == BEAT_PIC) begin
            pic_word = (word_index_reg == 2'd0) ? pic_word0 : {32'd0, desc_poc_reg};
        end else if (beat_dpb) begin
            pic_word = dpb_word;
        end else begin
            pic_word = desc_flags_reg[`LV_DF_SCALING] ? beat_word : FLAT_SCALING;
        end
    end

    // ------------------------------------------------------------------------
    // End-of-picture record
    // ------------------------------------------------------------------------
    assign eop_word[`LV_REC_TYPE]     = `LV_REC_EOP;
    assign eop_word[`LV_REC_LEN]      = 9'd1;
    assign eop_word[`LV_EOP_TAG]      = tag_reg;
    assign eop_word[`LV_EOP_MB_COUNT] = rec_mb_count;
    assign eop_word[29:16]            = 14'd0;
    assign eop_word[`LV_EOP_FLAGS]    = eop_flags_reg;

    // ------------------------------------------------------------------------
    // Record word select
    // ------------------------------------------------------------------------
    always @(*) begin
        if (own_pic) begin
            rw_valid = 1'b1;
            rw_data  = pic_word;
            rw_last  = (beat_index_reg == BEAT_SL_LAST) && (word_index_reg == 2'd3);
        end else if (own_eop) begin
            rw_valid = 1'b1;
            rw_data  = eop_word;
            rw_last  = 1'b1;
        end else if (in_hdr) begin
            rw_valid = hdr_rw_valid;
            rw_data  = hdr_rw_data;
            rw_last  = hdr_rw_last;
        end else if (in_data) begin
            rw_valid = cabac ? cabac_rw_valid : cavlc_rw_valid;
            rw_data  = cabac ? cabac_rw_data : cavlc_rw_data;
            rw_last  = cabac ? cabac_rw_last : cavlc_rw_last;
        end else begin
            rw_valid = 1'b0;
            rw_data  = {`LV_REC_WORD_W{1'b0}};
            rw_last  = 1'b0;
        end
    end

endmodule
