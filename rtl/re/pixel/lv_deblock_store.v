// ============================================================================
// lv_deblock_store.v : four MB slots of 4x4 blocks in two parities
// ============================================================================
module lv_deblock_store (
    input  wire         clk,
    // Reconstructed block into the input slot
    input  wire         in_we,
    input  wire [  1:0] in_slot,
    input  wire         in_parity,
    input  wire [  3:0] in_addr,
    input  wire [127:0] in_data,
    // Filter side, one block of each parity
    input  wire [  1:0] work_we,
    input  wire [  3:0] work_wr_slot,
    input  wire [  7:0] work_wr_addr,
    input  wire [255:0] work_wr_data,
    input  wire [  1:0] work_rd_en,
    input  wire [  3:0] work_rd_slot,
    input  wire [  7:0] work_rd_addr,
    output wire [255:0] work_rd_data,
    // Output side, the same word of both parities
    input  wire         out_rd_en,
    input  wire [  1:0] out_slot,
    input  wire [  3:0] out_addr,
    output wire [255:0] out_rd_data
);
    localparam SLOTS = 4;
    localparam BLOCK_W = 128;
    localparam WORDS = 16;

    genvar slot;
    genvar parity;

    wire [BLOCK_W-1:0] ram_rd_data  [0:2*SLOTS-1];
    reg  [        1:0] work_slot_reg[        0:1];
    reg  [        1:0] out_slot_reg;

    // ------------------------------------------------------------------------
    // One register-file RAM per slot and parity
    // ------------------------------------------------------------------------
    // A filter operation reads and writes one block of each parity, and the
    // output unit reads one slot, so no RAM ever sees two requests at once.
    generate
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
            for (parity = 0; parity < 2; parity = parity + 1) begin : g_parity
                wire in_hit = in_we && (in_slot == slot) && (in_parity == parity);
                wire work_wr_hit = work_we[parity] && (work_wr_slot[2*parity+:2] == slot);
                wire work_rd_hit = work_rd_en[parity] && (work_rd_slot[2*parity+:2] == slot);
                wire out_rd_hit = out_rd_en && (out_slot == slot);

                lv_ram_tp #(
                    .WIDTH         (BLOCK_W),
                    .DEPTH         (WORDS),
                    .MIN_MACRO_BITS(0)
                ) u_ram (
                    .clk    (clk),
                    .wr_en  (in_hit || work_wr_hit),
                    .wr_addr(in_hit ? in_addr : work_wr_addr[4*parity+:4]),
                    .wr_data(in_hit ? in_data : work_wr_data[BLOCK_W*parity+:BLOCK_W]),
                    .rd_en  (work_rd_hit || out_rd_hit),
                    .rd_addr(work_rd_hit ? work_rd_addr[4*parity+:4] : out_addr),
                    .rd_data(ram_rd_data[2*slot+parity])
                );
            end
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Read data select
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (work_rd_en[0]) begin
            work_slot_reg[0] <= work_rd_slot[1:0];
        end
        if (work_rd_en[1]) begin
            work_slot_reg[1] <= work_rd_slot[3:2];
        end
        if (out_rd_en) begin
            out_slot_reg <= out_slot;
        end
    end

    assign work_rd_data = {ram_rd_data[2*work_slot_reg[1]+1], ram_rd_data[2*work_slot_reg[0]]};
    assign out_rd_data  = {ram_rd_data[2*out_slot_reg+1], ram_rd_data[2*out_slot_reg]};

endmodule
