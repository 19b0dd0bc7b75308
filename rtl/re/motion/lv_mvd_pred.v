// ============================================================================
// lv_mvd_pred.v : motion vector predictor of one partition
// ============================================================================
`include "lv_defs.vh"

module lv_mvd_pred (
    // Neighbours A, B, C and D: available, reference index, vector {y, x}
    input  wire                  a_avail,
    input  wire [           5:0] a_ref,
    input  wire [2*`LV_MV_W-1:0] a_mv,
    input  wire                  b_avail,
    input  wire [           5:0] b_ref,
    input  wire [2*`LV_MV_W-1:0] b_mv,
    input  wire                  c_avail,
    input  wire [           5:0] c_ref,
    input  wire [2*`LV_MV_W-1:0] c_mv,
    input  wire                  d_avail,
    input  wire [           5:0] d_ref,
    input  wire [2*`LV_MV_W-1:0] d_mv,
    // Partition
    input  wire [           5:0] ref_idx,
    input  wire [           2:0] shape,
    input  wire                  skip,
    output reg  [2*`LV_MV_W-1:0] mvp
);
    // ------------------------------------------------------------------------
    // Shapes
    // ------------------------------------------------------------------------
    localparam SHAPE_MEDIAN = 3'd0;
    localparam SHAPE_16X8_TOP = 3'd1;
    localparam SHAPE_16X8_BOTTOM = 3'd2;
    localparam SHAPE_8X16_LEFT = 3'd3;
    localparam SHAPE_8X16_RIGHT = 3'd4;

    localparam MV_W = `LV_MV_W;

    function [MV_W-1:0] median;
        input [MV_W-1:0] first;
        input [MV_W-1:0] second;
        input [MV_W-1:0] third;
        reg first_less_second, second_less_third, first_less_third;
        begin
            first_less_second = $signed(first) < $signed(second);
            second_less_third = $signed(second) < $signed(third);
            first_less_third  = $signed(first) < $signed(third);
            if (first_less_second == second_less_third) begin
                median = second;
            end else if (first_less_second == first_less_third) begin
                median = third;
            end else begin
                median = first;
            end
        end
    endfunction

    // ------------------------------------------------------------------------
    // C falls back to D, then B and C fall back to A
    // ------------------------------------------------------------------------
    wire c_use_avail = c_avail ? 1'b1 : d_avail;
    wire [5:0] c_use_ref = c_avail ? c_ref : d_ref;
    wire [2*MV_W-1:0] c_use_mv = c_avail ? c_mv : d_mv;

    wire only_a = !b_avail && !c_use_avail && a_avail;
    wire [5:0] b_med_ref = only_a ? a_ref : b_ref;
    wire [2*MV_W-1:0] b_med_mv = only_a ? a_mv : b_mv;
    wire [5:0] c_med_ref = only_a ? a_ref : c_use_ref;
    wire [2*MV_W-1:0] c_med_mv = only_a ? a_mv : c_use_mv;

    wire a_match = (a_ref == ref_idx);
    wire b_match = (b_med_ref == ref_idx);
    wire c_match = (c_med_ref == ref_idx);

    wire [2*MV_W-1:0] median_mv = {
        median(a_mv[2*MV_W-1:MV_W], b_med_mv[2*MV_W-1:MV_W], c_med_mv[2*MV_W-1:MV_W]),
        median(a_mv[MV_W-1:0], b_med_mv[MV_W-1:0], c_med_mv[MV_W-1:0])
    };

    reg [2*MV_W-1:0] median_pred;
    always @(*) begin
        if (a_match && !b_match && !c_match) begin
            median_pred = a_mv;
        end else if (!a_match && b_match && !c_match) begin
            median_pred = b_med_mv;
        end else if (!a_match && !b_match && c_match) begin
            median_pred = c_med_mv;
        end else begin
            median_pred = median_mv;
        end
    end

    // ------------------------------------------------------------------------
    // Directional shapes and P_Skip
    // ------------------------------------------------------------------------
    wire skip_zero = !a_avail || !b_avail || ((a_ref == 6'd0) && (a_mv == {2 * MV_W{1'b0}}))
        || ((b_ref == 6'd0) && (b_mv == {2 * MV_W{1'b0}}));

    always @(*) begin
        mvp = median_pred;
        if (skip) begin
            if (skip_zero) begin
                mvp = {2 * MV_W{1'b0}};
            end
        end else begin
            case (shape)
                SHAPE_16X8_TOP: begin
                    if (b_ref == ref_idx) mvp = b_mv;
                end
                SHAPE_16X8_BOTTOM: begin
                    if (a_ref == ref_idx) mvp = a_mv;
                end
                SHAPE_8X16_LEFT: begin
                    if (a_ref == ref_idx) mvp = a_mv;
                end
                SHAPE_8X16_RIGHT: begin
                    if (c_use_ref == ref_idx) mvp = c_use_mv;
                end
                SHAPE_MEDIAN: begin
                    mvp = median_pred;
                end
                default: begin
                    mvp = median_pred;
                end
            endcase
        end
    end

endmodule
