// ============================================================================
// lv_ram_tp.v : one-read one-write RAM wrapper, one-cycle read
// ============================================================================
module lv_ram_tp #(
    parameter WIDTH = 64,
    parameter DEPTH = 256,
    parameter ADDR_W = (DEPTH <= 2) ? 1 : $clog2(DEPTH),
    // verilator lint_off UNUSEDPARAM
    parameter MIN_MACRO_BITS = 4096
    // verilator lint_on UNUSEDPARAM
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

    // A read of the address written in the same cycle returns the old word,
    // as the register-file macros do.

    // Arrays over MIN_MACRO_BITS become tiles of register-file macros when
    // LV_RAM_MACROS is defined, which synthesis does. Smaller ones stay flops.
`ifdef LV_RAM_MACROS
    localparam USE_MACROS = (WIDTH * DEPTH > MIN_MACRO_BITS);
`else
    localparam USE_MACROS = 0;
`endif

    generate
        if (USE_MACROS) begin : g_macro

            // ----------------------------------------------------------------
            // Macro geometry
            // ----------------------------------------------------------------
            localparam MACRO_DEPTH = (DEPTH <= 32) ? 32 : ((DEPTH <= 64) ? 64 : 128);
            localparam MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
            localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
            localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
            localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
            localparam ROW_W = (ROWS <= 2) ? 1 : $clog2(ROWS);
            localparam PAD_WIDTH = COLUMNS * MACRO_WIDTH;

            wire [MACRO_ADDR_W-1:0] wr_word;
            wire [MACRO_ADDR_W-1:0] rd_word;
            wire [       ROW_W-1:0] wr_row;
            wire [       ROW_W-1:0] rd_row;
            wire [   PAD_WIDTH-1:0] wr_data_pad;
            wire [   PAD_WIDTH-1:0] row_data    [0:ROWS-1];
            reg  [       ROW_W-1:0] rd_row_reg;

            // ----------------------------------------------------------------
            // Address split
            // ----------------------------------------------------------------
            if (ADDR_W > MACRO_ADDR_W) begin : g_rows
                assign wr_word = wr_addr[MACRO_ADDR_W-1:0];
                assign rd_word = rd_addr[MACRO_ADDR_W-1:0];
                assign wr_row  = wr_addr[ADDR_W-1:MACRO_ADDR_W];
                assign rd_row  = rd_addr[ADDR_W-1:MACRO_ADDR_W];
            end else begin : g_one_row
                assign wr_word = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
                assign rd_word = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
                assign wr_row  = {ROW_W{1'b0}};
                assign rd_row  = {ROW_W{1'b0}};
            end

            if (PAD_WIDTH > WIDTH) begin : g_pad
                assign wr_data_pad = {{(PAD_WIDTH - WIDTH) {1'b0}}, wr_data};
            end else begin : g_no_pad
                assign wr_data_pad = wr_data;
            end

            // ----------------------------------------------------------------
            // Macro tiles
            // ----------------------------------------------------------------
            genvar row;
            genvar column;
            for (row = 0; row < ROWS; row = row + 1) begin : g_row
                wire row_wr_en = wr_en && (wr_row == row);
                wire row_rd_en = rd_en && (rd_row == row);

                for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
                    wire [MACRO_WIDTH-1:0] column_wr_data;
                    wire [MACRO_WIDTH-1:0] column_rd_data;

                    assign column_wr_data = wr_data_pad[column*MACRO_WIDTH+:MACRO_WIDTH];
                    assign row_data[row][column*MACRO_WIDTH+:MACRO_WIDTH] = column_rd_data;

                    if (MACRO_DEPTH == 32) begin : g_32x46
                        fakeregfile_32x46 u_macro (
                            .rclk     (clk),
                            .wclk     (clk),
                            .ren_in   (row_rd_en),
                            .raddr_in (rd_word),
                            .rdata_out(column_rd_data),
                            .wen_in   (row_wr_en),
                            .waddr_in (wr_word),
                            .wdata_in (column_wr_data),
                            .wmask_in ({MACRO_WIDTH{1'b1}})
                        );
                    end else if (MACRO_DEPTH == 64) begin : g_64x64
                        fakeregfile_64x64 u_macro (
                            .rclk     (clk),
                            .wclk     (clk),
                            .ren_in   (row_rd_en),
                            .raddr_in (rd_word),
                            .rdata_out(column_rd_data),
                            .wen_in   (row_wr_en),
                            .waddr_in (wr_word),
                            .wdata_in (column_wr_data),
                            .wmask_in ({MACRO_WIDTH{1'b1}})
                        );
                    end else begin : g_128x64
                        fakeregfile_128x64 u_macro (
                            .rclk     (clk),
                            .wclk     (clk),
                            .ren_in   (row_rd_en),
                            .raddr_in (rd_word),
                            .rdata_out(column_rd_data),
                            .wen_in   (row_wr_en),
                            .waddr_in (wr_word),
                            .wdata_in (column_wr_data),
                            .wmask_in ({MACRO_WIDTH{1'b1}})
                        );
                    end
                end
            end

            // ----------------------------------------------------------------
            // Read row select
            // ----------------------------------------------------------------
            // The row register follows the read enable, so a macro that was
            // not read keeps its word and the output holds like the array's.
            always @(posedge clk) begin
                if (rd_en) begin
                    rd_row_reg <= rd_row;
                end
            end

            if (ROWS > 1) begin : g_row_mux
                assign rd_data = row_data[rd_row_reg][WIDTH-1:0];
            end else begin : g_row_single
                assign rd_data = row_data[0][WIDTH-1:0];
            end

        end else begin : g_array

            localparam [ADDR_W:0] DEPTH_END = DEPTH[ADDR_W:0];

            reg [WIDTH-1:0] mem         [0:DEPTH-1];
            reg [WIDTH-1:0] rd_data_reg;

            always @(posedge clk) begin
                if (wr_en) begin
                    mem[wr_addr] <= wr_data;
                end
            end

            always @(posedge clk) begin
                if (rd_en) begin
                    rd_data_reg <= ({1'b0, rd_addr} < DEPTH_END) ? mem[rd_addr] : {WIDTH{1'b0}};
                end
            end

            assign rd_data = rd_data_reg;

        end
    endgenerate

endmodule
