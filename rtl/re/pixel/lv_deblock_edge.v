// ============================================================================
// lv_deblock_edge.v : boundary strength and thresholds of each operation
// ============================================================================
`include "lv_defs.vh"

module lv_deblock_edge #(
    parameter TOP_W = 315
) (
    input  wire                   clk,
    // Operation at issue
    input  wire [            5:0] op,
    // Edge controls of the current MB
    input  wire                   internal_on,
    input  wire                   left_on,
    input  wire                   top_on,
    // Current MB
    input  wire                   cur_intra,
    input  wire                   cur_t8x8,
    input  wire [           15:0] cur_nz,
    input  wire [            5:0] cur_qp,
    input  wire [           11:0] cur_qpc,
    input  wire [            3:0] cur_alpha,
    input  wire [            3:0] cur_beta,
    input  wire [4*`LV_MVI_W-1:0] cur_mvi,
    // MB to the left
    input  wire                   left_intra,
    input  wire [           15:0] left_nz,
    input  wire [            5:0] left_qp,
    input  wire [           11:0] left_qpc,
    input  wire [4*`LV_MVI_W-1:0] left_mvi,
    // Bottom-row information of the MB above, slice number in bits 15:0
    // verilator lint_off UNUSEDSIGNAL
    input  wire [      TOP_W-1:0] top_info,
    // verilator lint_on UNUSEDSIGNAL
    // Filter parameters, four cycles after issue
    output reg  [           11:0] filt_strength,
    output reg  [           19:0] filt_tc0,
    output reg  [            7:0] filt_alpha,
    output reg  [            4:0] filt_beta,
    output reg                    filt_chroma,
    output reg                    filt_edge_on
);
    integer k;
    integer l;

    // ------------------------------------------------------------------------
    // Tables
    // ------------------------------------------------------------------------
    // Indices 52 to 63 never occur and repeat the last entry
    localparam [511:0] ALPHA = {
        {12{8'd255}},
        208'hffffe2cbb6a2907f71655a50473f38322d2824201c191614110f,
        208'h0d0c0a0908070605040400000000000000000000000000000000
    };
    localparam [319:0] BETA = {
        {12{5'd18}}, 260'h94a31841ef739ad6316b52929420e73188420c631884200000000000000000000
    };

    // tc0 for bS 1 to 3, five bits each, indexA 0 to 51
    function [14:0] tc0_row;
        input [5:0] index;
        begin
            case (index)
                6'd17, 6'd18, 6'd19, 6'd20: tc0_row = {5'd1, 5'd0, 5'd0};
                6'd21, 6'd22: tc0_row = {5'd1, 5'd1, 5'd0};
                6'd23, 6'd24, 6'd25, 6'd26: tc0_row = {5'd1, 5'd1, 5'd1};
                6'd27, 6'd28, 6'd29, 6'd30: tc0_row = {5'd2, 5'd1, 5'd1};
                6'd31, 6'd32: tc0_row = {5'd3, 5'd2, 5'd1};
                6'd33: tc0_row = {5'd3, 5'd2, 5'd2};
                6'd34: tc0_row = {5'd4, 5'd2, 5'd2};
                6'd35, 6'd36: tc0_row = {5'd4, 5'd3, 5'd2};
                6'd37: tc0_row = {5'd5, 5'd3, 5'd3};
                6'd38, 6'd39: tc0_row = {5'd6, 5'd4, 5'd3};
                6'd40: tc0_row = {5'd7, 5'd5, 5'd4};
                6'd41: tc0_row = {5'd8, 5'd5, 5'd4};
                6'd42: tc0_row = {5'd9, 5'd6, 5'd4};
                6'd43: tc0_row = {5'd10, 5'd7, 5'd5};
                6'd44: tc0_row = {5'd11, 5'd8, 5'd6};
                6'd45: tc0_row = {5'd13, 5'd8, 5'd6};
                6'd46: tc0_row = {5'd14, 5'd10, 5'd7};
                6'd47: tc0_row = {5'd16, 5'd11, 5'd8};
                6'd48: tc0_row = {5'd18, 5'd12, 5'd9};
                6'd49: tc0_row = {5'd20, 5'd13, 5'd10};
                6'd50: tc0_row = {5'd23, 5'd15, 5'd11};
                6'd51: tc0_row = {5'd25, 5'd17, 5'd13};
                default: tc0_row = 15'd0;
            endcase
        end
    endfunction

    // ------------------------------------------------------------------------
    // Operation decode
    // ------------------------------------------------------------------------
    // Luma vertical 0-15, chroma vertical 16-23, luma horizontal 24-39,
    // chroma horizontal 40-47
    // verilator lint_off UNUSEDSIGNAL
    wire [5:0] op_h = op - 6'd24;
    // verilator lint_on UNUSEDSIGNAL
    wire op_horizontal = (op >= 6'd24);
    wire op_chroma = (op >= 6'd16 && op < 6'd24) || (op >= 6'd40);
    wire [1:0] op_edge = op_chroma ? {1'b0, op[2]} : (op_horizontal ? op_h[3:2] : op[3:2]);
    wire [1:0] op_seg = op_chroma ? {1'b0, op[0]} : op[1:0];
    wire op_comp = op[1];

    wire [5:0] top_qp = top_info[21:16];
    wire [5:0] top_qpc_cb = top_info[27:22];
    wire [5:0] top_qpc_cr = top_info[33:28];
    wire [3:0] top_nz = top_info[37:34];
    wire top_intra = top_info[38];
    wire [19:0] top_refs = top_info[58:39];
    wire [255:0] top_mvs = top_info[314:59];

    // ------------------------------------------------------------------------
    // Block information of both sides
    // ------------------------------------------------------------------------
    function [75:0] block_info;
        input [`LV_MVI_W-1:0] mvi;
        input intra;
        input nz;
        input [1:0] sub;
        begin
            block_info = {mvi[10+64*sub+:64], mvi[9:0], nz, intra};
        end
    endfunction

    reg [75:0] q_info  [0:1];
    reg [75:0] p_info  [0:1];
    reg [ 1:0] q_bx    [0:1];
    reg [ 1:0] q_by    [0:1];
    reg [ 1:0] p_bx    [0:1];
    reg [ 1:0] p_by    [0:1];
    reg        edge_on;
    reg        mb_edge;

    always @(*) begin
        mb_edge = (op_edge == 2'd0);
        if (op_chroma) begin
            edge_on = mb_edge ? (op_horizontal ? top_on : left_on) : internal_on;
        end else begin
            edge_on = mb_edge ? (op_horizontal ? top_on : left_on) :
                (internal_on && !(cur_t8x8 && op_edge[0]));
        end
        for (k = 0; k < 2; k = k + 1) begin
            // Luma edge and segment of this pair
            if (op_chroma) begin
                q_bx[k] = op_horizontal ? {op_seg[0], k[0]} : {op_edge[0], 1'b0};
                q_by[k] = op_horizontal ? {op_edge[0], 1'b0} : {op_seg[0], k[0]};
            end else begin
                q_bx[k] = op_horizontal ? op_seg : op_edge;
                q_by[k] = op_horizontal ? op_edge : op_seg;
            end
            p_bx[k] = q_bx[k] - 2'd1;
            p_by[k] = q_by[k] - 2'd1;
            q_info[k] = block_info(
                cur_mvi[`LV_MVI_W*{q_by[k][1], q_bx[k][1]}+:`LV_MVI_W],
                cur_intra,
                cur_nz[{
                    q_by[k][1], q_bx[k][1], q_by[k][0], q_bx[k][0]
                }],
                {
                    q_by[k][0], q_bx[k][0]
                }
            );
            if (!op_horizontal && q_bx[k] == 2'd0) begin
                p_info[k] = block_info(
                    left_mvi[`LV_MVI_W*{q_by[k][1], 1'b1}+:`LV_MVI_W],
                    left_intra,
                    left_nz[{
                        q_by[k][1], 1'b1, q_by[k][0], 1'b1
                    }],
                    {
                        q_by[k][0], 1'b1
                    }
                );
            end else if (op_horizontal && q_by[k] == 2'd0) begin
                p_info[k] = {
                    top_mvs[64*q_bx[k]+:64], top_refs[10*q_bx[k][1]+:10], top_nz[q_bx[k]], top_intra
                };
            end else if (!op_horizontal) begin
                p_info[k] = block_info(
                    cur_mvi[`LV_MVI_W*{q_by[k][1], p_bx[k][1]}+:`LV_MVI_W],
                    cur_intra,
                    cur_nz[{
                        q_by[k][1], p_bx[k][1], q_by[k][0], p_bx[k][0]
                    }],
                    {
                        q_by[k][0], p_bx[k][0]
                    }
                );
            end else begin
                p_info[k] = block_info(
                    cur_mvi[`LV_MVI_W*{p_by[k][1], q_bx[k][1]}+:`LV_MVI_W],
                    cur_intra,
                    cur_nz[{
                        p_by[k][1], q_bx[k][1], p_by[k][0], q_bx[k][0]
                    }],
                    {
                        p_by[k][0], q_bx[k][0]
                    }
                );
            end
        end
    end

    // QP of both sides
    reg [5:0] p_qp;
    reg [5:0] q_qp;

    always @(*) begin
        if (op_chroma) begin
            q_qp = cur_qpc[6*op_comp+:6];
            if (mb_edge) begin
                p_qp = op_horizontal ? (op_comp ? top_qpc_cr : top_qpc_cb) : left_qpc[6*op_comp+:6];
            end else begin
                p_qp = q_qp;
            end
        end else begin
            q_qp = cur_qp;
            p_qp = mb_edge ? (op_horizontal ? top_qp : left_qp) : cur_qp;
        end
    end

    // ------------------------------------------------------------------------
    // Stage 0: block information
    // ------------------------------------------------------------------------
    reg        s0_chroma_reg;
    reg        s0_edge_on_reg;
    reg        s0_mb_edge_reg;
    reg [75:0] s0_p_info_reg  [0:1];
    reg [75:0] s0_q_info_reg  [0:1];
    reg [ 5:0] s0_p_qp_reg;
    reg [ 5:0] s0_q_qp_reg;

    always @(posedge clk) begin
        s0_chroma_reg    <= op_chroma;
        s0_edge_on_reg   <= edge_on;
        s0_mb_edge_reg   <= mb_edge;
        s0_p_info_reg[0] <= p_info[0];
        s0_p_info_reg[1] <= p_info[1];
        s0_q_info_reg[0] <= q_info[0];
        s0_q_info_reg[1] <= q_info[1];
        s0_p_qp_reg      <= p_qp;
        s0_q_qp_reg      <= q_qp;
    end

    wire [2:0] strength0;
    wire [2:0] strength1;

    lv_deblock_bs u_bs0 (
        .p_info  (s0_p_info_reg[0]),
        .q_info  (s0_q_info_reg[0]),
        .mb_edge (s0_mb_edge_reg),
        .strength(strength0)
    );

    lv_deblock_bs u_bs1 (
        .p_info  (s0_p_info_reg[1]),
        .q_info  (s0_q_info_reg[1]),
        .mb_edge (s0_mb_edge_reg),
        .strength(strength1)
    );

    // The rounding bit of the average is dropped
    // verilator lint_off UNUSEDSIGNAL
    wire [6:0] qp_sum = {1'b0, s0_p_qp_reg} + {1'b0, s0_q_qp_reg} + 7'd1;
    // verilator lint_on UNUSEDSIGNAL
    wire signed [7:0] index_a_raw = $signed(
        {2'b00, qp_sum[6:1]}
    ) + $signed(
        {{3{cur_alpha[3]}}, cur_alpha, 1'b0}
    );
    wire signed [7:0] index_b_raw = $signed(
        {2'b00, qp_sum[6:1]}
    ) + $signed(
        {{3{cur_beta[3]}}, cur_beta, 1'b0}
    );
    wire [5:0] index_a = index_a_raw[7] ? 6'd0 : (index_a_raw > 8'sd51) ? 6'd51 : index_a_raw[5:0];
    wire [5:0] index_b = index_b_raw[7] ? 6'd0 : (index_b_raw > 8'sd51) ? 6'd51 : index_b_raw[5:0];

    // ------------------------------------------------------------------------
    // Stage 1: strengths and indices
    // ------------------------------------------------------------------------
    reg s1_chroma_reg;
    reg s1_edge_on_reg;
    reg [2:0] s1_strength_reg[0:1];
    reg [5:0] s1_index_a_reg;
    reg [5:0] s1_index_b_reg;

    always @(posedge clk) begin
        s1_chroma_reg      <= s0_chroma_reg;
        s1_edge_on_reg     <= s0_edge_on_reg;
        s1_strength_reg[0] <= s0_edge_on_reg ? strength0 : 3'd0;
        s1_strength_reg[1] <= s0_edge_on_reg ? (s0_chroma_reg ? strength1 : strength0) : 3'd0;
        s1_index_a_reg     <= index_a;
        s1_index_b_reg     <= index_b;
    end

    // ------------------------------------------------------------------------
    // Stage 2: table reads
    // ------------------------------------------------------------------------
    reg        s2_chroma_reg;
    reg        s2_edge_on_reg;
    reg [ 2:0] s2_strength_reg [0:3];
    reg [ 7:0] s2_alpha_reg;
    reg [ 4:0] s2_beta_reg;
    reg [14:0] s2_tc0_line_reg;

    always @(posedge clk) begin
        s2_chroma_reg   <= s1_chroma_reg;
        s2_edge_on_reg  <= s1_edge_on_reg;
        s2_alpha_reg    <= ALPHA[8*s1_index_a_reg+:8];
        s2_beta_reg     <= BETA[5*s1_index_b_reg+:5];
        s2_tc0_line_reg <= tc0_row(s1_index_a_reg);
        for (l = 0; l < 4; l = l + 1) begin
            s2_strength_reg[l] <= s1_strength_reg[l/2];
        end
    end

    // ------------------------------------------------------------------------
    // Stage 3: filter parameters per line
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        filt_chroma  <= s2_chroma_reg;
        filt_edge_on <= s2_edge_on_reg;
        filt_alpha   <= s2_alpha_reg;
        filt_beta    <= s2_beta_reg;
        for (l = 0; l < 4; l = l + 1) begin
            filt_strength[3*l+:3] <= s2_strength_reg[l];
            case (s2_strength_reg[l])
                3'd1: filt_tc0[5*l+:5] <= s2_tc0_line_reg[4:0];
                3'd2: filt_tc0[5*l+:5] <= s2_tc0_line_reg[9:5];
                default: filt_tc0[5*l+:5] <= s2_tc0_line_reg[14:10];
            endcase
        end
    end

endmodule
