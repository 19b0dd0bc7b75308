// ============================================================================
// lv_inter_rows.v : window row history and filter lanes of one list
// ============================================================================
`include "lv_defs.vh"

module lv_inter_rows (
    input  wire          clk,
    // Beat taken into the history
    input  wire          shift,
    input  wire [   1:0] rows,
    input  wire [   1:0] pitch,
    input  wire [ 255:0] data,
    // Lane layout of the operation read from the history
    input  wire [   1:0] width_code,
    input  wire [   1:0] group_base,
    // Luma filter lanes: six taps of 18 lanes, six halves of 17 lanes
    output reg  [ 863:0] luma_taps,
    output reg  [1529:0] luma_halves,
    // Chroma filter lanes: the two samples of the upper and lower row
    output reg  [ 127:0] chroma_top_a,
    output reg  [ 127:0] chroma_top_b,
    output reg  [ 127:0] chroma_bottom_a,
    output reg  [ 127:0] chroma_bottom_b
);
    // ------------------------------------------------------------------------
    // Constants
    // ------------------------------------------------------------------------
    localparam SLOTS = 8;
    localparam ROW_W = 168;
    localparam HALF_W = 240;
    localparam TAP_LANES = 18;
    localparam HALF_LANES = 17;

    localparam PITCH_NARROW = 2'd0;
    localparam PITCH_MID = 2'd1;

    localparam WIDTH_4 = 2'd0;
    localparam WIDTH_8 = 2'd1;

    // ------------------------------------------------------------------------
    // Horizontal intermediates of the beat's rows
    // ------------------------------------------------------------------------
    // Lane i takes row i/4 of a beat of 10-byte rows, row i/8 of 16-byte
    // rows, or column i of a single row.
    function signed [14:0] tap_row;
        input [47:0] samples;
        begin
            tap_row = $signed({7'd0, samples[7:0]}) + $signed({7'd0, samples[47:40]}) -
                15'sd5 * ($signed({7'd0, samples[15:8]}) + $signed({7'd0, samples[39:32]})) +
                15'sd20 * ($signed({7'd0, samples[23:16]}) + $signed({7'd0, samples[31:24]}));
        end
    endfunction

    wire [319:0] data_wide = {64'd0, data};
    reg [HALF_W-1:0] half_in;
    integer in_lane;

    always @(*) begin
        for (in_lane = 0; in_lane < 16; in_lane = in_lane + 1) begin
            case (pitch)
                PITCH_NARROW: begin
                    half_in[15*in_lane+:15] = tap_row(data_wide[8*(10*(in_lane/4)+in_lane%4)+:48]);
                end
                PITCH_MID: begin
                    half_in[15*in_lane+:15] = tap_row(data_wide[8*(16*(in_lane/8)+in_lane%8)+:48]);
                end
                default: begin
                    half_in[15*in_lane+:15] = tap_row(data_wide[8*in_lane+:48]);
                end
            endcase
        end
    end

    // Rows of the beat, each with its first sample at bit 0
    reg [ ROW_W-1:0] beat_row [0:2];
    reg [HALF_W-1:0] beat_half[0:2];

    always @(*) begin
        beat_row[0]  = data[ROW_W-1:0];
        beat_half[0] = half_in;
        if (pitch == PITCH_NARROW) begin
            beat_row[1]  = {88'd0, data[80+:80]};
            beat_half[1] = {180'd0, half_in[60+:60]};
        end else begin
            beat_row[1]  = {40'd0, data[128+:128]};
            beat_half[1] = {120'd0, half_in[120+:120]};
        end
        beat_row[2]  = {88'd0, data[160+:80]};
        beat_half[2] = {180'd0, half_in[120+:60]};
    end

    // ------------------------------------------------------------------------
    // History, the newest row in slot 7
    // ------------------------------------------------------------------------
    reg [ROW_W-1:0] row_reg[0:SLOTS-1];
    reg [HALF_W-1:0] half_reg[0:SLOTS-1];
    reg [ROW_W-1:0] row_next[0:SLOTS-1];
    reg [HALF_W-1:0] half_next[0:SLOTS-1];
    integer slot;
    integer source;

    always @(*) begin
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin
            source = slot + {30'd0, rows};
            if (source >= SLOTS) begin
                row_next[slot]  = beat_row[source-SLOTS];
                half_next[slot] = beat_half[source-SLOTS];
            end else begin
                row_next[slot]  = row_reg[source];
                half_next[slot] = half_reg[source];
            end
        end
    end

    integer load_slot;
    always @(posedge clk) begin
        if (shift) begin
            for (load_slot = 0; load_slot < SLOTS; load_slot = load_slot + 1) begin
                row_reg[load_slot]  <= row_next[load_slot];
                half_reg[load_slot] <= half_next[load_slot];
            end
        end
    end

    // ------------------------------------------------------------------------
    // Luma lanes
    // ------------------------------------------------------------------------
    // Output row o of a beat (0 to 2) reads slots o to o + 5. Groups of
    // lanes sit five apart for 4-wide partitions and nine apart for 8-wide
    // ones, so the lane after a group's last output holds the group's own
    // right-hand neighbour.
    integer luma_lane;
    integer tap;
    integer luma_group;
    integer luma_column;

    always @(*) begin
        for (luma_lane = 0; luma_lane < TAP_LANES; luma_lane = luma_lane + 1) begin
            case (width_code)
                WIDTH_4: begin
                    luma_group  = (luma_lane / 5 > 2) ? 2 : luma_lane / 5;
                    luma_column = luma_lane - 5 * luma_group;
                end
                WIDTH_8: begin
                    luma_group  = 1 + luma_lane / 9;
                    luma_column = luma_lane - 9 * (luma_lane / 9);
                end
                default: begin
                    luma_group  = 2;
                    luma_column = luma_lane;
                end
            endcase
            for (tap = 0; tap < 6; tap = tap + 1) begin
                luma_taps[144*tap+8*luma_lane+:8] = row_reg[luma_group+tap][8*(luma_column+2)+:8];
                if (luma_lane < HALF_LANES) begin
                    luma_halves[255*tap+15*luma_lane+:15] = (luma_column < 16) ?
                        half_reg[luma_group+tap][15*luma_column+:15] : 15'd0;
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Chroma lanes
    // ------------------------------------------------------------------------
    // Output row o reads slots o + 4 and o + 5. Lanes form groups of the
    // partition width in bytes, the first group being output row group_base.
    integer chroma_lane;
    integer chroma_group;
    integer chroma_column;

    always @(*) begin
        for (chroma_lane = 0; chroma_lane < 16; chroma_lane = chroma_lane + 1) begin
            case (width_code)
                WIDTH_4: begin
                    chroma_group  = (chroma_lane / 4 > 2) ? 2 : chroma_lane / 4;
                    chroma_column = chroma_lane - 4 * (chroma_lane / 4);
                end
                WIDTH_8: begin
                    chroma_group  = chroma_lane / 8;
                    chroma_column = chroma_lane - 8 * (chroma_lane / 8);
                end
                default: begin
                    chroma_group  = 0;
                    chroma_column = chroma_lane;
                end
            endcase
            chroma_group = chroma_group + {30'd0, group_base};
            if (chroma_group > 2) begin
                chroma_group = 2;
            end
            chroma_top_a[8*chroma_lane+:8]    = row_reg[chroma_group+4][8*chroma_column+:8];
            chroma_top_b[8*chroma_lane+:8]    = row_reg[chroma_group+4][8*(chroma_column+2)+:8];
            chroma_bottom_a[8*chroma_lane+:8] = row_reg[chroma_group+5][8*chroma_column+:8];
            chroma_bottom_b[8*chroma_lane+:8] = row_reg[chroma_group+5][8*(chroma_column+2)+:8];
        end
    end

endmodule
