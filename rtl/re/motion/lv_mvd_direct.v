// ============================================================================
// lv_mvd_direct.v : spatial and temporal direct motion of one MB
// ============================================================================
`include "lv_defs.vh"

// Derives the direct motion of the 16 4x4 blocks of an MB, one 8x8 quadrant
// a cycle, from the spatial predictors or from the co-located record. A
// block is {list 1 {ref, vector}, list 0 {ref, vector}}, ref 6'h3F for an
// unused list. With direct_8x8_inference the corner 4x4 block of each
// co-located quadrant stands for the quadrant. A quadrant takes seven
// stages from issue to its blocks: list 0 map, three DistScaleFactor stages,
// factor, scaled vectors and the blocks themselves.
module lv_mvd_direct (
    input wire clk,
    input wire rst_n,

    input  wire start,
    output wire busy,

    // Mode and the quadrants that take direct motion
    input wire       spatial,
    input wire [3:0] quads,
    input wire       inference,

    // Spatial predictors: reference (6'h3F when negative) and vector per list
    input wire [           5:0] sref0,
    input wire [           5:0] sref1,
    input wire [2*`LV_MV_W-1:0] smv0,
    input wire [2*`LV_MV_W-1:0] smv1,

    // Co-located record, quadrant q in bits 168q+167:168q
    input wire [4*168-1:0] col,

    // Tables
    input wire [                      4:0] nref0,
    input wire [                    127:0] list0,
    input wire [            `LV_DPB_W-1:0] col_entry,
    input wire [`LV_MAX_DPB*`LV_POC_W-1:0] dpb_poc,
    input wire [          `LV_MAX_DPB-1:0] dpb_long,
    input wire [            `LV_POC_W-1:0] cur_poc,

    // Result
    output reg  [16*2*(6+2*`LV_MV_W)-1:0] blocks,
    output reg  [                    3:0] uniform,
    output wire                           whole,
    output reg                            map_error
);
    localparam MV_W = `LV_MV_W;
    localparam VEC_W = 2 * MV_W;
    localparam LB = 6 + VEC_W;
    localparam BLOCK_W = 2 * LB;
    localparam REF_NONE = 6'h3F;

    localparam CARRY_W = 2 + 1 + 1 + 4 + 1 + 4 + 4 * VEC_W;
    localparam DEPTH = 7;

    // ------------------------------------------------------------------------
    // Issue, one quadrant a cycle
    // ------------------------------------------------------------------------
    reg [2:0] quad_reg;
    reg [DEPTH-1:1] valid_reg;
    wire issue = !quad_reg[2];
    assign busy = issue || (|valid_reg);

    always @(posedge clk) begin
        if (!rst_n) begin
            quad_reg  <= 3'd4;
            valid_reg <= {(DEPTH - 1) {1'b0}};
        end else begin
            if (start) begin
                quad_reg <= 3'd0;
            end else if (issue) begin
                quad_reg <= quad_reg + 1'b1;
            end
            valid_reg <= {valid_reg[DEPTH-2:1], issue};
        end
    end

    // ------------------------------------------------------------------------
    // Co-located quadrant
    // ------------------------------------------------------------------------
    wire [1:0] q = quad_reg[1:0];
    wire [167:0] col_quad = col[168*q+:168];
    wire col_inter = col_quad[`LV_MOT_INTER];
    wire [4:0] col_ref = col_quad[`LV_MOT_REF];
    wire col_long = col_quad[`LV_MOT_LONG];
    wire [`LV_POC_W-1:0] col_poc = col_quad[`LV_MOT_POC];
    wire col_short = !dpb_long[col_entry];

    function [VEC_W-1:0] col_vec;
        input [167:0] quad;
        input [1:0] k;
        begin
            col_vec = quad[VEC_W*k+:VEC_W];
        end
    endfunction

    function near_zero;
        input [MV_W-1:0] value;
        begin
            near_zero = ($signed(value) >= -16'sd1) && ($signed(value) <= 16'sd1);
        end
    endfunction

    reg [4*VEC_W-1:0] issue_vec;
    reg [3:0] issue_zero;
    reg [VEC_W-1:0] vec;
    integer k;
    always @(*) begin
        for (k = 0; k < 4; k = k + 1) begin
            vec = col_inter ? col_vec(col_quad, inference ? q : k[1:0]) : {VEC_W{1'b0}};
            issue_vec[VEC_W*k+:VEC_W] = vec;
            issue_zero[k] = col_short && col_inter && (col_ref == 5'd0) &&
                near_zero(vec[MV_W-1:0]) && near_zero(vec[VEC_W-1:MV_W]);
        end
    end

    // ------------------------------------------------------------------------
    // Temporal: refIdxL0 from the co-located reference's identity
    // ------------------------------------------------------------------------
    reg [`LV_POC_W-1:0] list_poc[0:15];
    reg [15:0] list_long;
    reg [3:0] map_ref;
    reg map_found;
    integer i;
    always @(*) begin
        map_ref   = 4'd0;
        map_found = 1'b0;
        for (i = 15; i >= 0; i = i - 1) begin
            list_poc[i]  = dpb_poc[`LV_POC_W*list0[4*i+:4]+:`LV_POC_W];
            list_long[i] = dpb_long[list0[4*i+:4]];
            if ((i <= nref0) && (list_poc[i] == col_poc) && (list_long[i] == col_long)) begin
                map_ref   = i[3:0];
                map_found = 1'b1;
            end
        end
    end

    wire [3:0] tref0 = col_inter ? map_ref : 4'd0;

    // ------------------------------------------------------------------------
    // Stage 1: mapped reference
    // ------------------------------------------------------------------------
    reg [CARRY_W-1:0] carry_reg[1:DEPTH-1];
    reg [`LV_POC_W-1:0] poc0_reg;
    reg [`LV_POC_W-1:0] poc1_reg;

    always @(posedge clk) begin
        carry_reg[1] <= {q, col_inter, map_found, tref0, list_long[tref0], issue_zero, issue_vec};
        poc0_reg <= list_poc[tref0];
        poc1_reg <= dpb_poc[`LV_POC_W*col_entry+:`LV_POC_W];
    end

    // ------------------------------------------------------------------------
    // Stages 2 to 4: DistScaleFactor
    // ------------------------------------------------------------------------
    wire td_zero;
    wire [10:0] dsf;

    lv_mvd_dsf #(
        .STAGES(3)
    ) u_dsf (
        .clk    (clk),
        .cur_poc(cur_poc),
        .poc0   (poc0_reg),
        .poc1   (poc1_reg),
        .td_zero(td_zero),
        .dsf    (dsf)
    );

    integer s;
    always @(posedge clk) begin
        for (s = 2; s < DEPTH; s = s + 1) begin
            carry_reg[s] <= carry_reg[s-1];
        end
    end

    // ------------------------------------------------------------------------
    // Stage 5: factor and copy
    // ------------------------------------------------------------------------
    wire [CARRY_W-1:0] carry4 = carry_reg[4];
    reg [10:0] dsf_reg;
    reg copy_reg;

    always @(posedge clk) begin
        dsf_reg  <= dsf;
        copy_reg <= carry4[4*VEC_W+4] || td_zero;
    end

    // ------------------------------------------------------------------------
    // Stage 6: scaled list 0 vectors
    // ------------------------------------------------------------------------
    // (factor * value + 128) >> 8, wrapped to 16 bits
    /* verilator lint_off UNUSEDSIGNAL */
    function [MV_W-1:0] scale;
        input [10:0] factor;
        input [MV_W-1:0] value;
        reg signed [27:0] product;
        begin
            product = $signed(factor) * $signed(value) + 28'sd128;
            scale   = product[8+:MV_W];
        end
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */

    wire [CARRY_W-1:0] carry5 = carry_reg[5];
    reg [4*VEC_W-1:0] mv0_reg;
    reg copy5_reg;
    integer j;

    always @(posedge clk) begin
        for (j = 0; j < 4; j = j + 1) begin
            mv0_reg[VEC_W*j+:MV_W] <= copy_reg ? carry5[VEC_W*j+:MV_W] : scale(
                dsf_reg, carry5[VEC_W*j+:MV_W]
            );
            mv0_reg[VEC_W*j+MV_W+:MV_W] <= copy_reg ? carry5[VEC_W*j+MV_W+:MV_W] : scale(
                dsf_reg, carry5[VEC_W*j+MV_W+:MV_W]
            );
        end
        copy5_reg <= copy_reg;
    end

    // ------------------------------------------------------------------------
    // Stage 7: blocks of the quadrant
    // ------------------------------------------------------------------------
    wire [CARRY_W-1:0] carry6 = carry_reg[6];
    wire [4*VEC_W-1:0] out_vec = carry6[4*VEC_W-1:0];
    wire [3:0] out_zero = carry6[4*VEC_W+:4];
    wire [3:0] out_tref0 = carry6[4*VEC_W+5+:4];
    wire out_found = carry6[4*VEC_W+9];
    wire out_inter = carry6[4*VEC_W+10];
    wire [1:0] out_q = carry6[4*VEC_W+11+:2];

    wire both_none = (sref0 == REF_NONE) && (sref1 == REF_NONE);
    reg [BLOCK_W-1:0] quad_block[0:3];
    reg [VEC_W-1:0] mv_col;
    reg [VEC_W-1:0] mv0;
    integer b;
    always @(*) begin
        for (b = 0; b < 4; b = b + 1) begin
            mv_col = out_vec[VEC_W*b+:VEC_W];
            mv0    = mv0_reg[VEC_W*b+:VEC_W];
            if (spatial) begin
                if (both_none) begin
                    quad_block[b] = {6'd0, {VEC_W{1'b0}}, 6'd0, {VEC_W{1'b0}}};
                end else begin
                    quad_block[b] = {
                        sref1,
                        ((sref1 == REF_NONE) || ((sref1 == 6'd0) && out_zero[b])) ?
                            {VEC_W{1'b0}} : smv1,
                        sref0,
                        ((sref0 == REF_NONE) || ((sref0 == 6'd0) && out_zero[b])) ?
                            {VEC_W{1'b0}} : smv0
                    };
                end
            end else begin
                quad_block[b] = {
                    6'd0,
                    copy5_reg ? {VEC_W{1'b0}} :
                        {mv0[VEC_W-1:MV_W] - mv_col[VEC_W-1:MV_W],
                         mv0[MV_W-1:0] - mv_col[MV_W-1:0]},
                    {2'b00, out_tref0},
                    mv0
                };
            end
        end
    end

    // The MB is one 16x16 partition when its four quadrants agree.
    assign whole = (&uniform) && (blocks[0+:BLOCK_W] == blocks[BLOCK_W*2+:BLOCK_W])
        && (blocks[0+:BLOCK_W] == blocks[BLOCK_W*8+:BLOCK_W])
        && (blocks[0+:BLOCK_W] == blocks[BLOCK_W*10+:BLOCK_W]);

    integer w;
    always @(posedge clk) begin
        if (start) begin
            map_error <= 1'b0;
        end else if (valid_reg[DEPTH-1]) begin
            for (w = 0; w < 4; w = w + 1) begin
                blocks[BLOCK_W*{out_q[1], w[1], out_q[0], w[0]}+:BLOCK_W] <= quad_block[w];
            end
            uniform[out_q] <= (quad_block[0] == quad_block[1])
                && (quad_block[0] == quad_block[2]) && (quad_block[0] == quad_block[3]);
            // Only a quadrant that takes direct motion reports a reference
            // missing from list 0.
            if (!spatial && quads[out_q] && out_inter && !out_found) begin
                map_error <= 1'b1;
            end
        end
    end

endmodule
