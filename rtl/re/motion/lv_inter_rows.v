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
    input  wire [   2:0] luma_select,
    input  wire          chroma_select4,
    input  wire          chroma_select16,
    input  wire [   2:0] chroma_select8_low,
    input  wire [   2:0] chroma_select8_high,
    // Luma filter lanes: six taps of 18 lanes, six halves of 17 lanes
    output wire [ 863:0] luma_taps,
    output wire [1529:0] luma_halves,
    // Chroma filter lanes: the two samples of the upper and lower row
    output wire [ 127:0] chroma_top_a,
    output wire [ 127:0] chroma_top_b,
    output wire [ 127:0] chroma_bottom_a,
    output wire [ 127:0] chroma_bottom_b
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
    reg [ ROW_W-1:0] row_reg [0:SLOTS-1];
    reg [HALF_W-1:0] half_reg[0:SLOTS-1];

    genvar slot;
    generate
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
            localparam ONE = (slot + 1 < SLOTS) ? slot + 1 : 0;
            localparam TWO = (slot + 2 < SLOTS) ? slot + 2 : 0;
            localparam THREE = (slot + 3 < SLOTS) ? slot + 3 : 0;
            localparam BEAT_ONE = (slot + 1 < SLOTS) ? 0 : slot + 1 - SLOTS;
            localparam BEAT_TWO = (slot + 2 < SLOTS) ? 0 : slot + 2 - SLOTS;
            localparam BEAT_THREE = (slot + 3 < SLOTS) ? 0 : slot + 3 - SLOTS;

            always @(posedge clk) begin
                if (shift) begin
                    case (rows)
                        2'd1: begin
                            row_reg[slot] <= (slot + 1 < SLOTS) ? row_reg[ONE] : beat_row[BEAT_ONE];
                            half_reg[slot] <= (slot + 1 < SLOTS) ? half_reg[ONE] :
                                beat_half[BEAT_ONE];
                        end
                        2'd2: begin
                            row_reg[slot] <= (slot + 2 < SLOTS) ? row_reg[TWO] : beat_row[BEAT_TWO];
                            half_reg[slot] <= (slot + 2 < SLOTS) ? half_reg[TWO] :
                                beat_half[BEAT_TWO];
                        end
                        2'd3: begin
                            row_reg[slot]  <= (slot + 3 < SLOTS) ? row_reg[THREE] :
                                beat_row[BEAT_THREE];
                            half_reg[slot] <= (slot + 3 < SLOTS) ? half_reg[THREE] :
                                beat_half[BEAT_THREE];
                        end
                        default: begin
                        end
                    endcase
                end
            end
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Luma lanes
    // ------------------------------------------------------------------------
    // Output row o of a beat (0 to 2) reads slots o to o + 5. Groups of
    // lanes sit five apart for 4-wide partitions and nine apart for 8-wide
    // ones, so the lane after a group's last output holds the group's own
    // right-hand neighbour.
    genvar luma_lane;
    genvar tap;
    generate
        for (luma_lane = 0; luma_lane < TAP_LANES; luma_lane = luma_lane + 1) begin : g_luma
            localparam GROUP4 = (luma_lane / 5 > 2) ? 2 : luma_lane / 5;
            localparam COLUMN4 = luma_lane - 5 * GROUP4;
            localparam GROUP8 = 1 + luma_lane / 9;
            localparam COLUMN8 = luma_lane - 9 * (luma_lane / 9);
            localparam COLUMN16 = luma_lane;
            localparam HALF16 = (luma_lane < 16) ? luma_lane : 15;

            for (tap = 0; tap < 6; tap = tap + 1) begin : g_tap
                assign luma_taps[144*tap+8*luma_lane+:8] =
                    ({8{luma_select[0]}} & row_reg[GROUP4+tap][8*(COLUMN4+2)+:8]) |
                    ({8{luma_select[1]}} & row_reg[GROUP8+tap][8*(COLUMN8+2)+:8]) |
                    ({8{luma_select[2]}} & row_reg[2+tap][8*(COLUMN16+2)+:8]);

                if (luma_lane < HALF_LANES) begin : g_half
                    assign luma_halves[255*tap+15*luma_lane+:15] =
                        ({15{luma_select[0]}} & half_reg[GROUP4+tap][15*COLUMN4+:15]) |
                        ({15{luma_select[1]}} & half_reg[GROUP8+tap][15*COLUMN8+:15]) |
                        ({15{luma_select[2]}} & half_reg[2+tap][15*HALF16+:15]);
                end
            end
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Chroma lanes
    // ------------------------------------------------------------------------
    // Output row o reads slots o + 4 and o + 5. Lanes form groups of the
    // partition width in bytes. The choice comes decoded and registered, so
    // that every byte is read from a fixed place through a five-way select.
    genvar chroma_lane;
    generate
        for (chroma_lane = 0; chroma_lane < 16; chroma_lane = chroma_lane + 1) begin : g_chroma
            localparam GROUP4 = (chroma_lane < 4) ? 0 : (chroma_lane < 8) ? 1 : 2;
            localparam COLUMN4 = chroma_lane - 4 * (chroma_lane / 4);
            localparam COLUMN8 = chroma_lane - 8 * (chroma_lane / 8);

            wire [2:0] select8 = (chroma_lane < 8) ? chroma_select8_low : chroma_select8_high;
            // Each lane reads four bytes of these rows.
            /* verilator lint_off UNUSEDSIGNAL */
            wire [ROW_W-1:0] top4 = row_reg[4+GROUP4];
            wire [ROW_W-1:0] bottom4 = row_reg[5+GROUP4];
            wire [ROW_W-1:0] top8 = ({ROW_W{select8[0]}} & row_reg[4]) |
                ({ROW_W{select8[1]}} & row_reg[5]) | ({ROW_W{select8[2]}} & row_reg[6]);
            wire [ROW_W-1:0] bottom8 = ({ROW_W{select8[0]}} & row_reg[5]) |
                ({ROW_W{select8[1]}} & row_reg[6]) | ({ROW_W{select8[2]}} & row_reg[7]);
            /* verilator lint_on UNUSEDSIGNAL */

            assign chroma_top_a[8*chroma_lane+:8] = ({8{chroma_select4}} & top4[8*COLUMN4+:8]) |
                top8[8*COLUMN8+:8] | ({8{chroma_select16}} & row_reg[6][8*chroma_lane+:8]);
            assign chroma_top_b[8*chroma_lane+:8] =
                ({8{chroma_select4}} & top4[8*(COLUMN4+2)+:8]) | top8[8*(COLUMN8+2)+:8] |
                ({8{chroma_select16}} & row_reg[6][8*(chroma_lane+2)+:8]);
            assign chroma_bottom_a[8*chroma_lane+:8] =
                ({8{chroma_select4}} & bottom4[8*COLUMN4+:8]) | bottom8[8*COLUMN8+:8] |
                ({8{chroma_select16}} & row_reg[7][8*chroma_lane+:8]);
            assign chroma_bottom_b[8*chroma_lane+:8] =
                ({8{chroma_select4}} & bottom4[8*(COLUMN4+2)+:8]) | bottom8[8*(COLUMN8+2)+:8] |
                ({8{chroma_select16}} & row_reg[7][8*(chroma_lane+2)+:8]);
        end
    endgenerate

endmodule
