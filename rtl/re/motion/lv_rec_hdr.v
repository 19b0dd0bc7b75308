// ============================================================================
// lv_rec_hdr.v : picture and slice record checks and their state
// ============================================================================
`include "lv_defs.vh"

// Checks a picture or slice record header word against the picture, and the
// final lists of a slice record against the DPB entries of the picture
// record, whose valid bits it takes from the words of a body chunk.
// Whole record words come in and only the checked fields are read.
/* verilator lint_off UNUSEDSIGNAL */
module lv_rec_hdr (
    input wire clk,
    input wire rst_n,
    input wire start,

    // Stored picture header, picture body chunk and final slice record
    input wire pic_take,
    input wire dpb_take,
    input wire slice_take,

    // Header word under test
    input wire [`LV_REC_WORD_W-1:0] head_word,
    input wire [               8:0] head_len,
    input wire [              16:0] expected,
    input wire [              16:0] total,
    input wire                      ring_error,
    input wire [     `LV_TAG_W-1:0] tag,
    input wire [     `LV_MBX_W-1:0] width,
    input wire [     `LV_MBY_W-1:0] height,

    // Slice record in progress: header and final lists
    input wire [`LV_REC_WORD_W-1:0] slice_header,
    input wire [             127:0] list0,
    input wire [             127:0] list1,

    // Body chunk of a picture record
    input wire [   `LV_MEM_DW-1:0] beat_data,
    input wire [              1:0] word_ptr,
    input wire [              8:0] rec_index,
    input wire [              2:0] body_count,

    output wire                   slice_head_ok,
    output wire                   pic_head_ok,
    output reg                    list_ok,

    // Slice in force and references used by the picture
    output reg  [            1:0] slice_type,
    output reg  [            4:0] nref0,
    output reg  [            4:0] nref1,
    output reg  [`LV_MAX_DPB-1:0] ref_used
);
    /* verilator lint_on UNUSEDSIGNAL */
    localparam WORD_W = `LV_REC_WORD_W;

    reg [ 4:0] num_dpb;
    reg [15:0] dpb_valid;
    reg [15:0] list_mask;
    reg [15:0] dpb_set_mask;
    reg [15:0] dpb_set_value;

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
    // Slice and picture record headers
    // ------------------------------------------------------------------------
    wire [1:0] head_slice_type = head_word[`LV_SLC_TYPE];
    wire [4:0] head_nref0 = head_word[`LV_SLC_NREF0];
    wire [4:0] head_nref1 = head_word[`LV_SLC_NREF1];
    wire [16:0] head_first_mb = head_word[`LV_SLC_FIRST_MB];
    // An explicit slice has a weight word per list 0 entry, and per list 1
    // entry in a B slice.
    wire [  8:0] head_weights = (head_word[`LV_SLC_WMODE] != `LV_WMODE_EXPLICIT) ? 9'd0 :
        ({4'd0, head_nref0} + 9'd1 + ((head_slice_type == `LV_SLICE_B) ?
        ({4'd0, head_nref1} + 9'd1) : 9'd0));
    assign slice_head_ok = (head_slice_type != 2'd3)
        && (head_len == 9'd5 + ((head_slice_type != `LV_SLICE_I) ? head_weights : 9'd0))
        && (head_first_mb >= expected) && (head_first_mb < total)
        && (head_nref0 <= 5'd15) && (head_nref1 <= 5'd15)
        && ((head_slice_type != `LV_SLICE_I) || (head_word[`LV_SLC_WMODE] == 2'd0))
        && (head_word[`LV_SLC_WMODE] != 2'd3) && !ring_error;
    assign pic_head_ok = (head_len == 9'd46) && (head_word[`LV_PIC_TAG] == tag)
        && (head_word[`LV_PIC_WIDTH] == width) && (head_word[`LV_PIC_HEIGHT] == height)
        && (head_word[`LV_PIC_NUM_DPB] <= 5'd16);

    // ------------------------------------------------------------------------
    // Lists
    // ------------------------------------------------------------------------
    wire list_p_or_b = (slice_header[`LV_SLC_TYPE] == `LV_SLICE_P)
        || (slice_header[`LV_SLC_TYPE] == `LV_SLICE_B);
    wire list_b = (slice_header[`LV_SLC_TYPE] == `LV_SLICE_B);
    integer entry;
    always @(*) begin
        list_ok   = 1'b1;
        list_mask = 16'd0;
        for (entry = 0; entry < 16; entry = entry + 1) begin
            if (entry <= {27'd0, slice_header[`LV_SLC_NREF0]} && list_p_or_b) begin
                list_mask[list0[4*entry+:4]] = 1'b1;
                if (({1'b0, list0[4*entry+:4]} >= num_dpb)
                        || !dpb_valid[list0[4*entry+:4]]) begin
                    list_ok = 1'b0;
                end
            end
            if (entry <= {27'd0, slice_header[`LV_SLC_NREF1]} && list_b) begin
                list_mask[list1[4*entry+:4]] = 1'b1;
                if (({1'b0, list1[4*entry+:4]} >= num_dpb)
                        || !dpb_valid[list1[4*entry+:4]]) begin
                    list_ok = 1'b0;
                end
            end
        end
    end

    // DPB entry valid bits from picture record words 2 to 17
    reg [8:0] dpb_index;
    reg [3:0] dpb_entry;
    // Only the valid bit of a DPB word is kept here.
    /* verilator lint_off UNUSEDSIGNAL */
    reg [WORD_W-1:0] dpb_word;
    /* verilator lint_on UNUSEDSIGNAL */
    integer dpb_k;
    always @(*) begin
        dpb_set_mask  = 16'd0;
        dpb_set_value = 16'd0;
        for (dpb_k = 0; dpb_k < 4; dpb_k = dpb_k + 1) begin
            dpb_index = rec_index + dpb_k[8:0];
            dpb_entry = dpb_index[3:0] - 4'd2;
            dpb_word  = chunk_word(beat_data, word_ptr, dpb_k[8:0]);
            if ((dpb_k[2:0] < body_count) && (dpb_index >= 9'd2) && (dpb_index <= 9'd17)) begin
                dpb_set_mask[dpb_entry]  = 1'b1;
                dpb_set_value[dpb_entry] = dpb_word[`LV_PIC_DPB_VALID];
            end
        end
    end

    // ------------------------------------------------------------------------
    // Picture and slice state
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n || start) begin
            num_dpb    <= 5'd0;
            dpb_valid  <= 16'd0;
            slice_type <= `LV_SLICE_I;
            nref0      <= 5'd0;
            nref1      <= 5'd0;
            ref_used   <= {`LV_MAX_DPB{1'b0}};
        end else begin
            if (pic_take) begin
                num_dpb <= head_word[`LV_PIC_NUM_DPB];
            end
            if (dpb_take) begin
                dpb_valid <= (dpb_valid & ~dpb_set_mask) | dpb_set_value;
            end
            if (slice_take) begin
                slice_type <= slice_header[`LV_SLC_TYPE];
                nref0      <= slice_header[`LV_SLC_NREF0];
                nref1      <= slice_header[`LV_SLC_NREF1];
                ref_used   <= ref_used | list_mask;
            end
        end
    end

endmodule
