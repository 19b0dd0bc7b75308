// ============================================================================
// lv_wb_burst.v : write-back addresses, bursts and responses
// ============================================================================
`include "lv_defs.vh"

module lv_wb_burst #(
    parameter HAS_RC = 1
) (
    input  wire                      clk,
    input  wire                      rst_n,
    // Picture buffer
    input  wire [    `LV_ADDR_W-1:0] base,
    // One bit wider than an address, so a buffer at the top of the address
    // space cannot wrap past the check
    input  wire [      `LV_ADDR_W:0] buffer_end,
    input  wire [              15:0] tile_pitch,
    input  wire [              11:0] header_pitch,
    input  wire [              31:0] raw_chroma_offset,
    input  wire [              31:0] comp_luma_offset,
    input  wire [              31:0] comp_chroma_offset,
    input  wire [              31:0] header_luma_offset,
    input  wire [              31:0] header_chroma_offset,
    input  wire [              31:0] motion_offset,
    // Beats
    input  wire                      s_beat_valid,
    output wire                      s_beat_ready,
    input  wire [               1:0] s_beat_kind,
    input  wire [               1:0] s_beat_section,
    input  wire                      s_beat_chroma,
    input  wire [    `LV_TROW_W-1:0] s_beat_row,
    input  wire [     `LV_MBX_W-1:0] s_beat_x,
    input  wire [               1:0] s_beat_index,
    input  wire                      s_beat_unit_last,
    input  wire                      s_beat_upper,
    input  wire [    `LV_MEM_DW-1:0] s_beat_data,
    input  wire [  `LV_MBADDR_W-1:0] s_beat_mb_addr,
    // Write port
    output wire                      m_wb_awvalid,
    input  wire                      m_wb_awready,
    output wire [    `LV_ADDR_W-1:0] m_wb_awaddr,
    output wire [ `LV_MEM_LEN_W-1:0] m_wb_awlen,
    output wire [ `LV_MEM_LID_W-1:0] m_wb_awid,
    output wire                      m_wb_wvalid,
    input  wire                      m_wb_wready,
    output wire [    `LV_MEM_DW-1:0] m_wb_wdata,
    output wire [    `LV_MEM_SW-1:0] m_wb_wstrb,
    output wire                      m_wb_wlast,
    input  wire                      m_wb_bvalid,
    output wire                      m_wb_bready,
    input  wire [    `LV_RESP_W-1:0] m_wb_bresp,
    // Units acknowledged or dropped, in write order
    output wire                      count_valid,
    output wire [               1:0] count_kind,
    output wire [    `LV_TROW_W-1:0] count_row,
    output wire [               2:0] count_units,
    // Events and state
    output wire                      bounds_error,
    output wire                      axi_error,
    output wire                      idle
);
    localparam KIND_MOTION = 2'd2;
    localparam SEC_COMP = 2'd1;
    localparam SEC_HDR = 2'd2;

    // Only a header beat of the abort fill leaves the lower half of its
    // strobes clear. Such a beat always opens its burst, so the flag goes
    // with the burst length rather than with every data beat, and the edge
    // build carries none.
    localparam UPPER_W = (HAS_RC != 0) ? 1 : 0;
    localparam WLEN_W = 3 + UPPER_W;

    wire advance;

    // ------------------------------------------------------------------------
    // Stage I: the beat, registered
    // ------------------------------------------------------------------------
    reg                    i_valid_reg;
    reg [             1:0] i_kind_reg;
    reg [             1:0] i_section_reg;
    reg                    i_chroma_reg;
    reg [  `LV_TROW_W-1:0] i_row_reg;
    reg [   `LV_MBX_W-1:0] i_x_reg;
    reg [             1:0] i_index_reg;
    reg                    i_unit_last_reg;
    reg                    i_upper_reg;
    reg [  `LV_MEM_DW-1:0] i_data_reg;
    reg [`LV_MBADDR_W-1:0] i_mb_addr_reg;

    always @(posedge clk) begin
        if (advance) begin
            i_kind_reg      <= s_beat_kind;
            i_section_reg   <= s_beat_section;
            i_chroma_reg    <= s_beat_chroma;
            i_row_reg       <= s_beat_row;
            i_x_reg         <= s_beat_x;
            i_index_reg     <= s_beat_index;
            i_unit_last_reg <= s_beat_unit_last;
            i_upper_reg     <= s_beat_upper;
            i_data_reg      <= s_beat_data;
            i_mb_addr_reg   <= s_beat_mb_addr;
        end
    end

    // ------------------------------------------------------------------------
    // Stage A: row and column offsets
    // ------------------------------------------------------------------------
    // Without a compressed copy every tile beat is raw, so the header and
    // compressed offsets and the header row multiply are left out.
    wire i_header = (HAS_RC != 0) && (i_section_reg == SEC_HDR);
    wire i_comp = (HAS_RC != 0) && (i_section_reg == SEC_COMP);

    reg                  a_valid_reg;
    reg [           1:0] a_kind_reg;
    reg [`LV_TROW_W-1:0] a_row_reg;
    reg                  a_unit_last_reg;
    reg                  a_upper_reg;
    reg [`LV_MEM_DW-1:0] a_data_reg;
    reg [          31:0] a_offset_reg;
    reg [          31:0] a_row_offset_reg;
    reg [          31:0] a_section_reg;

    always @(posedge clk) begin
        if (advance) begin
            a_kind_reg      <= i_kind_reg;
            a_row_reg       <= i_row_reg;
            a_unit_last_reg <= i_unit_last_reg;
            a_upper_reg     <= i_upper_reg;
            a_data_reg      <= i_data_reg;
            if (i_kind_reg == KIND_MOTION) begin
                a_offset_reg <= motion_offset + {8'd0, i_mb_addr_reg, 7'd0} +
                    {25'd0, i_index_reg, 5'd0};
                a_row_offset_reg <= 32'd0;
            end else if (i_header) begin
                a_offset_reg     <= (i_chroma_reg ? header_chroma_offset : header_luma_offset) +
                    {18'd0, i_x_reg, 5'd0};
                a_row_offset_reg <= i_row_reg * {20'd0, header_pitch};
            end else begin
                case ({
                    i_comp, i_chroma_reg
                })
                    2'b00:   a_section_reg <= 32'd0;
                    2'b01:   a_section_reg <= raw_chroma_offset;
                    2'b10:   a_section_reg <= comp_luma_offset;
                    default: a_section_reg <= comp_chroma_offset;
                endcase
                a_offset_reg     <= {17'd0, i_x_reg, 6'd0} + {26'd0, i_index_reg[0], 5'd0};
                a_row_offset_reg <= i_row_reg * {16'd0, tile_pitch};
            end
            if (i_kind_reg == KIND_MOTION || i_header) begin
                a_section_reg <= 32'd0;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Stage B: absolute address
    // ------------------------------------------------------------------------
    reg                  b_valid_reg;
    reg [           1:0] b_kind_reg;
    reg [`LV_TROW_W-1:0] b_row_reg;
    reg                  b_unit_last_reg;
    reg                  b_upper_reg;
    reg [`LV_MEM_DW-1:0] b_data_reg;
    reg [`LV_ADDR_W-1:0] b_addr_reg;
    // End of the beat, one bit wider, for the bounds check
    reg [  `LV_ADDR_W:0] b_end_reg;

    wire [`LV_ADDR_W-1:0] a_addr = base + {8'd0, a_offset_reg} + {8'd0, a_row_offset_reg} +
        {8'd0, a_section_reg};

    always @(posedge clk) begin
        if (advance) begin
            b_kind_reg <= a_kind_reg;
            b_row_reg <= a_row_reg;
            b_unit_last_reg <= a_unit_last_reg;
            b_upper_reg     <= a_upper_reg;
            b_data_reg <= a_data_reg;
            b_addr_reg      <= a_addr;
            b_end_reg       <= {1'b0, a_addr} + {{(`LV_ADDR_W - 5) {1'b0}}, 6'd32};
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            i_valid_reg <= 1'b0;
            a_valid_reg <= 1'b0;
            b_valid_reg <= 1'b0;
        end else if (advance) begin
            i_valid_reg <= s_beat_valid;
            a_valid_reg <= i_valid_reg;
            b_valid_reg <= a_valid_reg;
        end
    end

    // ------------------------------------------------------------------------
    // Stage C: bounds check and burst building
    // ------------------------------------------------------------------------
    reg open_reg;
    reg [`LV_ADDR_W-1:0] open_addr_reg;
    reg [`LV_ADDR_W-1:0] open_next_reg;
    reg [2:0] open_len_reg;
    reg [1:0] open_kind_reg;
    reg [`LV_TROW_W-1:0] open_row_reg;
    reg [2:0] open_units_reg;
    reg open_upper_reg;

    // The address after the open burst is kept in a register, so that no adder
    // lies on the path from the burst state through the join to the queues.
    wire [`LV_ADDR_W-1:0] beat_size = {{(`LV_ADDR_W - 6) {1'b0}}, 6'd32};
    wire                  in_bounds = (b_addr_reg >= base) && (b_end_reg <= buffer_end);
    wire                  joins = open_reg && (b_addr_reg == open_next_reg) &&
        (b_addr_reg[`LV_ADDR_W-1:8] == open_addr_reg[`LV_ADDR_W-1:8]) &&
        (b_kind_reg == open_kind_reg) && (b_row_reg == open_row_reg) && !b_upper_reg;
    wire beat_write = b_valid_reg && in_bounds;
    wire beat_drop = b_valid_reg && !in_bounds;
    wire close = open_reg && (!b_valid_reg || (beat_write && !joins));
    wire drop_entry = beat_drop && b_unit_last_reg;

    wire wdata_ready;
    wire aw_ready;
    wire wlen_ready;
    wire acct_ready;

    assign advance = wdata_ready && (!(close || drop_entry) || (aw_ready && wlen_ready &&
        acct_ready)) && !(close && drop_entry);
    assign s_beat_ready = advance;

    always @(posedge clk) begin
        if (!rst_n) begin
            open_reg <= 1'b0;
        end else if (advance) begin
            if (beat_write && !joins) begin
                open_reg <= 1'b1;
            end else if (close) begin
                open_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (advance) begin
            if (beat_write && joins) begin
                open_len_reg   <= open_len_reg + 3'd1;
                open_next_reg  <= open_next_reg + beat_size;
                open_units_reg <= open_units_reg + {2'b00, b_unit_last_reg};
            end else if (beat_write) begin
                open_addr_reg  <= b_addr_reg;
                open_next_reg  <= b_addr_reg + beat_size;
                open_len_reg   <= 3'd0;
                open_kind_reg  <= b_kind_reg;
                open_row_reg   <= b_row_reg;
                open_units_reg <= {2'b00, b_unit_last_reg};
                open_upper_reg <= b_upper_reg;
            end
        end
    end

    assign bounds_error = advance && beat_drop;

    // ------------------------------------------------------------------------
    // Channel queues
    // ------------------------------------------------------------------------
    localparam ACCT_W = 1 + 2 + `LV_TROW_W + 3;
    localparam ACCT_DEPTH = 64;

    wire [    WLEN_W-1:0] wlen_head;
    wire                  wlen_valid;
    wire                  wlen_pop;
    wire [`LV_MEM_DW-1:0] wdata_head;
    wire                  wdata_valid;
    wire [`LV_ADDR_W+2:0] aw_head;
    wire [    ACCT_W-1:0] acct_head;
    wire                  acct_valid;
    wire                  acct_pop;
    wire [           4:0] wdata_count;
    wire [           2:0] aw_count;
    wire [           4:0] wlen_count;
    wire [           6:0] acct_count;
    reg  [           2:0] wbeat_reg;

    wire [    WLEN_W-1:0] wlen_in;

    generate
        if (HAS_RC != 0) begin : g_upper
            assign wlen_in = {open_upper_reg, open_len_reg};
        end else begin : g_no_upper
            assign wlen_in = open_len_reg;

            // verilator lint_off UNUSEDSIGNAL
            wire unused_upper = &{1'b0, open_upper_reg};
            // verilator lint_on UNUSEDSIGNAL
        end
    endgenerate

    lv_fifo #(
        .WIDTH(`LV_MEM_DW),
        .DEPTH(16)
    ) u_wdata (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(advance && beat_write),
        .s_ready(wdata_ready),
        .s_data (b_data_reg),
        .m_valid(wdata_valid),
        .m_ready(m_wb_wvalid && m_wb_wready),
        .m_data (wdata_head),
        .count  (wdata_count)
    );

    lv_fifo #(
        .WIDTH(`LV_ADDR_W + 3),
        .DEPTH(4)
    ) u_aw (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(advance && close),
        .s_ready(aw_ready),
        .s_data ({open_len_reg, open_addr_reg}),
        .m_valid(m_wb_awvalid),
        .m_ready(m_wb_awready),
        .m_data (aw_head),
        .count  (aw_count)
    );

    // One length per queued data beat at most. Tiles go out as bursts of
    // two beats, so a queue of four lengths stopped the tile input while
    // the data queue was half empty.
    lv_fifo #(
        .WIDTH(WLEN_W),
        .DEPTH(16)
    ) u_wlen (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(advance && close),
        .s_ready(wlen_ready),
        .s_data (wlen_in),
        .m_valid(wlen_valid),
        .m_ready(wlen_pop),
        .m_data (wlen_head),
        .count  (wlen_count)
    );

    // Accounting entry: {dropped, kind, row, units}
    // Room for the bursts of about 200 cycles of memory latency
    lv_fifo #(
        .WIDTH(ACCT_W),
        .DEPTH(ACCT_DEPTH)
    ) u_acct (
        .clk(clk),
        .rst_n(rst_n),
        .s_valid(advance && (close || drop_entry)),
        .s_ready(acct_ready),
        .s_data (close ? {1'b0, open_kind_reg, open_row_reg, open_units_reg} :
                 {1'b1, b_kind_reg, b_row_reg, 3'd1}),
        .m_valid(acct_valid),
        .m_ready(acct_pop),
        .m_data(acct_head),
        .count(acct_count)
    );

    assign m_wb_awaddr = aw_head[`LV_ADDR_W-1:0];
    assign m_wb_awlen  = aw_head[`LV_ADDR_W+:3];
    assign m_wb_awid   = {`LV_MEM_LID_W{1'b0}};

    // Data waits for its burst length so that wlast is known
    assign m_wb_wvalid = wdata_valid && wlen_valid;
    assign m_wb_wdata  = wdata_head;

    generate
        if (HAS_RC != 0) begin : g_strobe
            assign m_wb_wstrb = (wlen_head[3] && wbeat_reg == 3'd0) ?
                {{(`LV_MEM_SW / 2) {1'b1}}, {(`LV_MEM_SW / 2) {1'b0}}} : {`LV_MEM_SW{1'b1}};
        end else begin : g_no_strobe
            assign m_wb_wstrb = {`LV_MEM_SW{1'b1}};
        end
    endgenerate

    assign m_wb_wlast  = (wbeat_reg == wlen_head[2:0]);
    assign wlen_pop    = m_wb_wvalid && m_wb_wready && m_wb_wlast;

    always @(posedge clk) begin
        if (!rst_n) begin
            wbeat_reg <= 3'd0;
        end else if (m_wb_wvalid && m_wb_wready) begin
            wbeat_reg <= m_wb_wlast ? 3'd0 : wbeat_reg + 3'd1;
        end
    end

    // ------------------------------------------------------------------------
    // Responses
    // ------------------------------------------------------------------------
    wire acct_dropped = acct_head[ACCT_W-1];

    assign m_wb_bready = acct_valid && !acct_dropped;
    assign acct_pop    = acct_valid && (acct_dropped || m_wb_bvalid);

    assign count_valid = acct_pop;
    assign count_kind  = acct_head[ACCT_W-2-:2];
    assign count_row   = acct_head[3+:`LV_TROW_W];
    assign count_units = acct_head[2:0];

    assign axi_error   = m_wb_bvalid && m_wb_bready && (m_wb_bresp != `LV_RESP_OKAY);
    assign idle        = !open_reg && !i_valid_reg && !a_valid_reg && !b_valid_reg && !acct_valid &&
        !wdata_valid && !m_wb_awvalid;

    // verilator lint_off UNUSEDSIGNAL
    wire unused = &{1'b0, wdata_count, aw_count, wlen_count, acct_count};
    // verilator lint_on UNUSEDSIGNAL
endmodule
