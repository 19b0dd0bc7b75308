// ============================================================================
// lv_inter_luma.v : luma six-tap quarter-sample filter row
// ============================================================================
`include "lv_defs.vh"

module lv_inter_luma (
    input  wire         clk,
    input  wire         advance,
    // Six window rows, row 5 the newest, 21 samples each
    input  wire [167:0] row0,
    input  wire [167:0] row1,
    input  wire [167:0] row2,
    input  wire [167:0] row3,
    input  wire [167:0] row4,
    input  wire [167:0] row5,
    // Horizontal intermediates of the same rows, 16 lanes of 15 bits
    input  wire [239:0] half0,
    input  wire [239:0] half1,
    input  wire [239:0] half2,
    input  wire [239:0] half3,
    input  wire [239:0] half4,
    input  wire [239:0] half5,
    input  wire [  1:0] frac_x,
    input  wire [  1:0] frac_y,
    output reg  [127:0] pred
);
    localparam LANES = 16;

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

    integer lane;
    always @(posedge clk) begin
        if (advance) begin
            for (lane = 0; lane <= LANES; lane = lane + 1) begin
                vert_reg[lane] <= tap_int(
                    row0[8*(lane+2)+:8],
                    row1[8*(lane+2)+:8],
                    row2[8*(lane+2)+:8],
                    row3[8*(lane+2)+:8],
                    row4[8*(lane+2)+:8],
                    row5[8*(lane+2)+:8]
                );
                full_reg[lane] <= row2[8*(lane+2)+:8];
            end
            for (lane = 0; lane < LANES; lane = lane + 1) begin
                center_reg[lane] <= tap_half(
                    $signed(
                        half0[15*lane+:15]
                    ),
                    $signed(
                        half1[15*lane+:15]
                    ),
                    $signed(
                        half2[15*lane+:15]
                    ),
                    $signed(
                        half3[15*lane+:15]
                    ),
                    $signed(
                        half4[15*lane+:15]
                    ),
                    $signed(
                        half5[15*lane+:15])
                );
                below_reg[lane] <= row3[8*(lane+2)+:8];
                half_reg[lane] <= $signed(half2[15*lane+:15]);
                half_next_reg[lane] <= $signed(half3[15*lane+:15]);
            end
            frac_x_reg <= frac_x;
            frac_y_reg <= frac_y;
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

    reg [  7:0] sample_g;
    reg [  7:0] sample_right;
    reg [  7:0] sample_below;
    reg [  7:0] sample_b;
    reg [  7:0] sample_s;
    reg [  7:0] sample_h;
    reg [  7:0] sample_m;
    reg [  7:0] sample_j;
    reg [  7:0] operand_p;
    reg [  7:0] operand_q;
    // Bit 0 is dropped by the averaging shift.
    /* verilator lint_off UNUSEDSIGNAL */
    reg [  8:0] pair_sum;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [127:0] pred_next;

    always @(*) begin
        pred_next = 128'd0;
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
            pred_next[8*lane+:8] = pair_sum[8:1];
        end
    end

    always @(posedge clk) begin
        if (advance) begin
            pred <= pred_next;
        end
    end

endmodule
