// ============================================================================
// lv_cabac_mb_words.v : MB, PCM and error record words
// ============================================================================
`include "lv_defs.vh"
`include "lv_cabac_mb_defs.vh"

module lv_cabac_mb_words (
    input  wire [`LV_MBS_W-1:0] state,
    input  wire [          6:0] emit,
    // Current MB
    input  wire [         16:0] mb_addr,
    input  wire [          3:0] kind,
    input  wire [          1:0] part,
    input  wire [          1:0] pred0,
    input  wire [          1:0] pred1,
    input  wire                 t8x8,
    input  wire                 pcm,
    input  wire [          3:0] cbp_luma,
    input  wire [          1:0] cbp_chroma,
    input  wire [          5:0] qp,
    input  wire [          1:0] i16_mode,
    input  wire [          1:0] chroma_mode,
    input  wire [          5:0] nmvd,
    input  wire [         15:0] subs,
    input  wire [         39:0] refs,
    input  wire [         63:0] modes,
    // Vector differences, the pair of the word being sent
    input  wire [          4:0] mvd_pair_index,
    input  wire [         31:0] mvd_pair_low,
    input  wire [         31:0] mvd_pair_high,
    // PCM samples and the error of a slice in error
    input  wire [         31:0] raw_bits,
    input  wire [         31:0] raw_hold,
    input  wire [         15:0] error_code,
    output reg  [         63:0] word
);

    localparam S_EMIT = `LV_MBS_EMIT;
    localparam S_PCM_DATA = `LV_MBS_PCM_DATA;

    // ------------------------------------------------------------------------
    // Word of the record step
    // ------------------------------------------------------------------------
    // The words do not depend on the bin being decoded, so one copy serves
    // both successor states.
    reg [63:0] header_word;

    always @* begin
        header_word = 64'h0;
        header_word[`LV_REC_TYPE] = `LV_REC_MB;
        header_word[`LV_MB_ADDR] = mb_addr;
        header_word[`LV_MB_KIND] = kind;
        header_word[`LV_MB_PART] = part;
        header_word[`LV_MB_PRED0] = pred0;
        header_word[`LV_MB_PRED1] = pred1;
        header_word[`LV_MB_T8X8] = t8x8;
        header_word[`LV_MB_CBP_CHROMA] = pcm ? 2'd0 : cbp_chroma;
        header_word[`LV_MB_CBP_LUMA] = pcm ? 4'd0 : cbp_luma;
        header_word[`LV_MB_QP] = qp;
        header_word[`LV_MB_I16_MODE] = i16_mode;
        header_word[`LV_MB_CHROMA_MODE] = chroma_mode;
        header_word[`LV_MB_NMVD] = nmvd;

        word = 64'h0;
        if (state == S_EMIT) begin
            if (emit == 7'd0) begin
                word = header_word;
            end else if (emit == 7'd1) begin
                word = {subs, 8'd0, refs};
            end else if (emit == 7'd2) begin
                word = modes;
            end else begin
                word[31:0] = mvd_pair_low;
                if (({1'b0, mvd_pair_index} + 6'd1) < nmvd) begin
                    word[63:32] = mvd_pair_high;
                end
            end
        end else if (state == S_PCM_DATA) begin
            // The first sample of the stream goes to the lowest byte
            word = {raw_bits[7:0], raw_bits[15:8], raw_bits[23:16], raw_bits[31:24], raw_hold};
        end else begin
            word[`LV_REC_TYPE]    = `LV_REC_ERR;
            word[`LV_REC_LEN]     = 9'd1;
            word[`LV_ERR_MB_ADDR] = mb_addr;
            word[`LV_ERR_CODE]    = error_code;
        end
    end

endmodule
