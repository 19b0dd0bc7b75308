// ============================================================================
// lv_sched_size.v : buffer size, range ends and watchdog budget
// ============================================================================
`include "lv_defs.vh"

module lv_sched_size #(
    parameter PAGES_W = 16
) (
    input wire clk,

    // Descriptor fields, held from the field cycle to the decision
    input wire [           8:0] width,
    input wire [           8:0] height,
    input wire [`LV_ADDR_W-1:0] out_addr,
    input wire [`LV_ADDR_W-1:0] bs_addr,
    input wire [          31:0] bs_len,
    input wire [          31:0] wd_limit,

    // Results, settled six cycles after the fields
    output reg [ PAGES_W-1:0] pages_reg,
    output reg [`LV_ADDR_W:0] out_end_reg,
    output reg [`LV_ADDR_W:0] bs_end_reg,
    output reg [        31:0] budget_reg
);
    localparam ADDR_W = `LV_ADDR_W;

    // ------------------------------------------------------------------------
    // Buffer size in 4 KB pages and the address range checks
    // ------------------------------------------------------------------------
    // With a = H*ceil(W/4), b = H*ceil(W/32) and c = W*H the seven sections
    // take 2*ceil(a/4) + 2*ceil(a/8) + ceil(b/8) + ceil(b/16) + ceil(c/32).
    reg [17:0] size_a_reg;
    reg [14:0] size_b_reg;
    reg [17:0] size_c_reg;

    wire [9:0] w_round4 = {1'b0, width} + 10'd3;
    wire [9:0] w_round32 = {1'b0, width} + 10'd31;
    wire [7:0] w_quads = w_round4[9:2];
    wire [4:0] w_rows32 = w_round32[9:5];
    wire [18:0] a_pages4 = ({1'b0, size_a_reg} + 19'd3) >> 2;
    wire [18:0] a_pages8 = ({1'b0, size_a_reg} + 19'd7) >> 3;
    wire [18:0] b_pages8 = ({4'd0, size_b_reg} + 19'd7) >> 3;
    wire [18:0] b_pages16 = ({4'd0, size_b_reg} + 19'd15) >> 4;
    wire [18:0] c_pages32 = ({1'b0, size_c_reg} + 19'd31) >> 5;
    wire [19:0] pages_sum = {a_pages4, 1'b0} + {a_pages8, 1'b0} + {1'b0, b_pages8} +
        {1'b0, b_pages16} + {1'b0, c_pages32};

    always @(posedge clk) begin
        size_a_reg  <= height * w_quads;
        size_b_reg  <= height * w_rows32;
        size_c_reg  <= width * height;
        pages_reg   <= pages_sum[PAGES_W-1:0];
        out_end_reg <= {1'b0, out_addr} + {{(ADDR_W + 1 - PAGES_W - 12) {1'b0}}, pages_reg, 12'd0};
        bs_end_reg  <= {1'b0, bs_addr} + {9'd0, bs_len};
    end

    // ------------------------------------------------------------------------
    // Watchdog budget: limit times MBs, saturated
    // ------------------------------------------------------------------------
    // The product is taken in nibble slices and summed over three cycles.
    // It is ready six cycles after the fields, long before the decision.
    reg     [ 31:0] wd_limit_reg;
    reg     [175:0] nibble_part_reg;
    reg     [103:0] byte_part_reg;
    reg     [ 34:0] part_low_reg;
    reg     [ 34:0] part_high_reg;
    wire    [ 50:0] budget_sum = {16'd0, part_low_reg} + {part_high_reg, 16'd0};
    integer         nibble;

    always @(posedge clk) begin
        wd_limit_reg <= wd_limit;
        for (nibble = 0; nibble < 8; nibble = nibble + 1) begin
            nibble_part_reg[nibble*22+:22] <= wd_limit_reg[nibble*4+:4] * size_c_reg;
        end
        for (nibble = 0; nibble < 4; nibble = nibble + 1) begin
            byte_part_reg[nibble*26+:26] <= {4'd0, nibble_part_reg[nibble*44+:22]} +
                {nibble_part_reg[nibble*44+22+:22], 4'd0};
        end
        part_low_reg  <= {9'd0, byte_part_reg[0+:26]} + {1'b0, byte_part_reg[26+:26], 8'd0};
        part_high_reg <= {9'd0, byte_part_reg[52+:26]} + {1'b0, byte_part_reg[78+:26], 8'd0};
        budget_reg    <= (budget_sum[50:32] != 19'd0) ? 32'hFFFF_FFFF : budget_sum[31:0];
    end

    wire unused_size = &{1'b0, pages_sum[19:PAGES_W], w_round4[1:0], w_round32[4:0]};

endmodule
