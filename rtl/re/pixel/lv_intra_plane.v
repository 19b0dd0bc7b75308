// ============================================================================
// lv_intra_plane.v : plane and 16x16 DC parameters of an MB
// ============================================================================
module lv_intra_plane (
    input  wire         clk,
    // Neighbor samples, unavailable ones already 128
    input  wire [127:0] top_luma_bus,
    input  wire [127:0] left_luma_bus,
    input  wire [127:0] top_chroma_bus,
    input  wire [127:0] left_chroma_bus,
    input  wire [  7:0] tl_luma,
    input  wire [  7:0] tl_cb,
    input  wire [  7:0] tl_cr,
    input  wire         use_top,
    input  wire         use_left,
    // Sums, slopes and offsets, one step a cycle
    input  wire [  2:0] prep,
    // Luma, Cb and Cr parameters
    output wire [ 59:0] plane_a,
    output wire [ 38:0] plane_b,
    output wire [ 38:0] plane_c,
    output reg  [  7:0] dc16_reg
);
    genvar g;
    integer k;

    reg signed [15:0] plane_h_reg[0:2];
    reg signed [15:0] plane_v_reg[0:2];
    reg signed [12:0] plane_b_reg[0:2];
    reg signed [12:0] plane_c_reg[0:2];
    reg signed [19:0] plane_a_reg[0:2];

    wire [7:0] top_luma[0:15];
    wire [7:0] left_luma[0:15];
    wire [7:0] top_chroma[0:15];
    wire [7:0] left_chroma[0:15];

    generate
        for (g = 0; g < 16; g = g + 1) begin : g_edges
            assign top_luma[g]    = top_luma_bus[8*g+:8];
            assign left_luma[g]   = left_luma_bus[8*g+:8];
            assign top_chroma[g]  = top_chroma_bus[8*g+:8];
            assign left_chroma[g] = left_chroma_bus[8*g+:8];
        end
        for (g = 0; g < 3; g = g + 1) begin : g_out
            assign plane_a[20*g+:20] = plane_a_reg[g];
            assign plane_b[13*g+:13] = plane_b_reg[g];
            assign plane_c[13*g+:13] = plane_c_reg[g];
        end
    endgenerate

    // Luma edges as signed samples for the gradient sums
    wire signed [9:0] luma_top_s [-1:15];
    wire signed [9:0] luma_left_s[-1:15];
    wire signed [9:0] cb_top_s   [ -1:7];
    wire signed [9:0] cb_left_s  [ -1:7];
    wire signed [9:0] cr_top_s   [ -1:7];
    wire signed [9:0] cr_left_s  [ -1:7];

    assign luma_top_s[-1]  = {2'b00, tl_luma};
    assign luma_left_s[-1] = {2'b00, tl_luma};
    assign cb_top_s[-1]    = {2'b00, tl_cb};
    assign cb_left_s[-1]   = {2'b00, tl_cb};
    assign cr_top_s[-1]    = {2'b00, tl_cr};
    assign cr_left_s[-1]   = {2'b00, tl_cr};

    generate
        for (g = 0; g < 16; g = g + 1) begin : g_luma_edge
            assign luma_top_s[g]  = {2'b00, top_luma[g]};
            assign luma_left_s[g] = {2'b00, left_luma[g]};
        end
        for (g = 0; g < 8; g = g + 1) begin : g_chroma_edge
            assign cb_top_s[g]  = {2'b00, top_chroma[g]};
            assign cr_top_s[g]  = {2'b00, top_chroma[8+g]};
            assign cb_left_s[g] = {2'b00, left_chroma[g]};
            assign cr_left_s[g] = {2'b00, left_chroma[8+g]};
        end
    endgenerate

    function signed [15:0] weighted;
        input signed [9:0] high;
        input signed [9:0] low;
        input [3:0] weight;
        reg signed [15:0] diff;
        begin
            diff     = {{6{high[9]}}, high} - {{6{low[9]}}, low};
            weighted = diff * $signed({12'd0, weight});
        end
    endfunction

    reg signed [15:0] luma_h;
    reg signed [15:0] luma_v;
    reg signed [15:0] cb_h;
    reg signed [15:0] cb_v;
    reg signed [15:0] cr_h;
    reg signed [15:0] cr_v;
    reg        [12:0] sum_top16;
    reg        [12:0] sum_left16;

    always @(*) begin
        luma_h = 16'sd0;
        luma_v = 16'sd0;
        for (k = 1; k <= 8; k = k + 1) begin
            luma_h = luma_h + weighted(luma_top_s[7+k], luma_top_s[7-k], k[3:0]);
            luma_v = luma_v + weighted(luma_left_s[7+k], luma_left_s[7-k], k[3:0]);
        end
        cb_h = 16'sd0;
        cb_v = 16'sd0;
        cr_h = 16'sd0;
        cr_v = 16'sd0;
        for (k = 1; k <= 4; k = k + 1) begin
            cb_h = cb_h + weighted(cb_top_s[3+k], cb_top_s[3-k], k[3:0]);
            cb_v = cb_v + weighted(cb_left_s[3+k], cb_left_s[3-k], k[3:0]);
            cr_h = cr_h + weighted(cr_top_s[3+k], cr_top_s[3-k], k[3:0]);
            cr_v = cr_v + weighted(cr_left_s[3+k], cr_left_s[3-k], k[3:0]);
        end
        sum_top16  = 13'd0;
        sum_left16 = 13'd0;
        for (k = 0; k < 16; k = k + 1) begin
            sum_top16  = sum_top16 + {5'd0, top_luma[k]};
            sum_left16 = sum_left16 + {5'd0, left_luma[k]};
        end
    end

    // Rounded averages drop their fraction bits
    // verilator lint_off UNUSEDSIGNAL
    wire [12:0] dc16_both = {1'b0, sum_top16[11:0]} + {1'b0, sum_left16[11:0]} + 13'd16;
    wire [12:0] dc16_top = sum_top16 + 13'd8;
    wire [12:0] dc16_left = sum_left16 + 13'd8;
    // verilator lint_on UNUSEDSIGNAL

    // b and c: luma (5x + 32) >> 6, chroma (34x + 32) >> 6
    // verilator lint_off UNUSEDSIGNAL
    function signed [12:0] slope;
        input signed [15:0] value;
        input chroma;
        reg signed [21:0] scaled;
        begin
            if (chroma) begin
                scaled = ({{6{value[15]}}, value} <<< 5) + ({{6{value[15]}}, value} <<< 1) + 22'sd32;
            end else begin
                scaled = ({{6{value[15]}}, value} <<< 2) + {{6{value[15]}}, value} + 22'sd32;
            end
            slope = scaled[18:6];
        end
    endfunction
    // verilator lint_on UNUSEDSIGNAL

    always @(posedge clk) begin
        if (prep[0]) begin
            plane_h_reg[0] <= luma_h;
            plane_v_reg[0] <= luma_v;
            plane_h_reg[1] <= cb_h;
            plane_v_reg[1] <= cb_v;
            plane_h_reg[2] <= cr_h;
            plane_v_reg[2] <= cr_v;
            if (use_top && use_left) begin
                dc16_reg <= dc16_both[12:5];
            end else if (use_top) begin
                dc16_reg <= dc16_top[11:4];
            end else if (use_left) begin
                dc16_reg <= dc16_left[11:4];
            end else begin
                dc16_reg <= 8'd128;
            end
        end
        if (prep[1]) begin
            for (k = 0; k < 3; k = k + 1) begin
                plane_b_reg[k] <= slope(plane_h_reg[k], k != 0);
                plane_c_reg[k] <= slope(plane_v_reg[k], k != 0);
            end
        end
        if (prep[2]) begin
            // A = 16 (p[-1,N-1] + p[N-1,-1]) - (N/2-1)(b + c) + 16
            plane_a_reg[0] <= ({12'd0, top_luma[15]} + {12'd0, left_luma[15]}) * 16 -
                7 * ({{7{plane_b_reg[0][12]}}, plane_b_reg[0]} +
                {{7{plane_c_reg[0][12]}}, plane_c_reg[0]}) + 20'sd16;
            plane_a_reg[1] <= ({12'd0, top_chroma[7]} + {12'd0, left_chroma[7]}) * 16 -
                3 * ({{7{plane_b_reg[1][12]}}, plane_b_reg[1]} +
                {{7{plane_c_reg[1][12]}}, plane_c_reg[1]}) + 20'sd16;
            plane_a_reg[2] <= ({12'd0, top_chroma[15]} + {12'd0, left_chroma[15]}) * 16 -
                3 * ({{7{plane_b_reg[2][12]}}, plane_b_reg[2]} +
                {{7{plane_c_reg[2][12]}}, plane_c_reg[2]}) + 20'sd16;
        end
    end

endmodule
