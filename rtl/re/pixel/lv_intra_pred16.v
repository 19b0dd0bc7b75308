// ============================================================================
// lv_intra_pred16.v : 16x16 luma and chroma prediction of one 4x4 block
// ============================================================================
module lv_intra_pred16 (
    // Block position
    input  wire            is_chroma_blk,
    input  wire [     1:0] bx,
    input  wire [     1:0] by,
    input  wire            comp,
    // Modes of the MB
    input  wire [     1:0] i16_mode,
    input  wire [     1:0] chroma_mode,
    // Neighbor samples, unavailable ones already 128
    input  wire [   127:0] top_luma_bus,
    input  wire [   127:0] left_luma_bus,
    input  wire [   127:0] top_chroma_bus,
    input  wire [   127:0] left_chroma_bus,
    input  wire            use_top,
    input  wire            use_left,
    // Parameters of the MB
    input  wire [    59:0] plane_a,
    input  wire [    38:0] plane_b,
    input  wire [    38:0] plane_c,
    input  wire [     7:0] dc16,
    output reg  [16*8-1:0] pred_mb
);
    integer k;

    wire [7:0] top_luma[0:15];
    wire [7:0] left_luma[0:15];
    wire [7:0] top_chroma[0:15];
    wire [7:0] left_chroma[0:15];

    genvar g;
    generate
        for (g = 0; g < 16; g = g + 1) begin : g_edges
            assign top_luma[g]    = top_luma_bus[8*g+:8];
            assign left_luma[g]   = left_luma_bus[8*g+:8];
            assign top_chroma[g]  = top_chroma_bus[8*g+:8];
            assign left_chroma[g] = left_chroma_bus[8*g+:8];
        end
    endgenerate

    reg [7:0] chroma_top4[0:3];
    reg [7:0] chroma_left4[0:3];
    reg [9:0] chroma_sum_top;
    reg [9:0] chroma_sum_left;
    reg [7:0] chroma_dc;

    reg signed [19:0] plane_value;
    reg [1:0] plane_sel;
    reg [3:0] plane_x;
    reg [3:0] plane_y;
    // verilator lint_off UNUSEDSIGNAL
    wire [9:0] chroma_round_top = chroma_sum_top + 10'd2;
    wire [9:0] chroma_round_left = chroma_sum_left + 10'd2;
    wire [10:0] chroma_round_both = {1'b0, chroma_sum_top} + {1'b0, chroma_sum_left} + 11'd4;
    // verilator lint_on UNUSEDSIGNAL

    always @(*) begin
        chroma_sum_top  = 10'd0;
        chroma_sum_left = 10'd0;
        for (k = 0; k < 4; k = k + 1) begin
            chroma_top4[k]  = top_chroma[{comp, bx[0], k[1:0]}];
            chroma_left4[k] = left_chroma[{comp, by[0], k[1:0]}];
            chroma_sum_top  = chroma_sum_top + {2'b00, chroma_top4[k]};
            chroma_sum_left = chroma_sum_left + {2'b00, chroma_left4[k]};
        end
    end

    always @(*) begin
        // Chroma DC: the corner blocks use both edges, the others prefer one
        if ((bx[0] == by[0]) && use_top && use_left) begin
            chroma_dc = chroma_round_both[10:3];
        end else if ((bx[0] && !by[0]) || (bx[0] == by[0])) begin
            chroma_dc = use_top ? chroma_round_top[9:2] :
                use_left ? chroma_round_left[9:2] : 8'd128;
        end else begin
            chroma_dc = use_left ? chroma_round_left[9:2] :
                use_top ? chroma_round_top[9:2] : 8'd128;
        end

        plane_sel = is_chroma_blk ? (comp ? 2'd2 : 2'd1) : 2'd0;
        for (k = 0; k < 16; k = k + 1) begin
            plane_x = {bx, k[1:0]};
            plane_y = {by, k[3:2]};
            plane_value = $signed(plane_a[20*plane_sel+:20]) +
                $signed(plane_b[13*plane_sel+:13]) * $signed({1'b0, plane_x}) +
                $signed(plane_c[13*plane_sel+:13]) * $signed({1'b0, plane_y});
            plane_value = plane_value >>> 5;
            if (is_chroma_blk) begin
                case (chroma_mode)
                    2'd0: pred_mb[8*k+:8] = chroma_dc;
                    2'd1: pred_mb[8*k+:8] = chroma_left4[k/4];
                    2'd2: pred_mb[8*k+:8] = chroma_top4[k%4];
                    default:
                    pred_mb[8*k+:8] = plane_value[19] ? 8'd0 :
                        (plane_value > 20'sd255) ? 8'd255 : plane_value[7:0];
                endcase
            end else begin
                case (i16_mode)
                    2'd0: pred_mb[8*k+:8] = top_luma[{bx, k[1:0]}];
                    2'd1: pred_mb[8*k+:8] = left_luma[{by, k[3:2]}];
                    2'd2: pred_mb[8*k+:8] = dc16;
                    default:
                    pred_mb[8*k+:8] = plane_value[19] ? 8'd0 :
                        (plane_value > 20'sd255) ? 8'd255 : plane_value[7:0];
                endcase
            end
        end
    end

endmodule
