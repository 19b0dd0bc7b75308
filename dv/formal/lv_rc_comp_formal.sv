// ============================================================================
// lv_rc_comp_formal.sv : compressor write bounds, slots and header rows
// ============================================================================
`include "lv_defs.vh"

module lv_rc_comp_formal (
    input wire                       clk,
    input wire                       rst_n,
    input wire [     `LV_ADDR_W-1:0] base_in,
    input wire [      `LV_MBX_W-1:0] width_in,
    input wire [      `LV_MBY_W-1:0] height_in,
    input wire                       flush,
    input wire                       s_tile_valid,
    input wire [`LV_TILE_BEAT_W-1:0] s_tile_data,
    input wire                       s_tile_plane,
    input wire [      `LV_MBX_W-1:0] s_tile_x,
    input wire [     `LV_TROW_W-1:0] s_tile_row,
    input wire                       s_tile_half,
    input wire                       m_rc_awready,
    input wire                       m_rc_wready,
    input wire                       m_rc_bvalid,
    input wire [     `LV_RESP_W-1:0] m_rc_bresp,
    input wire [  `LV_MEM_LID_W-1:0] m_rc_bid
);
    localparam MAX_WIDTH_MBS = 4;
    localparam MAX_HEIGHT_MBS = 3;
    localparam ADDR_W = `LV_ADDR_W;

    // ------------------------------------------------------------------------
    // Reset in the first cycle, start in the second, one picture
    // ------------------------------------------------------------------------
    reg [1:0] age_reg = 2'd0;

    always @(posedge clk) begin
        if (age_reg != 2'd3) begin
            age_reg <= age_reg + 2'd1;
        end
    end

    always @(*) assume (rst_n == (age_reg != 2'd0));

    wire start = (age_reg == 2'd1);

    reg [ADDR_W-1:0] base_reg;
    reg [`LV_MBX_W-1:0] width_reg;
    reg [`LV_MBY_W-1:0] height_reg;

    always @(posedge clk) begin
        if (age_reg == 2'd0) begin
            base_reg   <= base_in;
            width_reg  <= width_in;
            height_reg <= height_in;
        end
    end

    // Bases on 4,096-byte boundaries with the whole buffer below the top of
    // the address space, and geometry within the proof sizes
    always @(*) begin
        if (age_reg != 2'd0) begin
            assume (base_reg[11:0] == 12'd0);
            assume (base_reg[ADDR_W-1:20] != {(ADDR_W - 20) {1'b1}});
            assume (width_reg >= 1 && width_reg <= MAX_WIDTH_MBS);
            assume (height_reg >= 1 && height_reg <= MAX_HEIGHT_MBS);
        end
    end

    // ------------------------------------------------------------------------
    // Buffer layout of the interface specification, section 5.1
    // ------------------------------------------------------------------------
    function [31:0] align4k;
        input [31:0] value;
        begin
            align4k = (value + 32'd4095) & 32'hFFFF_F000;
        end
    endfunction

    wire [31:0] width = {23'd0, width_reg};
    wire [31:0] height = {23'd0, height_reg};
    wire [31:0] pitch = ((width + 32'd3) >> 2) << 8;
    wire [31:0] header_pitch = ((4 * width + 32'd127) >> 7) << 7;
    wire [31:0] raw_chroma = align4k(4 * height * pitch);
    wire [31:0] comp_luma = raw_chroma + align4k(2 * height * pitch);
    wire [31:0] comp_chroma = comp_luma + align4k(4 * height * pitch);
    wire [31:0] header_luma = comp_chroma + align4k(2 * height * pitch);
    wire [31:0] header_chroma = header_luma + align4k(4 * height * header_pitch);
    wire [31:0] motion = header_chroma + align4k(2 * height * header_pitch);

    // ------------------------------------------------------------------------
    // Unit under proof
    // ------------------------------------------------------------------------
    wire                     idle;
    wire                     axi_error;
    wire                     s_tile_ready;
    wire                     done_valid;
    wire                     done_plane;
    wire [   `LV_TROW_W-1:0] done_row;
    wire [              2:0] done_tiles;
    wire                     m_rc_awvalid;
    wire [       ADDR_W-1:0] m_rc_awaddr;
    wire [`LV_MEM_LEN_W-1:0] m_rc_awlen;
    wire [`LV_MEM_LID_W-1:0] m_rc_awid;
    wire                     m_rc_wvalid;
    wire [   `LV_MEM_DW-1:0] m_rc_wdata;
    wire [   `LV_MEM_SW-1:0] m_rc_wstrb;
    wire                     m_rc_wlast;
    wire                     m_rc_bready;

    lv_rc_comp u_dut (
        .clk                 (clk),
        .rst_n               (rst_n),
        .start               (start),
        .base                (base_reg),
        .width_mbs           (width_reg),
        .height_mbs          (height_reg),
        .tile_pitch          (pitch[15:0]),
        .header_pitch        (header_pitch[11:0]),
        .comp_luma_offset    (comp_luma),
        .comp_chroma_offset  (comp_chroma),
        .header_luma_offset  (header_luma),
        .header_chroma_offset(header_chroma),
        .flush               (flush),
        .idle                (idle),
        .axi_error           (axi_error),
        .s_tile_valid        (s_tile_valid),
        .s_tile_ready        (s_tile_ready),
        .s_tile_data         (s_tile_data),
        .s_tile_plane        (s_tile_plane),
        .s_tile_x            (s_tile_x),
        .s_tile_row          (s_tile_row),
        .s_tile_half         (s_tile_half),
        .done_valid          (done_valid),
        .done_plane          (done_plane),
        .done_row            (done_row),
        .done_tiles          (done_tiles),
        .m_rc_awvalid        (m_rc_awvalid),
        .m_rc_awready        (m_rc_awready),
        .m_rc_awaddr         (m_rc_awaddr),
        .m_rc_awlen          (m_rc_awlen),
        .m_rc_awid           (m_rc_awid),
        .m_rc_wvalid         (m_rc_wvalid),
        .m_rc_wready         (m_rc_wready),
        .m_rc_wdata          (m_rc_wdata),
        .m_rc_wstrb          (m_rc_wstrb),
        .m_rc_wlast          (m_rc_wlast),
        .m_rc_bvalid         (m_rc_bvalid),
        .m_rc_bready         (m_rc_bready),
        .m_rc_bresp          (m_rc_bresp),
        .m_rc_bid            (m_rc_bid)
    );

    // ------------------------------------------------------------------------
    // Tiles as the write-back sends them: inside the picture, each tile
    // once, its two beats one after the other
    // ------------------------------------------------------------------------
    localparam LUMA_TILES = 4 * MAX_HEIGHT_MBS * MAX_WIDTH_MBS;
    localparam CHROMA_TILES = 2 * MAX_HEIGHT_MBS * MAX_WIDTH_MBS;

    wire take = s_tile_valid && s_tile_ready;
    wire [`LV_TROW_W-1:0] plane_rows = s_tile_plane ? {1'b0, height_reg, 1'b0} :
        {height_reg, 2'b00};
    wire [7:0] tile_index = {s_tile_row[5:0], 2'b00} + {6'd0, s_tile_x[1:0]};
    reg [LUMA_TILES-1:0] luma_sent_reg;
    reg [CHROMA_TILES-1:0] chroma_sent_reg;
    reg half_open_reg;
    reg half_plane_reg;
    reg [`LV_MBX_W-1:0] half_x_reg;
    reg [`LV_TROW_W-1:0] half_row_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            luma_sent_reg   <= {LUMA_TILES{1'b0}};
            chroma_sent_reg <= {CHROMA_TILES{1'b0}};
            half_open_reg   <= 1'b0;
        end else if (take) begin
            half_open_reg  <= !s_tile_half;
            half_plane_reg <= s_tile_plane;
            half_x_reg     <= s_tile_x;
            half_row_reg   <= s_tile_row;
            if (!s_tile_half) begin
                if (s_tile_plane) begin
                    chroma_sent_reg[tile_index] <= 1'b1;
                end else begin
                    luma_sent_reg[tile_index] <= 1'b1;
                end
            end
        end
    end

    always @(*) begin
        if (s_tile_valid) begin
            assume (age_reg >= 2'd2);
            assume (s_tile_x < width_reg && s_tile_row < plane_rows);
            assume (s_tile_half == half_open_reg);
            if (half_open_reg) begin
                assume (s_tile_plane == half_plane_reg && s_tile_x == half_x_reg &&
                        s_tile_row == half_row_reg);
            end else if (s_tile_plane) begin
                assume (!chroma_sent_reg[tile_index]);
            end else begin
                assume (!luma_sent_reg[tile_index]);
            end
        end
        if (age_reg < 2'd2) begin
            assume (!flush);
        end
    end

    // ------------------------------------------------------------------------
    // Memory side: a write response only for an issued burst
    // ------------------------------------------------------------------------
    reg [6:0] open_bursts_reg;
    wire aw_take = m_rc_awvalid && m_rc_awready;
    wire b_take = m_rc_bvalid && m_rc_bready;

    always @(posedge clk) begin
        if (!rst_n) begin
            open_bursts_reg <= 7'd0;
        end else begin
            open_bursts_reg <= open_bursts_reg + {6'd0, aw_take} - {6'd0, b_take};
        end
    end

    always @(*) begin
        if (m_rc_bvalid) begin
            assume (open_bursts_reg != 7'd0);
        end
    end

    // ------------------------------------------------------------------------
    // F3: a segment burst fills at most its slot of a compressed section,
    // and a header beat lies inside a header section
    // ------------------------------------------------------------------------
    wire [ADDR_W:0] offset = {1'b0, m_rc_awaddr} - {1'b0, base_reg};
    wire luma_slot = offset >= {9'd0, comp_luma} &&
        offset < {9'd0, comp_luma} + {9'd0, 4 * height * pitch};
    wire chroma_slot = offset >= {9'd0, comp_chroma} &&
        offset < {9'd0, comp_chroma} + {9'd0, 2 * height * pitch};
    wire luma_header = offset >= {9'd0, header_luma} &&
        offset < {9'd0, header_luma} + {9'd0, 4 * height * header_pitch};
    wire chroma_header = offset >= {9'd0, header_chroma} &&
        offset < {9'd0, header_chroma} + {9'd0, 2 * height * header_pitch};
    wire segment_ok = (luma_slot || chroma_slot) && offset[7:0] == 8'd0 && m_rc_awlen <= 3'd7;
    wire header_ok = (luma_header || chroma_header) && offset[4:0] == 5'd0 && m_rc_awlen == 3'd0;

    always @(*) begin
        if (rst_n && age_reg >= 2'd2 && m_rc_awvalid) begin
            f3_comp_write: assert (segment_ok || header_ok);
        end
        // A segment of more than 8 beats would wrap the 3-bit length
        if (rst_n && u_dut.aw_push && u_dut.drain_state_reg == u_dut.D_ISSUE) begin
            f3_comp_beats: assert (u_dut.data_beats != 4'd0 && u_dut.data_beats <= 4'd8);
        end
    end

    always @(*) begin
        if (rst_n) begin
            c_segment: cover (m_rc_awvalid && segment_ok);
            c_header: cover (m_rc_awvalid && header_ok);
        end
    end
endmodule
