// ============================================================================
// lv_deblock_bs.v : boundary strength of one block pair
// ============================================================================
module lv_deblock_bs (
    // Block info: {mv1 y, mv1 x, mv0 y, mv0 x, ref1, ref0, nonzero, intra},
    // each reference {valid, DPB index}
    input  wire [75:0] p_info,
    input  wire [75:0] q_info,
    input  wire        mb_edge,
    output reg  [ 2:0] strength
);
    wire        p_intra = p_info[0];
    wire        q_intra = q_info[0];
    wire        p_nz = p_info[1];
    wire        q_nz = q_info[1];
    wire [ 4:0] p_ref0 = p_info[6:2];
    wire [ 4:0] p_ref1 = p_info[11:7];
    wire [ 4:0] q_ref0 = q_info[6:2];
    wire [ 4:0] q_ref1 = q_info[11:7];
    wire [31:0] p_mv0 = p_info[43:12];
    wire [31:0] p_mv1 = p_info[75:44];
    wire [31:0] q_mv0 = q_info[43:12];
    wire [31:0] q_mv1 = q_info[75:44];

    // A vector pair differs by four quarter samples or more in x or y
    function far;
        input [31:0] a;
        input [31:0] b;
        reg signed [16:0] dx;
        reg signed [16:0] dy;
        begin
            dx  = {a[15], a[15:0]} - {b[15], b[15:0]};
            dy  = {a[31], a[31:16]} - {b[31], b[31:16]};
            far = (dx >= 17'sd4) || (dx <= -17'sd4) || (dy >= 17'sd4) || (dy <= -17'sd4);
        end
    endfunction

    wire [ 1:0] p_count = {1'b0, p_ref0[4]} + {1'b0, p_ref1[4]};
    wire [ 1:0] q_count = {1'b0, q_ref0[4]} + {1'b0, q_ref1[4]};

    // One vector each
    wire [ 3:0] p_single_ref = p_ref0[4] ? p_ref0[3:0] : p_ref1[3:0];
    wire [ 3:0] q_single_ref = q_ref0[4] ? q_ref0[3:0] : q_ref1[3:0];
    wire [31:0] p_single_mv = p_ref0[4] ? p_mv0 : p_mv1;
    wire [31:0] q_single_mv = q_ref0[4] ? q_mv0 : q_mv1;
    wire        single_diff = (p_single_ref != q_single_ref) || far(p_single_mv, q_single_mv);

    // Two vectors each
    wire        direct = (p_ref0[3:0] == q_ref0[3:0]) && (p_ref1[3:0] == q_ref1[3:0]);
    wire        crossed = (p_ref0[3:0] == q_ref1[3:0]) && (p_ref1[3:0] == q_ref0[3:0]);
    wire        far_direct = far(p_mv0, q_mv0) || far(p_mv1, q_mv1);
    wire        far_cross = far(p_mv0, q_mv1) || far(p_mv1, q_mv0);
    reg         double_diff;

    always @(*) begin
        if (!direct && !crossed) begin
            double_diff = 1'b1;
        end else if (p_ref0[3:0] != p_ref1[3:0]) begin
            double_diff = direct ? far_direct : far_cross;
        end else begin
            // Both vectors on one picture: either pairing may match
            double_diff = far_direct && far_cross;
        end
    end

    always @(*) begin
        if (p_intra || q_intra) begin
            strength = mb_edge ? 3'd4 : 3'd3;
        end else if (p_nz || q_nz) begin
            strength = 3'd2;
        end else if (p_count != q_count) begin
            strength = 3'd1;
        end else if (p_count == 2'd1) begin
            strength = {2'b00, single_diff};
        end else if (p_count == 2'd2) begin
            strength = {2'b00, double_diff};
        end else begin
            strength = 3'd0;
        end
    end
endmodule
