// ============================================================================
// lv_cavlc_nbr.v : neighbor coefficient counts and nC selection
// ============================================================================
module lv_cavlc_nbr #(
    parameter MAX_WIDTH_MBS = 480,
    parameter COL_W         = (MAX_WIDTH_MBS <= 2) ? 1 : $clog2(MAX_WIDTH_MBS)
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire [COL_W-1:0] mb_x,
    input  wire             left_avail,
    input  wire             above_avail,
    input  wire             above_read,
    input  wire [      4:0] slot,
    output reg  [      2:0] nc_table,
    input  wire             count_wr_en,
    input  wire [      4:0] count_wr_slot,
    input  wire [      4:0] count_wr_value,
    input  wire             mb_end,
    input  wire             mb_end_pcm
);

    localparam COUNT_W = 5;
    localparam ENTRY_W = 8 * COUNT_W;
    localparam [4:0] PCM_COUNT = 5'd16;

    // ------------------------------------------------------------------------
    // Block counts of the current and left MBs
    // ------------------------------------------------------------------------
    // Luma counts in raster order (4y + x), chroma 2y + x per component
    reg  [COUNT_W-1:0] luma_reg                                              [0:15];
    reg  [COUNT_W-1:0] chroma_reg                                            [ 0:7];
    reg  [COUNT_W-1:0] left_luma_reg                                         [ 0:3];
    reg  [COUNT_W-1:0] left_chroma_reg                                       [ 0:3];

    wire [ENTRY_W-1:0] above_rd_data;
    reg  [ENTRY_W-1:0] above_entry_reg;
    reg                above_read_reg;
    wire [ENTRY_W-1:0] bottom_entry;

    // ------------------------------------------------------------------------
    // Block position of a slot
    // ------------------------------------------------------------------------
    // Slots: 0 luma DC, 1 to 16 luma blocks, 17 and 18 chroma DC, 19 to 26
    // chroma AC (Cb then Cr)
    wire               is_chroma_dc = (slot == 5'd17) || (slot == 5'd18);
    wire               is_chroma_ac = (slot >= 5'd19);
    wire [        3:0] luma_blk = (slot == 5'd0) ? 4'd0 : (slot[3:0] - 4'd1);
    wire [        2:0] chroma_off = slot[2:0] - 3'd3;
    wire               chroma_c = chroma_off[2];
    wire [        1:0] luma_x = {luma_blk[2], luma_blk[0]};
    wire [        1:0] luma_y = {luma_blk[3], luma_blk[1]};
    wire               chroma_x = chroma_off[0];
    wire               chroma_y = chroma_off[1];

    // ------------------------------------------------------------------------
    // Neighbor counts
    // ------------------------------------------------------------------------
    reg                has_a;
    reg                has_b;
    reg  [        4:0] count_a;
    reg  [        4:0] count_b;

    always @(*) begin
        if (is_chroma_ac) begin
            if (chroma_x) begin
                has_a   = 1'b1;
                count_a = chroma_reg[{chroma_c, chroma_y, 1'b0}];
            end else begin
                has_a   = left_avail;
                count_a = left_chroma_reg[{chroma_c, chroma_y}];
            end
            if (chroma_y) begin
                has_b   = 1'b1;
                count_b = chroma_reg[{chroma_c, 1'b0, chroma_x}];
            end else begin
                has_b   = above_avail;
                count_b = above_entry_reg[COUNT_W*(4+2*chroma_c+chroma_x)+:COUNT_W];
            end
        end else begin
            if (luma_x != 2'd0) begin
                has_a   = 1'b1;
                count_a = luma_reg[{luma_y, luma_x-2'd1}];
            end else begin
                has_a   = left_avail;
                count_a = left_luma_reg[luma_y];
            end
            if (luma_y != 2'd0) begin
                has_b   = 1'b1;
                count_b = luma_reg[{luma_y-2'd1, luma_x}];
            end else begin
                has_b   = above_avail;
                count_b = above_entry_reg[COUNT_W*luma_x+:COUNT_W];
            end
        end
    end

    // nC and its coeff_token table
    // verilator lint_off UNUSEDSIGNAL
    // Bit 0 of the rounded sum is dropped by the halving
    wire [5:0] count_sum = {1'b0, count_a} + {1'b0, count_b} + 6'd1;
    // verilator lint_on UNUSEDSIGNAL
    reg  [4:0] nc;

    always @(*) begin
        if (has_a && has_b) begin
            nc = count_sum[5:1];
        end else if (has_a) begin
            nc = count_a;
        end else if (has_b) begin
            nc = count_b;
        end else begin
            nc = 5'd0;
        end
        if (is_chroma_dc) begin
            nc_table = 3'd4;
        end else if (nc < 5'd2) begin
            nc_table = 3'd0;
        end else if (nc < 5'd4) begin
            nc_table = 3'd1;
        end else if (nc < 5'd8) begin
            nc_table = 3'd2;
        end else begin
            nc_table = 3'd3;
        end
    end

    // ------------------------------------------------------------------------
    // Count updates
    // ------------------------------------------------------------------------
    wire    [3:0] wr_luma_blk = count_wr_slot[3:0] - 4'd1;
    wire    [2:0] wr_chroma_off = count_wr_slot[2:0] - 3'd3;
    wire          wr_is_luma = (count_wr_slot >= 5'd1) && (count_wr_slot <= 5'd16);
    wire          wr_is_chroma = (count_wr_slot >= 5'd19);
    wire    [3:0] wr_luma_index = {wr_luma_blk[3], wr_luma_blk[1], wr_luma_blk[2], wr_luma_blk[0]};
    integer       i;

    always @(posedge clk) begin
        if (!rst_n || clear || mb_end) begin
            for (i = 0; i < 16; i = i + 1) begin
                luma_reg[i] <= {COUNT_W{1'b0}};
            end
            for (i = 0; i < 8; i = i + 1) begin
                chroma_reg[i] <= {COUNT_W{1'b0}};
            end
        end else if (count_wr_en) begin
            if (wr_is_luma) begin
                luma_reg[wr_luma_index] <= count_wr_value;
            end
            if (wr_is_chroma) begin
                chroma_reg[wr_chroma_off] <= count_wr_value;
            end
        end
    end

    // Right column of the finished MB becomes the left neighbor
    always @(posedge clk) begin
        if (!rst_n) begin
            for (i = 0; i < 4; i = i + 1) begin
                left_luma_reg[i]   <= {COUNT_W{1'b0}};
                left_chroma_reg[i] <= {COUNT_W{1'b0}};
            end
        end else if (mb_end) begin
            for (i = 0; i < 4; i = i + 1) begin
                left_luma_reg[i]   <= mb_end_pcm ? PCM_COUNT : luma_reg[4*i+3];
                left_chroma_reg[i] <= mb_end_pcm ? PCM_COUNT : chroma_reg[2*i+1];
            end
        end
    end

    // ------------------------------------------------------------------------
    // Above row line buffer
    // ------------------------------------------------------------------------
    // Entry: luma counts of row 3 (x = 0 to 3), then Cb and Cr counts of row 1
    genvar g;
    generate
        for (g = 0; g < 4; g = g + 1) begin : g_bottom_luma
            assign bottom_entry[COUNT_W*g+:COUNT_W] = mb_end_pcm ? PCM_COUNT : luma_reg[12+g];
            assign bottom_entry[COUNT_W*(4+g)+:COUNT_W] =
                mb_end_pcm ? PCM_COUNT : chroma_reg[{g[1], 1'b1, g[0]}];
        end
    endgenerate

    lv_ram_tp #(
        .WIDTH(ENTRY_W),
        .DEPTH(MAX_WIDTH_MBS)
    ) u_above_ram (
        .clk    (clk),
        .wr_en  (mb_end),
        .wr_addr(mb_x),
        .wr_data(bottom_entry),
        .rd_en  (above_read),
        .rd_addr(mb_x),
        .rd_data(above_rd_data)
    );

    // The above entry is registered, so no RAM output reaches the nC decode.
    // The residual decode starts several cycles after the read.
    always @(posedge clk) begin
        if (!rst_n) begin
            above_read_reg  <= 1'b0;
            above_entry_reg <= {ENTRY_W{1'b0}};
        end else begin
            above_read_reg <= above_read;
            if (above_read_reg) begin
                above_entry_reg <= above_rd_data;
            end
        end
    end

endmodule
