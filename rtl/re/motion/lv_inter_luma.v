// ============================================================================
// lv_inter_luma.v : luma six-tap quarter-sample filter row
// ============================================================================
`include "lv_defs.vh"

module lv_inter_luma (
    input  wire          clk,
    input  wire          advance,
    // Six taps of 18 lanes, the oldest row first, one sample per lane
    input  wire [ 863:0] taps,
    // Horizontal intermediates of the same rows, 17 lanes of 15 bits
    input  wire [1529:0] halves,
    input  wire [   1:0] frac_x,
    input  wire [   1:0] frac_y,
    // Lane groups: 4 lanes five apart, 8 lanes nine apart, or 16 lanes
    input  wire [   1:0] width_code,
    output reg  [ 127:0] pred
);
    localparam LANES = 17;
    localparam TAP_LANES = 18;

    // ------------------------------------------------------------------------
    // Stage 1: vertical filters
    // ------------------------------------------------------------------------
    reg signed [14:0] vert_reg     [  0:LANES];
    reg signed [20:0] center_reg   [0:LANES-1];
    reg        [ 7:0] full_reg     [  0:LANES];
    reg        [ 7:0] below_reg    [0:LANES-1];
    reg signed [14:0] half_reg     [0:LANES-1];
    reg signed [14:0] half_next_reg[0:LANES-1];
    reg        [ 1:0] frac_x_reg;
    reg        [ 1:0] frac_y_reg;

    function signed [14:0] tap_int;
        input [7:0] e, f, g, h, i, j;
        begin
            tap_int = $signed({7'd0, e}) + $signed({7'd0, j}) -
                15'sd5 * ($signed({7'd0, f}) + $signed({7'd0, i})) +
                15'sd20 * ($signed({7'd0, g}) + $signed({7'd0, h}));
        end
    endfunction

    function signed [20:0] tap_half;
        input signed [14:0] e, f, g, h, i, j;
        begin
            tap_half = {{6{e[14]}}, e} + {{6{j[14]}}, j} - 21'sd5 * ({{6{f[14]}}, f} + {{6{i[14]}}, i}) + 21'sd20 * ({{6{g[14]}}, g} + {{6{h[14]}}, h});
        end
    endfunction

    reg [1:0] width_code_reg;

    integer lane;
    always @(posedge clk) begin
        if (advance) begin
            for (lane = 0; lane < TAP_LANES; lane = lane + 1) begin
                vert_reg[lane] <= tap_int(
                    taps[8*lane+:8],
                    taps[144+8*lane+:8],
                    taps[288+8*lane+:8],
                    taps[432+8*lane+:8],
                    taps[576+8*lane+:8],
                    taps[720+8*lane+:8]
                );
                full_reg[lane] <= taps[288+8*lane+:8];
            end
            for (lane = 0; lane < LANES; lane = lane + 1) begin
                center_reg[lane] <= tap_half(
                    $signed(
                        halves[15*lane+:15]
                    ),
                    $signed(
                        halves[255+15*lane+:15]
                    ),
                    $signed(
                        halves[510+15*lane+:15]
                    ),
                    $signed(
                        halves[765+15*lane+:15]
                    ),
                    $signed(
                        halves[1020+15*lane+:15]
                    ),
                    $signed(
                        halves[1275+15*lane+:15])
                );
                below_reg[lane] <= taps[432+8*lane+:8];
                half_reg[lane] <= $signed(halves[510+15*lane+:15]);
                half_next_reg[lane] <= $signed(halves[765+15*lane+:15]);
            end
            frac_x_reg <= frac_x;
            frac_y_reg <= frac_y;
            width_code_reg <= width_code;
        end
    end

    // ------------------------------------------------------------------------
    // Stage 2: rounding, clipping and quarter-sample averages
    // ------------------------------------------------------------------------
    function [7:0] clip_half;
        input signed [14:0] value;
        reg signed [15:0] rounded;
        begin
            rounded = ($signed({value[14], value}) + 16'sd16) >>> 5;
            if (rounded < 0) clip_half = 8'd0;
            else if (rounded > 255) clip_half = 8'd255;
            else clip_half = rounded[7:0];
        end
    endfunction

    function [7:0] clip_center;
        input signed [20:0] value;
        reg signed [21:0] rounded;
        begin
            rounded = ($signed({value[20], value}) + 22'sd512) >>> 10;
            if (rounded < 0) clip_center = 8'd0;
            else if (rounded > 255) clip_center = 8'd255;
            else clip_center = rounded[7:0];
        end
    endfunction

    reg  [        7:0] sample_g;
    reg  [        7:0] sample_right;
    reg  [        7:0] sample_below;
    reg  [        7:0] sample_b;
    reg  [        7:0] sample_s;
    reg  [        7:0] sample_h;
    reg  [        7:0] sample_m;
    reg  [        7:0] sample_j;
    reg  [        7:0] operand_p;
    reg  [        7:0] operand_q;
    // Bit 0 is dropped by the averaging shift.
    /* verilator lint_off UNUSEDSIGNAL */
    reg  [        8:0] pair_sum;
    /* verilator lint_on UNUSEDSIGNAL */
    reg  [8*LANES-1:0] lane_pred;
    wire [      127:0] pred_next;

    always @(*) begin
        lane_pred = {(8 * LANES) {1'b0}};
        for (lane = 0; lane < LANES; lane = lane + 1) begin
            sample_g     = full_reg[lane];
            sample_right = full_reg[lane+1];
            sample_below = below_reg[lane];
            sample_b     = clip_half(half_reg[lane]);
            sample_s     = clip_half(half_next_reg[lane]);
            sample_h     = clip_half(vert_reg[lane]);
            sample_m     = clip_half(vert_reg[lane+1]);
            sample_j     = clip_center(center_reg[lane]);

            // Quarter positions average two neighbours, half positions
            // pass one value as both operands.
            case ({
                frac_x_reg, frac_y_reg
            })
                4'b00_00: begin
                    operand_p = sample_g;
                    operand_q = sample_g;
                end
                4'b01_00: begin
                    operand_p = sample_g;
                    operand_q = sample_b;
                end
                4'b10_00: begin
                    operand_p = sample_b;
                    operand_q = sample_b;
                end
                4'b11_00: begin
                    operand_p = sample_b;
                    operand_q = sample_right;
                end
                4'b00_01: begin
                    operand_p = sample_g;
                    operand_q = sample_h;
                end
                4'b00_10: begin
                    operand_p = sample_h;
                    operand_q = sample_h;
                end
                4'b00_11: begin
                    operand_p = sample_h;
                    operand_q = sample_below;
                end
                4'b01_01: begin
                    operand_p = sample_b;
                    operand_q = sample_h;
                end
                4'b11_01: begin
                    operand_p = sample_b;
                    operand_q = sample_m;
                end
                4'b01_11: begin
                    operand_p = sample_h;
                    operand_q = sample_s;
                end
                4'b11_11: begin
                    operand_p = sample_m;
                    operand_q = sample_s;
                end
                4'b10_01: begin
                    operand_p = sample_b;
                    operand_q = sample_j;
                end
                4'b10_11: begin
                    operand_p = sample_j;
                    operand_q = sample_s;
                end
                4'b01_10: begin
                    operand_p = sample_h;
                    operand_q = sample_j;
                end
                4'b11_10: begin
                    operand_p = sample_j;
                    operand_q = sample_m;
                end
                default: begin
                    operand_p = sample_j;
                    operand_q = sample_j;
                end
            endcase
            pair_sum = {1'b0, operand_p} + {1'b0, operand_q} + 9'd1;
            lane_pred[8*lane+:8] = pair_sum[8:1];
        end
    end

    // Groups packed to the partition width: output x of group x / width
    genvar out_lane;
    generate
        for (out_lane = 0; out_lane < 16; out_lane = out_lane + 1) begin : g_out
            localparam LANE4 = (out_lane < 12) ? out_lane + out_lane / 4 : 0;
            localparam LANE8 = out_lane + out_lane / 8;

            assign pred_next[8*out_lane+:8] =
                (width_code_reg == 2'd0) ? ((out_lane < 12) ? lane_pred[8*LANE4+:8] : 8'd0) :
                (width_code_reg == 2'd1) ? lane_pred[8*LANE8+:8] : lane_pred[8*out_lane+:8];
        end
    endgenerate

    always @(posedge clk) begin
        if (advance) begin
            pred <= pred_next;
        end
    end

endmodule
