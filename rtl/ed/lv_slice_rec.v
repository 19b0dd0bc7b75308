// ============================================================================
// lv_slice_rec.v : slice and error record words
// ============================================================================
`include "lv_defs.vh"

module lv_slice_rec (
    input wire clk,
    input wire rst_n,

    // Weight words, written while the table is parsed
    input wire        wt_wr,
    input wire [ 5:0] wt_wr_addr,
    input wire [50:0] wt_wr_data,

    // Record requests
    input  wire                   rec_slice,
    input  wire                   rec_error,
    input  wire [`LV_FLAGS_W-1:0] err_code,
    output wire                   rec_done,

    // Slice fields, stable while a record is written
    input wire [`LV_MBADDR_W-1:0] first_mb,
    input wire [             1:0] slice_type,
    input wire [             1:0] dbk_idc,
    input wire [             3:0] alpha,
    input wire [             3:0] beta,
    input wire                    direct_spatial,
    input wire [`LV_REFIDX_W-1:0] nref0,
    input wire [`LV_REFIDX_W-1:0] nref1,
    input wire [             1:0] wmode,
    input wire [             2:0] luma_denom,
    input wire [             2:0] chroma_denom,
    input wire [           127:0] list0,
    input wire [           127:0] list1,

    // Record words
    output wire                      m_rw_valid,
    input  wire                      m_rw_ready,
    output wire [`LV_REC_WORD_W-1:0] m_rw_data,
    output wire                      m_rw_last
);

    // ------------------------------------------------------------------------
    // States
    // ------------------------------------------------------------------------
    localparam [2:0] R_IDLE = 3'd0;
    localparam [2:0] R_HEAD = 3'd1;
    localparam [2:0] R_LIST = 3'd2;
    localparam [2:0] R_WEIGHT = 3'd3;
    localparam [2:0] R_ERROR = 3'd4;

    reg [2:0] state_reg;
    reg [1:0] word_reg;
    reg [`LV_FLAGS_W-1:0] code_reg;
    reg wt_read_reg;
    reg wt_data_reg;
    reg [5:0] wt_addr_reg;
    reg done_reg;

    wire is_i = (slice_type == `LV_SLICE_I);
    wire is_b = (slice_type == `LV_SLICE_B);
    wire explicit = (wmode == `LV_WMODE_EXPLICIT);
    wire take = m_rw_valid && m_rw_ready;

    // ------------------------------------------------------------------------
    // Weight table
    // ------------------------------------------------------------------------
    wire [50:0] wt_read_data;
    wire [ 5:0] wt_count = explicit ?
        ({1'b0, nref0} + 6'd1 + (is_b ? {1'b0, nref1} + 6'd1 : 6'd0)) : 6'd0;
    wire wt_last = (wt_addr_reg == (is_b ? {1'b1, nref1} : {1'b0, nref0}));

    lv_ram_tp #(
        .WIDTH(51),
        .DEPTH(64)
    ) u_weights (
        .clk    (clk),
        .wr_en  (wt_wr),
        .wr_addr(wt_wr_addr),
        .wr_data(wt_wr_data),
        .rd_en  (wt_read_reg),
        .rd_addr(wt_addr_reg),
        .rd_data(wt_read_data)
    );

    // ------------------------------------------------------------------------
    // Words
    // ------------------------------------------------------------------------
    wire [63:0] slice_word;
    assign slice_word[`LV_REC_TYPE]           = `LV_REC_SLICE;
    assign slice_word[`LV_REC_LEN]            = `LV_SLC_LIST_WORDS + {3'd0, wt_count};
    assign slice_word[`LV_SLC_FIRST_MB]       = first_mb;
    assign slice_word[`LV_SLC_TYPE]           = slice_type;
    assign slice_word[`LV_SLC_DBK_IDC]        = dbk_idc;
    assign slice_word[`LV_SLC_ALPHA]          = alpha;
    assign slice_word[`LV_SLC_BETA]           = beta;
    assign slice_word[`LV_SLC_DIRECT_SPATIAL] = direct_spatial;
    assign slice_word[`LV_SLC_NREF0]          = is_i ? 5'd0 : nref0;
    assign slice_word[`LV_SLC_NREF1]          = is_b ? nref1 : 5'd0;
    assign slice_word[`LV_SLC_WMODE]          = wmode;
    assign slice_word[`LV_SLC_LUMA_DENOM]     = explicit ? luma_denom : 3'd0;
    assign slice_word[`LV_SLC_CHROMA_DENOM]   = explicit ? chroma_denom : 3'd0;
    assign slice_word[2:0]                    = 3'd0;

    wire [63:0] error_word;
    assign error_word[`LV_REC_TYPE]    = `LV_REC_ERR;
    assign error_word[`LV_REC_LEN]     = 9'd1;
    assign error_word[`LV_ERR_MB_ADDR] = first_mb;
    assign error_word[33:16]           = 18'd0;
    assign error_word[`LV_ERR_CODE]    = code_reg;

    wire [127:0] list0_out = is_i ? 128'd0 : list0;
    wire [127:0] list1_out = is_b ? list1 : 128'd0;
    reg  [ 63:0] list_word;
    always @(*) begin
        case (word_reg)
            2'd0: list_word = list0_out[63:0];
            2'd1: list_word = list0_out[127:64];
            2'd2: list_word = list1_out[63:0];
            default: list_word = list1_out[127:64];
        endcase
    end

    assign m_rw_valid = (state_reg == R_HEAD) || (state_reg == R_LIST) ||
        (state_reg == R_ERROR) || (state_reg == R_WEIGHT && wt_data_reg);
    assign m_rw_data = (state_reg == R_HEAD) ? slice_word : (state_reg == R_LIST) ? list_word :
        (state_reg == R_ERROR) ? error_word : {13'd0, wt_read_data};
    assign m_rw_last = (state_reg == R_ERROR) || (state_reg == R_WEIGHT && wt_last) ||
        (state_reg == R_LIST && word_reg == 2'd3 && !explicit);

    // ------------------------------------------------------------------------
    // Sequencing
    // ------------------------------------------------------------------------
    // A weight word is read, then held until taken, so a word costs three cycles
    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg   <= R_IDLE;
            word_reg    <= 2'd0;
            code_reg    <= {`LV_FLAGS_W{1'b0}};
            wt_read_reg <= 1'b0;
            wt_data_reg <= 1'b0;
            wt_addr_reg <= 6'd0;
            done_reg    <= 1'b0;
        end else begin
            done_reg    <= 1'b0;
            wt_read_reg <= 1'b0;
            case (state_reg)
                R_IDLE: begin
                    word_reg    <= 2'd0;
                    wt_addr_reg <= 6'd0;
                    wt_data_reg <= 1'b0;
                    if (rec_error) begin
                        state_reg <= R_ERROR;
                        code_reg  <= err_code;
                    end else if (rec_slice) begin
                        state_reg <= R_HEAD;
                    end
                end

                R_HEAD: begin
                    if (take) begin
                        state_reg <= R_LIST;
                    end
                end

                R_LIST: begin
                    if (take) begin
                        word_reg <= word_reg + 1'b1;
                        if (word_reg == 2'd3) begin
                            state_reg <= explicit ? R_WEIGHT : R_IDLE;
                            done_reg  <= !explicit;
                        end
                    end
                end

                R_WEIGHT: begin
                    if (!wt_data_reg && !wt_read_reg) begin
                        wt_read_reg <= 1'b1;
                    end
                    if (wt_read_reg) begin
                        wt_data_reg <= 1'b1;
                    end
                    if (take) begin
                        wt_data_reg <= 1'b0;
                        wt_addr_reg <= (wt_addr_reg == {1'b0, nref0}) ? 6'd32 : wt_addr_reg + 1'b1;
                        if (wt_last) begin
                            state_reg <= R_IDLE;
                            done_reg  <= 1'b1;
                        end
                    end
                end

                R_ERROR: begin
                    if (take) begin
                        state_reg <= R_IDLE;
                        done_reg  <= 1'b1;
                    end
                end

                default: state_reg <= R_IDLE;
            endcase
        end
    end

    assign rec_done = done_reg;

endmodule
