// ============================================================================
// lv_deblock_lines.v : block reads and write-backs of the filter operations
// ============================================================================
module lv_deblock_lines (
    input  wire         clk,
    input  wire         rst_n,
    // Operation at issue
    input  wire         op_valid,
    input  wire [  5:0] op,
    // Slots of the current MB and of the MB to its left
    input  wire [  1:0] cur_slot,
    input  wire [  1:0] left_slot,
    input  wire         left_present,
    // Filter lines, four cycles after issue, and their results a cycle later
    output reg  [255:0] filt_lines,
    input  wire         filt_edge_on,
    input  wire [255:0] filtered,
    output wire         busy,
    // Block store, one block of each parity
    output reg  [  1:0] work_we,
    output reg  [  3:0] work_wr_slot,
    output reg  [  7:0] work_wr_addr,
    output reg  [255:0] work_wr_data,
    output reg  [  1:0] work_rd_en,
    output reg  [  3:0] work_rd_slot,
    output reg  [  7:0] work_rd_addr,
    input  wire [255:0] work_rd_data
);
    integer k;
    integer l;
    integer t;

    // ------------------------------------------------------------------------
    // Block pair of an operation
    // ------------------------------------------------------------------------
    // A slot holds luma blocks of block rows -1 to 3 and chroma blocks of
    // rows -1 to 1 of each plane. Neighbouring blocks are in opposite
    // parities, so the two sides of an edge are read in the same cycle.
    function [5:0] block_word;
        input chroma;
        input comp;
        input [1:0] bx;
        input [2:0] block_row;
        reg [3:0] addr;
        begin
            if (chroma) begin
                addr = 4'd10 + {3'd0, comp} * 4'd3 + {1'b0, block_row};
            end else begin
                addr = {block_row, bx[1]};
            end
            // {parity, left, address}
            block_word = {bx[0] ^ block_row[0], 1'b0, addr};
        end
    endfunction

    // {horizontal, p word, q word}
    // verilator lint_off UNUSEDSIGNAL
    function [12:0] op_blocks;
        input [5:0] number;
        reg [5:0] number_h;
        reg       horizontal;
        reg       chroma;
        reg [1:0] edge_index;
        reg [1:0] seg;
        reg [5:0] p_word;
        reg [5:0] q_word;
        begin
            number_h   = number - 6'd24;
            horizontal = (number >= 6'd24);
            chroma     = ((number >= 6'd16) && (number < 6'd24)) || (number >= 6'd40);
            edge_index = chroma ? {1'b0, number[2]} : (horizontal ? number_h[3:2] : number[3:2]);
            seg        = chroma ? {1'b0, number[0]} : number[1:0];
            if (horizontal) begin
                q_word = block_word(chroma, number[1], seg, {1'b0, edge_index} + 3'd1);
                p_word = block_word(chroma, number[1], seg, {1'b0, edge_index});
            end else begin
                q_word = block_word(chroma, number[1], edge_index, {1'b0, seg} + 3'd1);
                p_word = block_word(chroma, number[1], edge_index - 2'd1, {1'b0, seg} + 3'd1);
                // Column -1 is the last block column of the left MB
                if (edge_index == 2'd0) begin
                    p_word =
                        block_word(chroma, number[1], chroma ? 2'd1 : 2'd3, {1'b0, seg} + 3'd1);
                    p_word[4] = 1'b1;
                end
            end
            op_blocks = {horizontal, p_word, q_word};
        end
    endfunction
    // verilator lint_on UNUSEDSIGNAL

    // ------------------------------------------------------------------------
    // Issue pipeline
    // ------------------------------------------------------------------------
    reg  [ 1:0] valid_reg;
    reg  [ 5:0] op_reg                            [0:1];
    wire [12:0] blocks = op_blocks(op_reg[1]);
    wire        p_parity = blocks[11];
    wire        p_left = blocks[10];
    wire        q_parity = blocks[5];

    // Read stage: the RAMs hold the blocks a cycle later
    reg         rd_valid_reg;
    reg  [12:0] rd_blocks_reg;
    wire        rd_horizontal = rd_blocks_reg[12];
    wire        rd_p_parity = rd_blocks_reg[11];

    // Filter stage and write-back stage
    reg         filt_valid_reg;
    reg  [12:0] filt_blocks_reg;
    reg         wb_valid_reg;
    reg         wb_edge_on_reg;
    reg  [12:0] wb_blocks_reg;
    wire        wb_horizontal = wb_blocks_reg[12];
    wire        wb_p_parity = wb_blocks_reg[11];
    wire        wb_p_left = wb_blocks_reg[10];

    always @(posedge clk) begin
        if (!rst_n) begin
            valid_reg      <= 2'b00;
            rd_valid_reg   <= 1'b0;
            filt_valid_reg <= 1'b0;
            wb_valid_reg   <= 1'b0;
        end else begin
            valid_reg      <= {valid_reg[0], op_valid};
            rd_valid_reg   <= valid_reg[1];
            filt_valid_reg <= rd_valid_reg;
            wb_valid_reg   <= filt_valid_reg;
        end
    end

    always @(posedge clk) begin
        op_reg[0]       <= op;
        op_reg[1]       <= op_reg[0];
        rd_blocks_reg   <= blocks;
        filt_blocks_reg <= rd_blocks_reg;
        wb_blocks_reg   <= filt_blocks_reg;
        wb_edge_on_reg  <= filt_edge_on;
    end

    assign busy = |valid_reg || rd_valid_reg || filt_valid_reg || wb_valid_reg;

    // ------------------------------------------------------------------------
    // Reads
    // ------------------------------------------------------------------------
    // A left block is read only when that MB is present, because the slot
    // may be under output otherwise.
    always @(*) begin
        work_rd_en   = 2'b00;
        work_rd_slot = {cur_slot, cur_slot};
        work_rd_addr = {blocks[3:0], blocks[3:0]};
        if (valid_reg[1]) begin
            work_rd_en[q_parity] = 1'b1;
            work_rd_en[p_parity] = !p_left || left_present;
        end
        work_rd_addr[4*p_parity+:4] = blocks[9:6];
        if (p_left) begin
            work_rd_slot[2*p_parity+:2] = left_slot;
        end
    end

    // ------------------------------------------------------------------------
    // Lines: rows of the blocks for vertical edges, columns for horizontal
    // ------------------------------------------------------------------------
    wire [127:0] p_block = rd_p_parity ? work_rd_data[255:128] : work_rd_data[127:0];
    wire [127:0] q_block = rd_p_parity ? work_rd_data[127:0] : work_rd_data[255:128];

    always @(posedge clk) begin
        for (l = 0; l < 4; l = l + 1) begin
            for (t = 0; t < 4; t = t + 1) begin
                if (rd_horizontal) begin
                    filt_lines[64*l+8*t+:8]    <= p_block[8*(4*t+l)+:8];
                    filt_lines[64*l+8*t+32+:8] <= q_block[8*(4*t+l)+:8];
                end else begin
                    filt_lines[64*l+8*t+:8]    <= p_block[8*(4*l+t)+:8];
                    filt_lines[64*l+8*t+32+:8] <= q_block[8*(4*l+t)+:8];
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Write-back of both blocks, only where the edge is filtered
    // ------------------------------------------------------------------------
    reg [127:0] p_result;
    reg [127:0] q_result;

    always @(*) begin
        for (l = 0; l < 4; l = l + 1) begin
            for (t = 0; t < 4; t = t + 1) begin
                if (wb_horizontal) begin
                    p_result[8*(4*t+l)+:8] = filtered[64*l+8*t+:8];
                    q_result[8*(4*t+l)+:8] = filtered[64*l+8*t+32+:8];
                end else begin
                    p_result[8*(4*l+t)+:8] = filtered[64*l+8*t+:8];
                    q_result[8*(4*l+t)+:8] = filtered[64*l+8*t+32+:8];
                end
            end
        end
        work_we = {2{wb_valid_reg && wb_edge_on_reg}};
        work_wr_slot = {cur_slot, cur_slot};
        for (k = 0; k < 2; k = k + 1) begin
            if (wb_p_parity == k[0]) begin
                work_wr_addr[4*k+:4]     = wb_blocks_reg[9:6];
                work_wr_data[128*k+:128] = p_result;
                if (wb_p_left) begin
                    work_wr_slot[2*k+:2] = left_slot;
                end
            end else begin
                work_wr_addr[4*k+:4]     = wb_blocks_reg[3:0];
                work_wr_data[128*k+:128] = q_result;
            end
        end
    end

    // verilator lint_off UNUSEDSIGNAL
    wire unused = &{1'b0, blocks[4], wb_blocks_reg[5:4]};
    // verilator lint_on UNUSEDSIGNAL
endmodule
