// ============================================================================
// lv_iqit_idct4.v : pipelined 4x4 inverse transform
// ============================================================================
`include "lv_defs.vh"

module lv_iqit_idct4 #(
    parameter TAG_W = 8
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    advance,
    input  wire                    in_valid,
    input  wire                    in_bypass,
    input  wire [       16*16-1:0] in_coefs,
    input  wire [       TAG_W-1:0] in_tag,
    output reg                     out_valid,
    output wire [16*`LV_RES_W-1:0] out_residuals,
    output reg  [       TAG_W-1:0] out_tag
);
    integer k;
    genvar g;

    // ------------------------------------------------------------------------
    // Row pass
    // ------------------------------------------------------------------------
    reg                     valid_a_reg;
    reg                     bypass_a_reg;
    reg         [TAG_W-1:0] tag_a_reg;
    reg signed  [     17:0] row_reg      [0:15];
    wire signed [     17:0] row_next     [0:15];

    generate
        for (g = 0; g < 4; g = g + 1) begin : g_row
            wire signed [17:0] d0 = {{2{in_coefs[16*(4*g+0)+15]}}, in_coefs[16*(4*g+0)+:16]};
            wire signed [17:0] d1 = {{2{in_coefs[16*(4*g+1)+15]}}, in_coefs[16*(4*g+1)+:16]};
            wire signed [17:0] d2 = {{2{in_coefs[16*(4*g+2)+15]}}, in_coefs[16*(4*g+2)+:16]};
            wire signed [17:0] d3 = {{2{in_coefs[16*(4*g+3)+15]}}, in_coefs[16*(4*g+3)+:16]};
            wire signed [17:0] e0 = d0 + d2;
            wire signed [17:0] e1 = d0 - d2;
            wire signed [17:0] e2 = (d1 >>> 1) - d3;
            wire signed [17:0] e3 = d1 + (d3 >>> 1);
            assign row_next[4*g+0] = in_bypass ? d0 : e0 + e3;
            assign row_next[4*g+1] = in_bypass ? d1 : e1 + e2;
            assign row_next[4*g+2] = in_bypass ? d2 : e1 - e2;
            assign row_next[4*g+3] = in_bypass ? d3 : e0 - e3;
        end
    endgenerate

    always @(posedge clk) begin
        if (advance) begin
            for (k = 0; k < 16; k = k + 1) begin
                row_reg[k] <= row_next[k];
            end
            bypass_a_reg <= in_bypass;
            tag_a_reg    <= in_tag;
        end
    end

    // ------------------------------------------------------------------------
    // Column pass and rounding
    // ------------------------------------------------------------------------
    reg signed  [`LV_RES_W-1:0] res_reg [0:15];
    wire signed [`LV_RES_W-1:0] res_next[0:15];

    generate
        for (g = 0; g < 4; g = g + 1) begin : g_col
            wire signed [19:0] f0 = {{2{row_reg[g][17]}}, row_reg[g]};
            wire signed [19:0] f1 = {{2{row_reg[4+g][17]}}, row_reg[4+g]};
            wire signed [19:0] f2 = {{2{row_reg[8+g][17]}}, row_reg[8+g]};
            wire signed [19:0] f3 = {{2{row_reg[12+g][17]}}, row_reg[12+g]};
            wire signed [19:0] g0 = f0 + f2;
            wire signed [19:0] g1 = f0 - f2;
            wire signed [19:0] g2 = (f1 >>> 1) - f3;
            wire signed [19:0] g3 = f1 + (f3 >>> 1);
            // Residuals of conforming streams fit 16 bits, the sign bits above are dropped
            // verilator lint_off UNUSEDSIGNAL
            wire signed [19:0] h0 = (g0 + g3 + 20'sd32) >>> 6;
            wire signed [19:0] h1 = (g1 + g2 + 20'sd32) >>> 6;
            wire signed [19:0] h2 = (g1 - g2 + 20'sd32) >>> 6;
            wire signed [19:0] h3 = (g0 - g3 + 20'sd32) >>> 6;
            // verilator lint_on UNUSEDSIGNAL
            assign res_next[g] = bypass_a_reg ? f0[`LV_RES_W-1:0] : h0[`LV_RES_W-1:0];
            assign res_next[4+g] = bypass_a_reg ? f1[`LV_RES_W-1:0] : h1[`LV_RES_W-1:0];
            assign res_next[8+g] = bypass_a_reg ? f2[`LV_RES_W-1:0] : h2[`LV_RES_W-1:0];
            assign res_next[12+g] = bypass_a_reg ? f3[`LV_RES_W-1:0] : h3[`LV_RES_W-1:0];
            assign out_residuals[`LV_RES_W*g+:`LV_RES_W] = res_reg[g];
            assign out_residuals[`LV_RES_W*(4+g)+:`LV_RES_W] = res_reg[4+g];
            assign out_residuals[`LV_RES_W*(8+g)+:`LV_RES_W] = res_reg[8+g];
            assign out_residuals[`LV_RES_W*(12+g)+:`LV_RES_W] = res_reg[12+g];
        end
    endgenerate

    always @(posedge clk) begin
        if (advance) begin
            for (k = 0; k < 16; k = k + 1) begin
                res_reg[k] <= res_next[k];
            end
            out_tag <= tag_a_reg;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            valid_a_reg <= 1'b0;
            out_valid   <= 1'b0;
        end else if (advance) begin
            valid_a_reg <= in_valid;
            out_valid   <= valid_a_reg;
        end
    end
endmodule
