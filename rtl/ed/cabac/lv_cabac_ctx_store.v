// ============================================================================
// lv_cabac_ctx_store.v : context state RAM and its initialization
// ============================================================================
`include "lv_cabac_ops.vh"

module lv_cabac_ctx_store (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       init_start,
    input  wire [                1:0] init_table,
    input  wire [                5:0] init_qp,
    output wire                       init_busy,
    input  wire                       rd_en,
    input  wire [  `LV_CTX_IDX_W-1:0] rd_idx,
    output reg  [`LV_CTX_STATE_W-1:0] rd_state,
    input  wire                       wr_en,
    input  wire [  `LV_CTX_IDX_W-1:0] wr_idx,
    input  wire [`LV_CTX_STATE_W-1:0] wr_state
);

    localparam BANKS = 4;
    localparam BANK_DEPTH = 256;

    // ------------------------------------------------------------------------
    // Initialization walk, four contexts a cycle
    // ------------------------------------------------------------------------
    reg        walk_active_reg;
    reg [ 7:0] walk_addr_reg;
    reg        calc_valid_reg;
    reg [ 7:0] calc_addr_reg;
    reg [63:0] calc_mn_reg;
    reg [ 1:0] table_reg;
    reg [ 5:0] qp_reg;

    assign init_busy = walk_active_reg || calc_valid_reg;

    wire [63:0] rom_mn;
    genvar bank;
    generate
        for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_rom
            lv_cabac_init_rom u_rom (
                .table_sel(table_reg),
                .ctx_idx  ({walk_addr_reg, bank[1:0]}),
                .init_mn  (rom_mn[16*bank+:16])
            );
        end
    endgenerate

    always @(posedge clk) begin
        if (!rst_n) begin
            walk_active_reg <= 1'b0;
            walk_addr_reg   <= 8'd0;
            calc_valid_reg  <= 1'b0;
            calc_addr_reg   <= 8'd0;
            calc_mn_reg     <= 64'h0;
            table_reg       <= 2'd0;
            qp_reg          <= 6'd0;
        end else begin
            if (init_start) begin
                walk_active_reg <= 1'b1;
                walk_addr_reg   <= 8'd0;
                table_reg       <= init_table;
                qp_reg          <= (init_qp > 6'd51) ? 6'd51 : init_qp;
            end else if (walk_active_reg) begin
                walk_addr_reg <= walk_addr_reg + 8'd1;
                if (walk_addr_reg == 8'd255) begin
                    walk_active_reg <= 1'b0;
                end
            end
            calc_valid_reg <= walk_active_reg && !init_start;
            calc_addr_reg  <= walk_addr_reg;
            calc_mn_reg    <= rom_mn;
        end
    end

    // ------------------------------------------------------------------------
    // preCtxState = Clip3(1, 126, ((m * SliceQP) >> 4) + n)
    // ------------------------------------------------------------------------
    function [6:0] initial_state;
        input [15:0] mn;
        input [5:0] qp;
        reg signed [ 7:0] m;
        reg signed [ 7:0] n;
        reg signed [14:0] product;
        reg signed [14:0] pre;
        begin
            m       = mn[15:8];
            n       = mn[7:0];
            product = m * $signed({1'b0, qp});
            pre     = (product >>> 4) + $signed({{7{n[7]}}, n});
            if (pre < 15'sd1) begin
                pre = 15'sd1;
            end else if (pre > 15'sd126) begin
                pre = 15'sd126;
            end
            if (pre <= 15'sd63) begin
                initial_state = {1'b0, 6'd63 - pre[5:0]};
            end else begin
                initial_state = {1'b1, pre[5:0]};
            end
        end
    endfunction

    // ------------------------------------------------------------------------
    // Banks
    // ------------------------------------------------------------------------
    reg  [1:0] rd_bank_reg;
    wire [6:0] bank_rd_data[0:BANKS-1];

    always @(posedge clk) begin
        if (rd_en) begin
            rd_bank_reg <= rd_idx[1:0];
        end
    end

    generate
        for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
            wire update_hit = wr_en && (wr_idx[1:0] == bank[1:0]);
            wire bank_wr_en = calc_valid_reg || update_hit;
            wire [7:0] bank_wr_addr = calc_valid_reg ? calc_addr_reg : wr_idx[9:2];
            wire [6:0] bank_wr_data = calc_valid_reg ? initial_state(
                calc_mn_reg[16*bank+:16], qp_reg
            ) : wr_state;

            lv_ram_tp #(
                .WIDTH(7),
                .DEPTH(BANK_DEPTH)
            ) u_ram (
                .clk    (clk),
                .wr_en  (bank_wr_en),
                .wr_addr(bank_wr_addr),
                .wr_data(bank_wr_data),
                .rd_en  (rd_en),
                .rd_addr(rd_idx[9:2]),
                .rd_data(bank_rd_data[bank])
            );
        end
    endgenerate

    always @* begin
        rd_state = bank_rd_data[rd_bank_reg];
    end

endmodule
