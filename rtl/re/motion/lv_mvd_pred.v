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
    input  wire [2*`LV_MV_W-1:0] mvd,
    output wire [2*`LV_MV_W-1:0] mvp,
    output wire [2*`LV_MV_W-1:0] mv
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

    // Sources of a predictor component
    localparam [2:0] PICK_A = 3'd0;
    localparam [2:0] PICK_B = 3'd1;
    localparam [2:0] PICK_C = 3'd2;
    localparam [2:0] PICK_D = 3'd3;
    localparam [2:0] PICK_ZERO = 3'd4;

    // Which of the three is the median: 0 first, 1 second, 2 third
    function [1:0] median_place;
        input [MV_W-1:0] first;
        input [MV_W-1:0] second;
        input [MV_W-1:0] third;
        reg first_less_second, second_less_third, first_less_third;
        begin
            first_less_second = $signed(first) < $signed(second);
            second_less_third = $signed(second) < $signed(third);
            first_less_third  = $signed(first) < $signed(third);
            if (first_less_second == second_less_third) begin
                median_place = 2'd1;
            end else if (first_less_second == first_less_third) begin
                median_place = 2'd2;
            end else begin
                median_place = 2'd0;
            end
        end
    endfunction

    // ------------------------------------------------------------------------
    // C falls back to D, then B and C fall back to A
    // ------------------------------------------------------------------------
    wire c_use_avail = c_avail ? 1'b1 : d_avail;
    wire [5:0] c_use_ref = c_avail ? c_ref : d_ref;
    wire [2*MV_W-1:0] c_use_mv = c_avail ? c_mv : d_mv;
    wire [2:0] c_use_pick = c_avail ? PICK_C : PICK_D;

    wire only_a = !b_avail && !c_use_avail && a_avail;
    wire [5:0] b_med_ref = only_a ? a_ref : b_ref;
    wire [2*MV_W-1:0] b_med_mv = only_a ? a_mv : b_mv;
    wire [2:0] b_med_pick = only_a ? PICK_A : PICK_B;
    wire [5:0] c_med_ref = only_a ? a_ref : c_use_ref;
    wire [2*MV_W-1:0] c_med_mv = only_a ? a_mv : c_use_mv;
    wire [2:0] c_med_pick = only_a ? PICK_A : c_use_pick;

    wire a_match = (a_ref == ref_idx);
    wire b_match = (b_med_ref == ref_idx);
    wire c_match = (c_med_ref == ref_idx);

    // ------------------------------------------------------------------------
    // Median, per component
    // ------------------------------------------------------------------------
    wire [1:0] place_y = median_place(
        a_mv[2*MV_W-1:MV_W], b_med_mv[2*MV_W-1:MV_W], c_med_mv[2*MV_W-1:MV_W]
    );
    wire [1:0] place_x = median_place(a_mv[MV_W-1:0], b_med_mv[MV_W-1:0], c_med_mv[MV_W-1:0]);
    wire [2:0] median_y = (place_y == 2'd0) ? PICK_A : ((place_y == 2'd1) ? b_med_pick : c_med_pick);
    wire [2:0] median_x = (place_x == 2'd0) ? PICK_A : ((place_x == 2'd1) ? b_med_pick : c_med_pick);

    reg  [2:0] pred_y;
    reg  [2:0] pred_x;
    always @(*) begin
        if (a_match && !b_match && !c_match) begin
            pred_y = PICK_A;
            pred_x = PICK_A;
        end else if (!a_match && b_match && !c_match) begin
            pred_y = b_med_pick;
            pred_x = b_med_pick;
        end else if (!a_match && !b_match && c_match) begin
            pred_y = c_med_pick;
            pred_x = c_med_pick;
        end else begin
            pred_y = median_y;
            pred_x = median_x;
        end
    end

    // ------------------------------------------------------------------------
    // Directional shapes and P_Skip
    // ------------------------------------------------------------------------
    wire skip_zero = !a_avail || !b_avail || ((a_ref == 6'd0) && (a_mv == {2 * MV_W{1'b0}}))
        || ((b_ref == 6'd0) && (b_mv == {2 * MV_W{1'b0}}));

    reg  [2:0] pick_y;
    reg  [2:0] pick_x;
    always @(*) begin
        pick_y = pred_y;
        pick_x = pred_x;
        if (skip) begin
            if (skip_zero) begin
                pick_y = PICK_ZERO;
                pick_x = PICK_ZERO;
            end
        end else begin
            case (shape)
                SHAPE_16X8_TOP: begin
                    if (b_ref == ref_idx) begin
                        pick_y = PICK_B;
                        pick_x = PICK_B;
                    end
                end
                SHAPE_16X8_BOTTOM, SHAPE_8X16_LEFT: begin
                    if (a_ref == ref_idx) begin
                        pick_y = PICK_A;
                        pick_x = PICK_A;
                    end
                end
                SHAPE_8X16_RIGHT: begin
                    if (c_use_ref == ref_idx) begin
                        pick_y = c_use_pick;
                        pick_x = c_use_pick;
                    end
                end
                SHAPE_MEDIAN: begin
                    pick_y = pred_y;
                    pick_x = pred_x;
                end
                default: begin
                    pick_y = pred_y;
                    pick_x = pred_x;
                end
            endcase
        end
    end

    // ------------------------------------------------------------------------
    // Predictor and final vector
    // ------------------------------------------------------------------------
    // Each candidate is summed with the difference while the pick settles.
    // Components wrap at 16 bits, so the sum of the pick is the pick's sum.
    function [MV_W-1:0] pick_component;
        input [2:0] pick;
        input [MV_W-1:0] a;
        input [MV_W-1:0] b;
        input [MV_W-1:0] c;
        input [MV_W-1:0] d;
        input [MV_W-1:0] zero;
        begin
            case (pick)
                PICK_A:  pick_component = a;
                PICK_B:  pick_component = b;
                PICK_C:  pick_component = c;
                PICK_D:  pick_component = d;
                default: pick_component = zero;
            endcase
        end
    endfunction

    wire [MV_W-1:0] a_sum_y = a_mv[2*MV_W-1:MV_W] + mvd[2*MV_W-1:MV_W];
    wire [MV_W-1:0] b_sum_y = b_mv[2*MV_W-1:MV_W] + mvd[2*MV_W-1:MV_W];
    wire [MV_W-1:0] c_sum_y = c_mv[2*MV_W-1:MV_W] + mvd[2*MV_W-1:MV_W];
    wire [MV_W-1:0] d_sum_y = d_mv[2*MV_W-1:MV_W] + mvd[2*MV_W-1:MV_W];
    wire [MV_W-1:0] a_sum_x = a_mv[MV_W-1:0] + mvd[MV_W-1:0];
    wire [MV_W-1:0] b_sum_x = b_mv[MV_W-1:0] + mvd[MV_W-1:0];
    wire [MV_W-1:0] c_sum_x = c_mv[MV_W-1:0] + mvd[MV_W-1:0];
    wire [MV_W-1:0] d_sum_x = d_mv[MV_W-1:0] + mvd[MV_W-1:0];

    assign mvp = {
        pick_component(
            pick_y,
            a_mv[2*MV_W-1:MV_W],
            b_mv[2*MV_W-1:MV_W],
            c_mv[2*MV_W-1:MV_W],
            d_mv[2*MV_W-1:MV_W],
            {MV_W{1'b0}}
        ),
        pick_component(pick_x, a_mv[MV_W-1:0], b_mv[MV_W-1:0], c_mv[MV_W-1:0], d_mv[MV_W-1:0],
                       {MV_W{1'b0}})
    };

    assign mv = {
        pick_component(pick_y, a_sum_y, b_sum_y, c_sum_y, d_sum_y, mvd[2*MV_W-1:MV_W]),
        pick_component(pick_x, a_sum_x, b_sum_x, c_sum_x, d_sum_x, mvd[MV_W-1:0])
    };

endmodule
