// ============================================================================
// lv_rec_walk.v : record body chunk, words and MB block walk
// ============================================================================
`include "lv_defs.vh"

module lv_rec_walk (
    // Beat and word window
    input wire [`LV_MEM_DW-1:0] beat_data,
    input wire [           1:0] word_ptr_reg,

    // Record in progress
    input wire [               3:0] rec_type_reg,
    input wire                      rec_store_reg,
    input wire [               8:0] rec_len_reg,
    input wire [               8:0] rec_index_reg,
    input wire [               8:0] next_block_reg,
    input wire [`LV_REC_WORD_W-1:0] rec_word1_reg,
    input wire [`LV_REC_WORD_W-1:0] rec_word2_reg,
    input wire [`LV_REC_WORD_W-1:0] rec_word3_reg,
    input wire [`LV_REC_WORD_W-1:0] rec_word4_reg,

    // MB header under test and the slice it belongs to
    input wire [`LV_REC_WORD_W-1:0] check_header,
    input wire [               1:0] slice_type,
    input wire [               4:0] nref0,
    input wire [               4:0] nref1,

    // Chunk of this cycle
    output wire [2:0] body_count,
    output wire       body_end,

    // Words 1 to 4 of the record, from the chunk where they are in it
    output wire                      word1_here,
    output wire                      word2_here,
    output wire                      word3_here,
    output wire                      word4_here,
    output wire [`LV_REC_WORD_W-1:0] word1_now,
    output wire [`LV_REC_WORD_W-1:0] word2_now,
    output wire [`LV_REC_WORD_W-1:0] word3_now,
    output wire [`LV_REC_WORD_W-1:0] word4_now,

    // Header and block checks
    output wire        header_ok,
    output wire        word1_ok,
    output wire [ 8:0] first_block,
    output wire        is_pcm,
    output wire        walk_ok,
    output wire [ 8:0] walk_next,
    output wire        walk_split,
    output wire [15:0] walk_nz
);
    localparam WORD_W = `LV_REC_WORD_W;

    wire [2:0] words_left_in_beat = 3'd4 - {1'b0, word_ptr_reg};

    wire [8:0] body_left = rec_len_reg - rec_index_reg;
    wire [2:0] body_take = (body_left < {6'd0, words_left_in_beat}) ?
        body_left[2:0] : words_left_in_beat;
    assign body_end = (body_left == {6'd0, body_take});

    // Word k of the body chunk
    // Offsets past the beat never occur, so the high bits are ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    function [WORD_W-1:0] chunk_word;
        input [`LV_MEM_DW-1:0] data;
        input [1:0] pointer;
        input [8:0] offset;
        reg [2:0] position;
        begin
            position   = {1'b0, pointer} + offset[2:0];
            chunk_word = data[WORD_W*position[1:0]+:WORD_W];
        end
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */

    // ------------------------------------------------------------------------
    // Checks
    // ------------------------------------------------------------------------
    wire block_a_ok;
    wire [8:0] block_a_words;
    wire [15:0] block_a_nz;
    wire block_b_ok;
    wire [8:0] block_b_words;
    wire [15:0] block_b_nz;
    wire unused_header_b;
    wire unused_word1_b;
    wire [8:0] unused_first_b;
    wire unused_pcm_b;

    wire [8:0] block_a_offset = next_block_reg - rec_index_reg;
    wire block_a_here = (next_block_reg >= rec_index_reg) && (block_a_offset < {6'd0, body_take});
    wire [8:0] block_b_index = next_block_reg + block_a_words;
    wire [8:0] block_b_offset = block_b_index - rec_index_reg;
    wire block_b_here = block_a_here && (block_b_offset < {6'd0, body_take});
    wire [8:0] word1_offset = 9'd1 - rec_index_reg;
    assign word1_here = (rec_index_reg <= 9'd1) && (word1_offset < {6'd0, body_take});
    wire [8:0] word2_offset = 9'd2 - rec_index_reg;
    assign word2_here = (rec_index_reg <= 9'd2) && (word2_offset < {6'd0, body_take});
    wire [8:0] word3_offset = 9'd3 - rec_index_reg;
    assign word3_here = (rec_index_reg <= 9'd3) && (word3_offset < {6'd0, body_take});
    wire [8:0] word4_offset = 9'd4 - rec_index_reg;
    assign word4_here = (rec_index_reg <= 9'd4) && (word4_offset < {6'd0, body_take});

    assign word1_now = word1_here ? chunk_word(
        beat_data, word_ptr_reg, word1_offset
    ) : rec_word1_reg;
    assign word2_now = word2_here ? chunk_word(
        beat_data, word_ptr_reg, word2_offset
    ) : rec_word2_reg;
    assign word3_now = word3_here ? chunk_word(
        beat_data, word_ptr_reg, word3_offset
    ) : rec_word3_reg;
    assign word4_now = word4_here ? chunk_word(
        beat_data, word_ptr_reg, word4_offset
    ) : rec_word4_reg;

    lv_rec_check u_check_a (
        .header     (check_header),
        .slice_type (slice_type),
        .nref0      (nref0),
        .nref1      (nref1),
        .word1      (word1_now),
        .header_ok  (header_ok),
        .word1_ok   (word1_ok),
        .first_block(first_block),
        .is_pcm     (is_pcm),
        .block      (chunk_word(beat_data, word_ptr_reg, block_a_offset)),
        .block_ok   (block_a_ok),
        .block_words(block_a_words),
        .block_nz   (block_a_nz)
    );

    lv_rec_check u_check_b (
        .header     (check_header),
        .slice_type (slice_type),
        .nref0      (nref0),
        .nref1      (nref1),
        .word1      (word1_now),
        .header_ok  (unused_header_b),
        .word1_ok   (unused_word1_b),
        .first_block(unused_first_b),
        .is_pcm     (unused_pcm_b),
        .block      (chunk_word(beat_data, word_ptr_reg, block_b_offset)),
        .block_ok   (block_b_ok),
        .block_words(block_b_words),
        .block_nz   (block_b_nz)
    );

    // A block header in the chunk beyond the two checked ones holds the chunk
    // back by ending it early, so every header is checked.
    wire [8:0] block_c_index = block_b_index + block_b_words;
    wire block_c_here = block_b_here && (block_c_index - rec_index_reg < {6'd0, body_take});

    wire mb_body = (rec_type_reg == `LV_REC_MB) && rec_store_reg && !is_pcm;
    assign walk_ok = !mb_body || ((!block_a_here || block_a_ok) && (!block_b_here || block_b_ok));
    assign walk_next = !mb_body ? next_block_reg :
        (block_b_here ? block_c_index : (block_a_here ? block_b_index : next_block_reg));
    assign walk_split = mb_body && block_c_here;
    assign walk_nz = !mb_body ? 16'd0 :
        ((block_a_here ? block_a_nz : 16'd0) | (block_b_here ? block_b_nz : 16'd0));

    assign body_count = walk_split ? (block_c_index[2:0] - rec_index_reg[2:0]) : body_take;

endmodule
