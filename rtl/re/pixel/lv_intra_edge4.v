// ============================================================================
// lv_intra_edge4.v : edge samples, mode and prediction of an intra 4x4 block
// ============================================================================
module lv_intra_edge4 (
    // Block of the MB and whether it is an 8x8 block's first
    input  wire [     3:0] blk_reg,
    input  wire [     1:0] bx,
    input  wire [     1:0] by,
    input  wire            is_i8,
    // Reconstructed luma of the MB
    input  wire [  2047:0] rec_luma_bus,
    // Neighbor samples, unavailable ones already 128
    input  wire [   127:0] top_luma_bus,
    input  wire [    63:0] tr_luma_bus,
    input  wire [   127:0] left_luma_bus,
    input  wire [     7:0] tl_luma,
    // Neighbor availability and modes
    input  wire            use_top,
    input  wire            use_left,
    input  wire            use_tr,
    input  wire            use_tl,
    input  wire            avail_left_reg,
    input  wire            avail_top_reg,
    input  wire            cip_reg,
    input  wire            left_inter,
    input  wire            top_inter,
    input  wire            left_nxn,
    input  wire            top_nxn,
    input  wire [    15:0] left_modes,
    input  wire [    15:0] top_modes,
    // Modes of the MB so far, and as coded
    input  wire [    63:0] cur_modes_bus,
    input  wire [    63:0] modes_syntax_reg,
    output reg  [     3:0] mode4,
    output wire [16*8-1:0] pred4
);
    integer k;
    genvar g;

    wire [7:0] top_luma[0:15];
    wire [7:0] tr_luma[0:7];
    wire [7:0] left_luma[0:15];
    wire [7:0] rec_luma_reg[0:255];
    wire [3:0] cur_modes_reg[0:15];

    generate
        for (g = 0; g < 16; g = g + 1) begin : g_edges
            assign top_luma[g]      = top_luma_bus[8*g+:8];
            assign left_luma[g]     = left_luma_bus[8*g+:8];
            assign cur_modes_reg[g] = cur_modes_bus[4*g+:4];
        end
        for (g = 0; g < 8; g = g + 1) begin : g_tr
            assign tr_luma[g] = tr_luma_bus[8*g+:8];
        end
        for (g = 0; g < 256; g = g + 1) begin : g_rec
            assign rec_luma_reg[g] = rec_luma_bus[8*g+:8];
        end
    endgenerate

    function [3:0] blk_index;
        input [1:0] x;
        input [1:0] y;
        begin
            blk_index = {y[1], x[1], y[0], x[0]};
        end
    endfunction

    // Top-right inside the MB is decoded already for these blocks
    localparam [15:0] TR_INSIDE = 16'b0101_0111_0100_0100;

    // ------------------------------------------------------------------------
    // Intra 4x4 edge and mode
    // ------------------------------------------------------------------------
    reg [7:0] top4       [0:3];
    reg [7:0] tr4        [0:3];
    reg [7:0] left4      [0:3];
    reg [7:0] corner4;
    reg       top4_ok;
    reg       left4_ok;
    reg       tr4_ok;
    reg       corner4_ok;

    always @(*) begin
        for (k = 0; k < 4; k = k + 1) begin
            if (by == 2'd0) begin
                top4[k] = top_luma[{bx, k[1:0]}];
                tr4[k]  = (bx == 2'd3) ? tr_luma[k] : top_luma[{bx+2'd1, k[1:0]}];
            end else begin
                top4[k] = rec_luma_reg[{by-2'd1, 2'd3, bx, k[1:0]}];
                tr4[k]  = rec_luma_reg[{by-2'd1, 2'd3, bx+2'd1, k[1:0]}];
            end
            if (bx == 2'd0) begin
                left4[k] = left_luma[{by, k[1:0]}];
            end else begin
                left4[k] = rec_luma_reg[{by, k[1:0], bx-2'd1, 2'd3}];
            end
        end
        if (by == 2'd0) begin
            corner4 = (bx == 2'd0) ? tl_luma : top_luma[{bx-2'd1, 2'd3}];
        end else begin
            corner4 = (bx == 2'd0) ? left_luma[{by - 2'd1, 2'd3}] :
                rec_luma_reg[{by - 2'd1, 2'd3, bx - 2'd1, 2'd3}];
        end
        top4_ok = (by != 2'd0) || use_top;
        left4_ok = (bx != 2'd0) || use_left;
        corner4_ok = (by == 2'd0) ? ((bx == 2'd0) ? use_tl : use_top) :
            ((bx == 2'd0) ? use_left : 1'b1);
        if (by == 2'd0) begin
            tr4_ok = (bx == 2'd3) ? use_tr : use_top;
        end else begin
            tr4_ok = TR_INSIDE[blk_reg[3:0]];
        end
    end

    reg [13*8-1:0] edge4;

    always @(*) begin
        for (k = 0; k < 4; k = k + 1) begin
            edge4[8*(3-k)+:8] = left4_ok ? left4[k] : 8'd128;
            edge4[8*(5+k)+:8] = top4_ok ? top4[k] : 8'd128;
            edge4[8*(9+k)+:8] = tr4_ok ? tr4[k] : top4_ok ? top4[3] : 8'd128;
        end
        edge4[8*4+:8] = corner4_ok ? corner4 : 8'd128;
    end

    // Predicted mode from the left (A) and top (B) neighbors; an 8x8 block
    // uses the neighbors of its top-left 4x4 block and its own syntax entry
    wire [3:0] syntax_index = is_i8 ? {2'b00, blk_reg[3:2]} : blk_reg[3:0];
    reg  [3:0] mode_a;
    reg  [3:0] mode_b;
    reg        dc_forced;
    reg  [3:0] mode_pred;

    always @(*) begin
        dc_forced = 1'b0;
        if (bx != 2'd0) begin
            mode_a = cur_modes_reg[blk_index(bx-2'd1, by)];
        end else if (!avail_left_reg || (left_inter && cip_reg)) begin
            mode_a    = 4'd2;
            dc_forced = 1'b1;
        end else if (!left_nxn) begin
            mode_a = 4'd2;
        end else begin
            mode_a = left_modes[4*by+:4];
        end
        if (by != 2'd0) begin
            mode_b = cur_modes_reg[blk_index(bx, by-2'd1)];
        end else if (!avail_top_reg || (top_inter && cip_reg)) begin
            mode_b    = 4'd2;
            dc_forced = 1'b1;
        end else if (!top_nxn) begin
            mode_b = 4'd2;
        end else begin
            mode_b = top_modes[4*bx+:4];
        end
        mode_pred = dc_forced ? 4'd2 : (mode_a < mode_b) ? mode_a : mode_b;
        if (modes_syntax_reg[4*syntax_index+3]) begin
            mode4 = mode_pred;
        end else if ({1'b0, modes_syntax_reg[4*syntax_index+:3]} < mode_pred) begin
            mode4 = {1'b0, modes_syntax_reg[4*syntax_index+:3]};
        end else begin
            mode4 = {1'b0, modes_syntax_reg[4*syntax_index+:3]} + 4'd1;
        end
    end


    lv_intra_pred4 u_pred4 (
        .edge_samples  (edge4),
        .top_available (top4_ok),
        .left_available(left4_ok),
        .mode          (mode4),
        .pred          (pred4)
    );

endmodule
