// ============================================================================
// lv_iqit_idct8.v : 8x8 inverse transform with 4x4 block output
// ============================================================================
`include "lv_defs.vh"

module lv_iqit_idct8 (
    input  wire                      clk,
    input  wire                      rst_n,
    // Block in
    output wire                      can_launch,
    input  wire                      launch,
    input  wire                      launch_zero,
    input  wire [               1:0] launch_blk8,
    input  wire [         64*16-1:0] launch_coefs,
    // Residual blocks out
    output wire                      m_valid,
    input  wire                      m_ready,
    output wire [  16*`LV_RES_W-1:0] m_data,
    output wire [`LV_PRED_BLK_W-1:0] m_blk,
    output wire                      m_zero
);
    genvar g;
    genvar h;
    integer       k;

    // ------------------------------------------------------------------------
    // Sequencing
    // ------------------------------------------------------------------------
    reg     [2:0] step_reg;
    reg           out_busy_reg;
    reg     [1:0] out_sub_reg;
    reg     [1:0] blk8_reg;
    reg     [1:0] pending_blk8_reg;
    reg           zero_reg;

    wire          out_take = out_busy_reg && m_ready;
    // The column results wait in the units while the previous block still leaves
    wire          hold = (step_reg == 3'd4) && out_busy_reg;
    assign can_launch = (step_reg == 3'd0) && !(launch_zero && out_busy_reg);

    always @(posedge clk) begin
        if (!rst_n) begin
            step_reg         <= 3'd0;
            out_busy_reg     <= 1'b0;
            out_sub_reg      <= 2'd0;
            blk8_reg         <= 2'd0;
            pending_blk8_reg <= 2'd0;
            zero_reg         <= 1'b0;
        end else begin
            if (launch && can_launch) begin
                if (launch_zero) begin
                    blk8_reg     <= launch_blk8;
                    zero_reg     <= 1'b1;
                    out_busy_reg <= 1'b1;
                end else begin
                    pending_blk8_reg <= launch_blk8;
                    step_reg         <= 3'd1;
                end
            end else if (step_reg == 3'd4 && !out_busy_reg) begin
                step_reg     <= 3'd0;
                out_busy_reg <= 1'b1;
                blk8_reg     <= pending_blk8_reg;
                zero_reg     <= 1'b0;
            end else if (step_reg != 3'd0 && step_reg != 3'd4) begin
                step_reg <= step_reg + 3'd1;
            end
            if (out_take) begin
                out_sub_reg <= out_sub_reg + 2'd1;
                if (out_sub_reg == 2'd3) begin
                    out_busy_reg <= 1'b0;
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Row pass then column pass through eight units
    // ------------------------------------------------------------------------
    wire [8*24-1:0] unit_out[0:7];

    generate
        for (g = 0; g < 8; g = g + 1) begin : g_unit
            wire [8*20-1:0] unit_in;
            for (h = 0; h < 8; h = h + 1) begin : g_lane
                // Rows take coefficient (g, h), columns take row h's output g
                assign unit_in[20*h+:20] = (step_reg == 3'd2) ? unit_out[h][24*g+:20] :
                    {{4{launch_coefs[16*(8*g+h)+15]}}, launch_coefs[16*(8*g+h)+:16]};
            end
            lv_iqit_idct8_1d u_unit (
                .clk       (clk),
                .enable    (!hold),
                .in_values (unit_in),
                .out_values(unit_out[g])
            );
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Rounding into the output block
    // ------------------------------------------------------------------------
    // Unit g of the column pass holds column g, so sample (y, x) is unit x lane y
    reg [`LV_RES_W-1:0] result_reg[0:63];

    generate
        for (g = 0; g < 8; g = g + 1) begin : g_round_x
            for (h = 0; h < 8; h = h + 1) begin : g_round_y
                wire signed [23:0] full = $signed(unit_out[g][24*h+:24]) + 24'sd32;
                // verilator lint_off UNUSEDSIGNAL
                wire signed [23:0] scaled = full >>> 6;
                // verilator lint_on UNUSEDSIGNAL
                always @(posedge clk) begin
                    if (step_reg == 3'd4 && !out_busy_reg) begin
                        result_reg[8*h+g] <= scaled[`LV_RES_W-1:0];
                    end else if (launch && can_launch && launch_zero) begin
                        result_reg[8*h+g] <= {`LV_RES_W{1'b0}};
                    end
                end
            end
        end
    endgenerate

    // ------------------------------------------------------------------------
    // 4x4 block selection
    // ------------------------------------------------------------------------
    reg [16*`LV_RES_W-1:0] block;

    always @(*) begin
        for (k = 0; k < 16; k = k + 1) begin
            block[`LV_RES_W*k+:`LV_RES_W] = result_reg[8*(4*out_sub_reg[1]+k/4)+
                4*out_sub_reg[0]+k%4];
        end
    end

    assign m_valid = out_busy_reg;
    assign m_data  = block;
    assign m_blk   = {1'b0, blk8_reg, out_sub_reg};
    assign m_zero  = zero_reg;
endmodule
