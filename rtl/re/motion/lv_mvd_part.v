// ============================================================================
// lv_mvd_part.v : partition walk geometry of the MV unit
// ============================================================================
`include "lv_defs.vh"

// Gives the geometry, lists and reference indices of partition (quad, sub)
// of the current MB, its direct quadrants, and the count of list 0 vector
// differences, after which the list 1 differences start.
// Word 1 of the MB record carries reference index bits that are not read.
/* verilator lint_off UNUSEDSIGNAL */
module lv_mvd_part (
    input wire is_p,
    input wire is_b,
    input wire is_bdirect,
    input wire split,
    input wire spatial_fetch,

    input wire [ 1:0] mb_part,
    input wire [15:0] mb_subs,
    input wire [39:0] mb_refs,
    input wire [ 1:0] mb_pred0,
    input wire [ 1:0] mb_pred1,
    input wire [ 1:0] quad,
    input wire [ 1:0] sub,
    input wire [ 3:0] dir_uniform,

    // Geometry in 4x4 units: origin, width and height minus one
    output reg  [1:0] part_x,
    output reg  [1:0] part_y,
    output reg  [1:0] part_w,
    output reg  [1:0] part_h,
    output reg  [2:0] part_shape,
    output reg  [1:0] part_pred,
    output wire [3:0] part_ref0,
    output wire [3:0] part_ref1,
    output wire       part_direct,
    output reg        last_sub,
    output reg        last_part,
    output wire [3:0] direct_quads,
    output wire       any_direct,
    output reg  [4:0] l0_count
);
    /* verilator lint_on UNUSEDSIGNAL */
    localparam SHAPE_MEDIAN = 3'd0;
    localparam SHAPE_16X8_TOP = 3'd1;
    localparam SHAPE_16X8_BOTTOM = 3'd2;
    localparam SHAPE_8X16_LEFT = 3'd3;
    localparam SHAPE_8X16_RIGHT = 3'd4;

    wire is_inter = is_p || is_b;
    reg [1:0] ref_slot;

    /* verilator lint_off UNUSEDSIGNAL */
    function sub_direct;
        input [3:0] sub_type;
        begin
            sub_direct = (sub_type[`LV_SUB_PRED] == `LV_PRED_DIRECT);
        end
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */

    // Direct 8x8 quadrants of the MB
    wire [3:0] sub_directs = {
        sub_direct(mb_subs[15:12]),
        sub_direct(mb_subs[11:8]),
        sub_direct(mb_subs[7:4]),
        sub_direct(mb_subs[3:0])
    };
    assign direct_quads = {4{is_bdirect}} | ({4{is_b && (mb_part == `LV_PART_8X8)}} & sub_directs);
    assign any_direct = |direct_quads;

    // List 0 differences come first, so list 1 starts after their count.
    function [2:0] shape_parts;
        input [1:0] shape;
        begin
            case (shape)
                `LV_SHAPE_8X8: shape_parts = 3'd1;
                `LV_SHAPE_4X4: shape_parts = 3'd4;
                default:       shape_parts = 3'd2;
            endcase
        end
    endfunction

    function [4:0] sub_l0;
        input [3:0] sub_type;
        begin
            sub_l0 = (!sub_direct(sub_type) && sub_type[0]) ?
                {2'd0, shape_parts(sub_type[`LV_SUB_SHAPE])} : 5'd0;
        end
    endfunction

    always @(*) begin
        case (mb_part)
            `LV_PART_16X16: l0_count = {4'd0, mb_pred0[0]};
            `LV_PART_8X8: begin
                l0_count = sub_l0(mb_subs[3:0]) + sub_l0(mb_subs[7:4])
                    + sub_l0(mb_subs[11:8]) + sub_l0(mb_subs[15:12]);
            end
            default: l0_count = {4'd0, mb_pred0[0]} + {4'd0, mb_pred1[0]};
        endcase
    end

    wire [        3:0] sub_type = mb_subs[4*quad+:4];
    wire sub_is_direct = is_bdirect || (is_b && sub_direct(sub_type));
    // A direct sub-MB is one 8x8 partition when its four blocks agree.
    wire [        1:0] sub_shape = sub_is_direct ?
        (dir_uniform[quad] ? `LV_SHAPE_8X8 : `LV_SHAPE_4X4) : sub_type[`LV_SUB_SHAPE];


    always @(*) begin
        part_x     = 2'd0;
        part_y     = 2'd0;
        part_w     = 2'd3;
        part_h     = 2'd3;
        ref_slot   = quad;
        part_shape = SHAPE_MEDIAN;
        part_pred  = is_b ? mb_pred0 : 2'b01;
        last_sub   = 1'b1;
        last_part  = 1'b1;
        if (spatial_fetch) begin
            ref_slot = 2'd0;
        end else if (split) begin
            part_x    = {quad[0], 1'b0};
            part_y    = {quad[1], 1'b0};
            part_w    = 2'd1;
            part_h    = 2'd1;
            part_pred = is_b ? sub_type[`LV_SUB_PRED] : 2'b01;
            case (sub_shape)
                `LV_SHAPE_8X4: begin
                    part_y   = {quad[1], sub[0]};
                    part_h   = 2'd0;
                    last_sub = sub[0];
                end
                `LV_SHAPE_4X8: begin
                    part_x   = {quad[0], sub[0]};
                    part_w   = 2'd0;
                    last_sub = sub[0];
                end
                `LV_SHAPE_4X4: begin
                    part_x   = {quad[0], sub[0]};
                    part_y   = {quad[1], sub[1]};
                    part_w   = 2'd0;
                    part_h   = 2'd0;
                    last_sub = (sub == 2'd3);
                end
                default: begin
                    last_sub = 1'b1;
                end
            endcase
            last_part = last_sub && (quad == 2'd3);
        end else if (is_inter) begin
            case (mb_part)
                `LV_PART_16X8: begin
                    part_y     = {quad[0], 1'b0};
                    part_h     = 2'd1;
                    part_shape = quad[0] ? SHAPE_16X8_BOTTOM : SHAPE_16X8_TOP;
                    last_part  = quad[0];
                    ref_slot   = {1'b0, quad[0]};
                    part_pred  = is_b ? (quad[0] ? mb_pred1 : mb_pred0) : 2'b01;
                end
                `LV_PART_8X16: begin
                    part_x     = {quad[0], 1'b0};
                    part_w     = 2'd1;
                    part_shape = quad[0] ? SHAPE_8X16_RIGHT : SHAPE_8X16_LEFT;
                    last_part  = quad[0];
                    ref_slot   = {1'b0, quad[0]};
                    part_pred  = is_b ? (quad[0] ? mb_pred1 : mb_pred0) : 2'b01;
                end
                default: begin
                    ref_slot = 2'd0;
                end
            endcase
        end else begin
            ref_slot  = 2'd0;
            part_pred = 2'b01;
        end
    end

    assign part_ref0 = is_inter ? mb_refs[5*ref_slot+:4] : 4'd0;
    assign part_ref1 = is_inter ? mb_refs[20+5*ref_slot+:4] : 4'd0;
    assign part_direct = is_bdirect || (split && sub_is_direct);
endmodule
