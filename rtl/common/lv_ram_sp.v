// ============================================================================
// lv_ram_sp.v : one-port RAM wrapper, one-cycle read
// ============================================================================
module lv_ram_sp #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 256,
    parameter ADDR_W = (DEPTH <= 2) ? 1 : $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

    // A write leaves the read data as it was.

    // Arrays over 4,096 bits become tiles of one-port macros when
    // LV_RAM_MACROS is defined, which synthesis does. Smaller ones stay flops.
`ifdef LV_RAM_MACROS
    localparam USE_MACROS = (WIDTH * DEPTH > 4096);
`else
    localparam USE_MACROS = 0;
`endif

    generate
        if (USE_MACROS) begin : g_macro

            // ----------------------------------------------------------------
            // Macro geometry
            // ----------------------------------------------------------------
            localparam MACRO_DEPTH = (DEPTH <= 128) ? 128 : 256;
            localparam MACRO_WIDTH = (MACRO_DEPTH == 128) ? 64 : 32;
            localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
            localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
            localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
            localparam ROW_W = (ROWS <= 2) ? 1 : $clog2(ROWS);
            localparam PAD_WIDTH = COLUMNS * MACRO_WIDTH;

            wire [MACRO_ADDR_W-1:0] word;
            wire [       ROW_W-1:0] row_select;
            wire [   PAD_WIDTH-1:0] wdata_pad;
            wire [   PAD_WIDTH-1:0] row_data   [0:ROWS-1];
            reg  [       ROW_W-1:0] rd_row_reg;

            // ----------------------------------------------------------------
            // Address split
            // ----------------------------------------------------------------
            if (ADDR_W > MACRO_ADDR_W) begin : g_rows
                assign word       = addr[MACRO_ADDR_W-1:0];
                assign row_select = addr[ADDR_W-1:MACRO_ADDR_W];
            end else begin : g_one_row
                assign word       = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
                assign row_select = {ROW_W{1'b0}};
            end

            if (PAD_WIDTH > WIDTH) begin : g_pad
                assign wdata_pad = {{(PAD_WIDTH - WIDTH) {1'b0}}, wdata};
            end else begin : g_no_pad
                assign wdata_pad = wdata;
            end

            // ----------------------------------------------------------------
            // Macro tiles
            // ----------------------------------------------------------------
            genvar row;
            genvar column;
            for (row = 0; row < ROWS; row = row + 1) begin : g_row
                wire row_en = en && (row_select == row);

                for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
                    wire [MACRO_WIDTH-1:0] column_wdata;
                    wire [MACRO_WIDTH-1:0] column_rdata;

                    assign column_wdata = wdata_pad[column*MACRO_WIDTH+:MACRO_WIDTH];
                    assign row_data[row][column*MACRO_WIDTH+:MACRO_WIDTH] = column_rdata;

                    if (MACRO_DEPTH == 128) begin : g_128x64
                        fakeram7_128x64 u_macro (
                            .clk    (clk),
                            .ce_in  (row_en),
                            .we_in  (we),
                            .addr_in(word),
                            .wd_in  (column_wdata),
                            .rd_out (column_rdata)
                        );
                    end else begin : g_256x32
                        fakeram7_256x32 u_macro (
                            .clk    (clk),
                            .ce_in  (row_en),
                            .we_in  (we),
                            .addr_in(word),
                            .wd_in  (column_wdata),
                            .rd_out (column_rdata)
                        );
                    end
                end
            end

            // ----------------------------------------------------------------
            // Read row select
            // ----------------------------------------------------------------
            always @(posedge clk) begin
                if (en && !we) begin
                    rd_row_reg <= row_select;
                end
            end

            if (ROWS > 1) begin : g_row_mux
                assign rdata = row_data[rd_row_reg][WIDTH-1:0];
            end else begin : g_row_single
                assign rdata = row_data[0][WIDTH-1:0];
            end

        end else begin : g_array

            reg [WIDTH-1:0] mem       [0:DEPTH-1];
            reg [WIDTH-1:0] rdata_reg;

            always @(posedge clk) begin
                if (en) begin
                    if (we) begin
                        mem[addr] <= wdata;
                    end else begin
                        rdata_reg <= mem[addr];
                    end
                end
            end

            assign rdata = rdata_reg;

        end
    endgenerate

endmodule
