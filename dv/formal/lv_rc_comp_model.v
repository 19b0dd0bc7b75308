// ============================================================================
// lv_rc_comp_model.v : segment-level compressor stand-in for proofs
// ============================================================================
// The stand-in keeps the port rules of the compressor at the proof size of
// 4 by 3 MBs, where every tile row is one segment. A complete segment is
// written once, as a data burst of any length from 1 beat to 2 beats a tile
// and a header beat with strobes on the 4 bytes of each tile, and reported on
// done_* once both are acknowledged. The wires left undriven below are free
// choices (setundef -anyseq in the proof script): the input ready, the
// drained segment, the data length and the bytes of its last beat.
`include "lv_defs.vh"

module lv_rc_comp (
    input  wire                       clk,
    input  wire                       rst_n,
    // Picture geometry, held while the picture runs
    input  wire                       start,
    input  wire [     `LV_ADDR_W-1:0] base,
    input  wire [      `LV_MBX_W-1:0] width_mbs,
    input  wire [      `LV_MBY_W-1:0] height_mbs,
    input  wire [               15:0] tile_pitch,
    input  wire [               11:0] header_pitch,
    input  wire [               31:0] comp_luma_offset,
    input  wire [               31:0] comp_chroma_offset,
    input  wire [               31:0] header_luma_offset,
    input  wire [               31:0] header_chroma_offset,
    input  wire                       flush,
    output wire                       idle,
    output wire                       axi_error,
    // Tiles
    input  wire                       s_tile_valid,
    output wire                       s_tile_ready,
    input  wire [`LV_TILE_BEAT_W-1:0] s_tile_data,
    input  wire                       s_tile_plane,
    input  wire [      `LV_MBX_W-1:0] s_tile_x,
    input  wire [     `LV_TROW_W-1:0] s_tile_row,
    input  wire                       s_tile_half,
    // Tiles of a tile row whose segment and headers are acknowledged
    output wire                       done_valid,
    output wire                       done_plane,
    output wire [     `LV_TROW_W-1:0] done_row,
    output wire [                2:0] done_tiles,
    // Write port
    output wire                       m_rc_awvalid,
    input  wire                       m_rc_awready,
    output wire [     `LV_ADDR_W-1:0] m_rc_awaddr,
    output wire [  `LV_MEM_LEN_W-1:0] m_rc_awlen,
    output wire [  `LV_MEM_LID_W-1:0] m_rc_awid,
    output wire                       m_rc_wvalid,
    input  wire                       m_rc_wready,
    output wire [     `LV_MEM_DW-1:0] m_rc_wdata,
    output wire [     `LV_MEM_SW-1:0] m_rc_wstrb,
    output wire                       m_rc_wlast,
    input  wire                       m_rc_bvalid,
    output wire                       m_rc_bready,
    input  wire [     `LV_RESP_W-1:0] m_rc_bresp,
    input  wire [  `LV_MEM_LID_W-1:0] m_rc_bid
);
    localparam LUMA_ROWS = 12;
    localparam SEGMENTS = 18;
    localparam SEGMENT_W = 5;

    localparam [1:0] D_IDLE = 2'd0;
    localparam [1:0] D_DATA = 2'd1;
    localparam [1:0] D_HEADER = 2'd2;
    localparam [1:0] D_WAIT = 2'd3;

    // ------------------------------------------------------------------------
    // Free choices
    // ------------------------------------------------------------------------
    wire take_free;
    wire drain_free;
    wire [SEGMENT_W-1:0] pick_free;
    wire [2:0] length_free;
    wire [4:0] tail_free;

    // ------------------------------------------------------------------------
    // Tiles taken per segment
    // ------------------------------------------------------------------------
    reg flushed_reg;
    reg half_open_reg;
    reg [2:0] tiles_reg[0:SEGMENTS-1];
    reg [SEGMENTS-1:0] queued_reg;
    wire [2:0] width_tiles = width_mbs[2:0];
    wire [SEGMENT_W-1:0] in_segment = s_tile_plane ? LUMA_ROWS + s_tile_row[SEGMENT_W-1:0] :
        s_tile_row[SEGMENT_W-1:0];
    wire tile_take = s_tile_valid && s_tile_ready;
    integer i;

    assign s_tile_ready = take_free && !flush && !flushed_reg;

    always @(posedge clk) begin
        if (!rst_n || start) begin
            flushed_reg   <= 1'b0;
            half_open_reg <= 1'b0;
            for (i = 0; i < SEGMENTS; i = i + 1) begin
                tiles_reg[i] <= 3'd0;
            end
        end else begin
            if (flush) begin
                flushed_reg <= 1'b1;
            end
            if (tile_take) begin
                half_open_reg <= !s_tile_half;
                if (s_tile_half) begin
                    tiles_reg[in_segment] <= tiles_reg[in_segment] + 3'd1;
                end
            end
        end
    end

    // A segment open in part keeps the compressor busy until a flush drops it
    reg partial;

    always @(*) begin
        partial = half_open_reg;
        for (i = 0; i < SEGMENTS; i = i + 1) begin
            if (tiles_reg[i] != 3'd0 && tiles_reg[i] != width_tiles) begin
                partial = 1'b1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Drain of complete segments, one at a time
    // ------------------------------------------------------------------------
    reg [1:0] state_reg;
    reg [SEGMENT_W-1:0] segment_reg;
    reg [2:0] length_reg;
    reg [4:0] tail_reg;
    reg aw_sent_reg;
    reg [3:0] beats_left_reg;
    reg [1:0] responses_reg;
    reg error_reg;

    wire aw_take = m_rc_awvalid && m_rc_awready;
    wire w_take = m_rc_wvalid && m_rc_wready;
    wire b_take = m_rc_bvalid && m_rc_bready;
    wire segment_chroma = segment_reg >= LUMA_ROWS;
    wire [SEGMENT_W-1:0] segment_row = segment_chroma ? segment_reg - LUMA_ROWS : segment_reg;
    wire [         31:0] slot_offset = (segment_chroma ? comp_chroma_offset : comp_luma_offset) +
        {11'd0, segment_row} * {16'd0, tile_pitch};
    wire [         31:0] header_offset = (segment_chroma ? header_chroma_offset :
                                          header_luma_offset) +
        {15'd0, segment_row} * {20'd0, header_pitch};
    wire in_data = state_reg == D_DATA;
    wire last_beat = in_data ? beats_left_reg == 4'd1 : 1'b1;
    wire drain_start = state_reg == D_IDLE && queued_reg != {SEGMENTS{1'b0}} && drain_free;

    always @(*) begin
        if (drain_start) begin
            assume (pick_free < SEGMENTS && queued_reg[pick_free]);
            assume ({1'b0, length_free} < {width_tiles, 1'b0});
        end
    end

    always @(posedge clk) begin
        if (!rst_n || start) begin
            state_reg      <= D_IDLE;
            queued_reg     <= {SEGMENTS{1'b0}};
            aw_sent_reg    <= 1'b0;
            beats_left_reg <= 4'd0;
            responses_reg  <= 2'd0;
            error_reg      <= 1'b0;
        end else begin
            if (tile_take && s_tile_half && tiles_reg[in_segment] + 3'd1 == width_tiles) begin
                queued_reg[in_segment] <= 1'b1;
            end
            if (b_take && m_rc_bresp != 2'd0) begin
                error_reg <= 1'b1;
            end
            if (aw_take) begin
                aw_sent_reg <= 1'b1;
            end
            if (w_take) begin
                beats_left_reg <= beats_left_reg - 4'd1;
            end
            if (b_take) begin
                responses_reg <= responses_reg + 2'd1;
            end
            case (state_reg)
                D_IDLE: begin
                    if (drain_start) begin
                        state_reg      <= D_DATA;
                        segment_reg    <= pick_free;
                        length_reg     <= length_free;
                        tail_reg       <= tail_free;
                        aw_sent_reg    <= 1'b0;
                        beats_left_reg <= {1'b0, length_free} + 4'd1;
                        responses_reg  <= 2'd0;
                    end
                end
                D_DATA, D_HEADER: begin
                    if ((aw_sent_reg || aw_take) && (beats_left_reg == 4'd1 && w_take ||
                                                     beats_left_reg == 4'd0)) begin
                        state_reg      <= state_reg == D_DATA ? D_HEADER : D_WAIT;
                        aw_sent_reg    <= 1'b0;
                        beats_left_reg <= state_reg == D_DATA ? 4'd1 : 4'd0;
                    end
                end
                default: begin
                    if (responses_reg == 2'd2) begin
                        state_reg               <= D_IDLE;
                        queued_reg[segment_reg] <= 1'b0;
                    end
                end
            endcase
        end
    end

    // ------------------------------------------------------------------------
    // Write port and done report
    // ------------------------------------------------------------------------
    wire [31:0] tail_strobes = 32'hffff_ffff >> (5'd31 - tail_reg);
    wire [31:0] header_strobes = (32'd1 << {width_tiles, 2'd0}) - 32'd1;

    assign m_rc_awvalid = (in_data || state_reg == D_HEADER) && !aw_sent_reg;
    assign m_rc_awaddr = base + {8'd0, in_data ? slot_offset : header_offset};
    assign m_rc_awlen = in_data ? length_reg : 3'd0;
    assign m_rc_awid = 2'd0;
    assign m_rc_wvalid = (in_data || state_reg == D_HEADER) && beats_left_reg != 4'd0;
    assign m_rc_wdata = {`LV_MEM_DW{1'b0}};
    assign m_rc_wstrb = !in_data ? header_strobes : last_beat ? tail_strobes : 32'hffff_ffff;
    assign m_rc_wlast = last_beat;
    assign m_rc_bready = 1'b1;

    assign done_valid = state_reg == D_WAIT && responses_reg == 2'd2;
    assign done_plane = segment_chroma;
    assign done_row = {{(`LV_TROW_W - SEGMENT_W) {1'b0}}, segment_row};
    assign done_tiles = width_tiles;
    assign idle = state_reg == D_IDLE && queued_reg == {SEGMENTS{1'b0}} &&
        (flushed_reg || !partial);
    assign axi_error = error_reg;

    // verilator lint_off UNUSEDSIGNAL
    wire unused = &{1'b0, height_mbs, s_tile_data, s_tile_x, m_rc_bid};
    // verilator lint_on UNUSEDSIGNAL
endmodule
