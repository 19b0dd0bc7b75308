// ============================================================================
// lv_iqit_idct8_1d.v : one 8-point inverse transform, two stages
// ============================================================================
module lv_iqit_idct8_1d (
    input  wire            clk,
    input  wire            enable,
    input  wire [8*20-1:0] in_values,
    output wire [8*24-1:0] out_values
);
    genvar g;

    wire signed [23:0] d[0:7];
    generate
        for (g = 0; g < 8; g = g + 1) begin : g_in
            assign d[g] = {{4{in_values[20*g+19]}}, in_values[20*g+:20]};
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Even and odd parts
    // ------------------------------------------------------------------------
    reg signed [23:0] a_reg[0:7];

    always @(posedge clk) begin
        if (enable) begin
            a_reg[0] <= d[0] + d[4];
            a_reg[4] <= d[0] - d[4];
            a_reg[2] <= (d[2] >>> 1) - d[6];
            a_reg[6] <= d[2] + (d[6] >>> 1);
            a_reg[1] <= d[5] - d[3] - d[7] - (d[7] >>> 1);
            a_reg[3] <= d[1] + d[7] - d[3] - (d[3] >>> 1);
            a_reg[5] <= d[7] - d[1] + d[5] + (d[5] >>> 1);
            a_reg[7] <= d[3] + d[5] + d[1] + (d[1] >>> 1);
        end
    end

    // ------------------------------------------------------------------------
    // Butterflies
    // ------------------------------------------------------------------------
    wire signed [23:0] b0 = a_reg[0] + a_reg[6];
    wire signed [23:0] b2 = a_reg[4] + a_reg[2];
    wire signed [23:0] b4 = a_reg[4] - a_reg[2];
    wire signed [23:0] b6 = a_reg[0] - a_reg[6];
    wire signed [23:0] b1 = a_reg[1] + (a_reg[7] >>> 2);
    wire signed [23:0] b7 = a_reg[7] - (a_reg[1] >>> 2);
    wire signed [23:0] b3 = a_reg[3] + (a_reg[5] >>> 2);
    wire signed [23:0] b5 = (a_reg[3] >>> 2) - a_reg[5];

    reg signed [23:0] out_reg[0:7];

    always @(posedge clk) begin
        if (enable) begin
            out_reg[0] <= b0 + b7;
            out_reg[1] <= b2 + b5;
            out_reg[2] <= b4 + b3;
            out_reg[3] <= b6 + b1;
            out_reg[4] <= b6 - b1;
            out_reg[5] <= b4 - b3;
            out_reg[6] <= b2 - b5;
            out_reg[7] <= b0 - b7;
        end
    end

    generate
        for (g = 0; g < 8; g = g + 1) begin : g_out
            assign out_values[24*g+:24] = out_reg[g];
        end
    endgenerate
endmodule
