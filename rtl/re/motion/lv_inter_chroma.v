// ============================================================================
// lv_inter_chroma.v : chroma eighth-sample bilinear filter row
// ============================================================================
`include "lv_defs.vh"

module lv_inter_chroma (
    input  wire         clk,
    input  wire         advance,
    // Per lane, the sample and the same component one pair to the right,
    // of the upper and the lower window row
    input  wire [127:0] top_a,
    input  wire [127:0] top_b,
    input  wire [127:0] bottom_a,
    input  wire [127:0] bottom_b,
    input  wire [  2:0] frac_x,
    input  wire [  2:0] frac_y,
    output reg  [127:0] pred
);
    localparam LANES = 16;

    // ------------------------------------------------------------------------
    // Stage 1: weighted sum of four samples
    // ------------------------------------------------------------------------
    wire [3:0] weight_left = 4'd8 - {1'b0, frac_x};
    wire [3:0] weight_top = 4'd8 - {1'b0, frac_y};
    wire [6:0] weight_a = weight_left * weight_top;
    wire [6:0] weight_b = {4'd0, frac_x} * weight_top;
    wire [6:0] weight_c = weight_left * {4'd0, frac_y};
    wire [6:0] weight_d = {4'd0, frac_x} * {4'd0, frac_y};

    reg [13:0] sum_reg[0:LANES-1];

    integer lane;
    always @(posedge clk) begin
        if (advance) begin
            for (lane = 0; lane < LANES; lane = lane + 1) begin
                sum_reg[lane] <= weight_a * top_a[8*lane+:8]
                    + weight_b * top_b[8*lane+:8]
                    + weight_c * bottom_a[8*lane+:8]
                    + weight_d * bottom_b[8*lane+:8];
            end
        end
    end

    // ------------------------------------------------------------------------
    // Stage 2: rounding
    // ------------------------------------------------------------------------
    // The low six bits are dropped by the rounding shift.
    /* verilator lint_off UNUSEDSIGNAL */
    reg [ 13:0] rounded;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [127:0] pred_next;
    always @(*) begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
            rounded = sum_reg[lane] + 14'd32;
            pred_next[8*lane+:8] = rounded[13:6];
        end
    end

    always @(posedge clk) begin
        if (advance) begin
            pred <= pred_next;
        end
    end

endmodule
