// ============================================================================
// lv_iqit_lists.v : scaling lists and the weights of an item
// ============================================================================
`include "lv_defs.vh"

module lv_iqit_lists (
    input wire clk,
    input wire rst_n,

    // Scaling list words of the record reader
    input wire                      sl_wr_valid,
    input wire [               4:0] sl_wr_index,
    input wire [`LV_REC_WORD_W-1:0] sl_wr_data,
    input wire                      sl_flat,

    // A picture's first MB takes the lists written for it
    input wire next_picture,

    // Weights of the item issued
    input  wire        intra,
    input  wire [ 4:0] word,
    input  wire        dc_weight,
    input  wire        chroma_dc,
    output wire [63:0] weights
);
    // ------------------------------------------------------------------------
    // Two banks, so a picture's lists can land while the last one is read
    // ------------------------------------------------------------------------
    reg  [`LV_REC_WORD_W-1:0] list0_reg                                                    [0:27];
    reg  [`LV_REC_WORD_W-1:0] list1_reg                                                    [0:27];
    reg  [               1:0] list_flat_reg;
    reg                       rd_bank_reg;
    reg                       rd_flat_reg;
    reg                       written_reg;
    wire                      wr_bank = !rd_bank_reg;

    always @(posedge clk) begin
        if (sl_wr_valid) begin
            if (wr_bank) begin
                list1_reg[sl_wr_index] <= sl_wr_data;
            end else begin
                list0_reg[sl_wr_index] <= sl_wr_data;
            end
            list_flat_reg[wr_bank] <= sl_flat;
        end
    end

    // A picture takes the lists written since the first MB of the picture
    // before it. A picture without a stored picture record has none and
    // reads flat lists, so it neither takes nor leaves another's.
    always @(posedge clk) begin
        if (!rst_n) begin
            rd_bank_reg <= 1'b0;
            rd_flat_reg <= 1'b1;
            written_reg <= 1'b0;
        end else begin
            if (next_picture) begin
                if (written_reg) begin
                    rd_bank_reg <= wr_bank;
                end
                rd_flat_reg <= !written_reg || list_flat_reg[wr_bank];
            end
            if (sl_wr_valid) begin
                written_reg <= 1'b1;
            end else if (next_picture) begin
                written_reg <= 1'b0;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Weight select
    // ------------------------------------------------------------------------
    wire [`LV_REC_WORD_W-1:0] weight_word = (word >= 5'd28) ? {`LV_REC_WORD_W{1'b0}} :
        rd_bank_reg ? list1_reg[word] : list0_reg[word];

    // Both chroma DC blocks share a beat, Cb in lanes 0 to 3 and Cr in 4 to 7,
    // each with the first weight of its own list.
    wire [7:0] cb_dc_weight = intra ? (rd_bank_reg ? list1_reg[2][7:0] : list0_reg[2][7:0]) :
        (rd_bank_reg ? list1_reg[8][7:0] : list0_reg[8][7:0]);
    wire [7:0] cr_dc_weight = intra ? (rd_bank_reg ? list1_reg[4][7:0] : list0_reg[4][7:0]) :
        (rd_bank_reg ? list1_reg[10][7:0] : list0_reg[10][7:0]);

    assign weights = rd_flat_reg ? {8{8'd16}} :
        chroma_dc ? {{4{cr_dc_weight}}, {4{cb_dc_weight}}} :
        dc_weight ? {8{weight_word[7:0]}} : weight_word;

endmodule
