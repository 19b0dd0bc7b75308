// ============================================================================
// lv_wb_source.v : write-back beat sources and abort fill
// ============================================================================
`include "lv_defs.vh"

module lv_wb_source #(
    parameter HAS_RC = 1
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // Picture
    input  wire                       start,
    input  wire                       running,
    input  wire                       filling,
    input  wire                       sinking,
    input  wire                       fill_start,
    input  wire                       writes_idle,
    input  wire                       rc,
    input  wire [      `LV_MBX_W-1:0] width_mbs,
    input  wire [      `LV_MBY_W-1:0] height_mbs,
    input  wire [     `LV_TROW_W-1:0] luma_done,
    input  wire [     `LV_TROW_W-1:0] chroma_done,
    // Tiles of a row written from column 0 (lv_wb_progress)
    output wire [     `LV_TROW_W-1:0] luma_read_row,
    input  wire [      `LV_MBX_W-1:0] luma_read_raw,
    input  wire [      `LV_MBX_W-1:0] luma_read_comp,
    output wire [     `LV_TROW_W-1:0] chroma_read_row,
    input  wire [      `LV_MBX_W-1:0] chroma_read_raw,
    input  wire [      `LV_MBX_W-1:0] chroma_read_comp,
    output wire                       fill_end,
    output wire                       fill_copy,
    output wire                       fill_rows_valid,
    output wire [      `LV_MBY_W-1:0] fill_first_row,
    output wire [      `LV_MBX_W-1:0] fill_first_col,
    output wire                       comp_wait,
    // Tiles
    input  wire                       s_tile_valid,
    output wire                       s_tile_ready,
    input  wire [`LV_TILE_BEAT_W-1:0] s_tile_data,
    input  wire                       s_tile_plane,
    input  wire [      `LV_MBX_W-1:0] s_tile_x,
    input  wire [     `LV_TROW_W-1:0] s_tile_row,
    input  wire                       s_tile_half,
    // Motion records
    input  wire                       s_mrec_valid,
    output wire                       s_mrec_ready,
    input  wire [     `LV_MEM_DW-1:0] s_mrec_data,
    input  wire [   `LV_MBADDR_W-1:0] s_mrec_mb_addr,
    input  wire [                1:0] s_mrec_beat,
    input  wire                       s_mrec_last,
    // Tile beats to the compressor
    output wire                       m_comp_valid,
    input  wire                       m_comp_ready,
    output wire [`LV_TILE_BEAT_W-1:0] m_comp_data,
    output wire                       m_comp_plane,
    output wire [      `LV_MBX_W-1:0] m_comp_x,
    output wire [     `LV_TROW_W-1:0] m_comp_row,
    output wire                       m_comp_half,
    // Beats to the burst builder
    output reg                        m_beat_valid,
    input  wire                       m_beat_ready,
    output reg  [                1:0] m_beat_kind,
    output reg  [                1:0] m_beat_section,
    output reg                        m_beat_chroma,
    output reg  [     `LV_TROW_W-1:0] m_beat_row,
    output reg  [      `LV_MBX_W-1:0] m_beat_x,
    output reg  [                1:0] m_beat_index,
    output reg                        m_beat_unit_last,
    output reg                        m_beat_upper,
    output reg  [     `LV_MEM_DW-1:0] m_beat_data,
    output reg  [   `LV_MBADDR_W-1:0] m_beat_mb_addr
);
    // ------------------------------------------------------------------------
    // Kinds, sections and fill phases
    // ------------------------------------------------------------------------
    localparam KIND_LUMA = 2'd0;
    localparam KIND_CHROMA = 2'd1;
    localparam KIND_MOTION = 2'd2;
    localparam KIND_OTHER = 2'd3;

    localparam SEC_RAW = 2'd0;
    localparam SEC_COMP = 2'd1;
    localparam SEC_HDR = 2'd2;

    // The compressed copy and headers go first, on the copy port. The raw
    // rows start only once every copy write is acknowledged, so a raw row
    // counts only after its copy is written. A picture without a compressed
    // copy starts at the raw rows.
    localparam F_COMP_LUMA = 3'd0;
    localparam F_COMP_CHROMA = 3'd1;
    localparam F_HDR_LUMA = 3'd2;
    localparam F_HDR_CHROMA = 3'd3;
    localparam F_LUMA = 3'd4;
    localparam F_CHROMA = 3'd5;
    localparam F_MOTION = 3'd6;
    localparam F_END = 3'd7;

    localparam WINDOW = 16;
    localparam TILE_W = `LV_TILE_BEAT_W + 1 + `LV_MBX_W + `LV_TROW_W + 1;

    localparam [`LV_MEM_DW-1:0] GRAY = {(`LV_MEM_DW / 8) {8'h80}};

    // ------------------------------------------------------------------------
    // Tile input register
    // ------------------------------------------------------------------------
    wire                       tile_valid;
    wire                       tile_ready;
    wire [`LV_TILE_BEAT_W-1:0] tile_data;
    wire                       tile_plane;
    wire [      `LV_MBX_W-1:0] tile_x;
    wire [     `LV_TROW_W-1:0] tile_row;
    wire                       tile_half;

    lv_reg_slice #(
        .WIDTH(TILE_W)
    ) u_tile_in (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(s_tile_valid),
        .s_ready(s_tile_ready),
        .s_data ({s_tile_data, s_tile_plane, s_tile_x, s_tile_row, s_tile_half}),
        .m_valid(tile_valid),
        .m_ready(tile_ready),
        .m_data ({tile_data, tile_plane, tile_x, tile_row, tile_half})
    );

    // ------------------------------------------------------------------------
    // Motion record input register
    // ------------------------------------------------------------------------
    // The record stream is registered like the tiles, so that its ready does
    // not come out of the beat selection and the burst builder.
    localparam MREC_W = `LV_MEM_DW + `LV_MBADDR_W + 3;

    wire                    mrec_valid;
    wire                    mrec_ready;
    wire [  `LV_MEM_DW-1:0] mrec_data;
    wire [`LV_MBADDR_W-1:0] mrec_mb_addr;
    wire [             1:0] mrec_beat;
    wire                    mrec_last;

    lv_reg_slice #(
        .WIDTH(MREC_W)
    ) u_mrec_in (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(s_mrec_valid),
        .s_ready(s_mrec_ready),
        .s_data ({s_mrec_data, s_mrec_mb_addr, s_mrec_beat, s_mrec_last}),
        .m_valid(mrec_valid),
        .m_ready(mrec_ready),
        .m_data ({mrec_data, mrec_mb_addr, mrec_beat, mrec_last})
    );

    // ------------------------------------------------------------------------
    // Selection
    // ------------------------------------------------------------------------
    reg take_tile;
    reg take_mrec;
    reg take_fill;
    reg lock_mrec_reg;
    reg lock_tile_reg;
    reg prefer_mrec_reg;

    // Records are counted in arrival order, so the column comes from a counter
    reg [`LV_MBX_W-1:0] mrec_col_reg;
    reg [`LV_MBY_W-1:0] mrec_row_reg;
    reg [`LV_MBADDR_W-1:0] mrec_next_reg;

    // Partly taken units, completed by the fill from their next beat
    reg [1:0] mrec_beats_reg;
    reg tile_plane_taken_reg;
    reg [`LV_TROW_W-1:0] tile_row_taken_reg;

    reg [2:0] fill_phase_reg;
    reg fill_load_reg;
    reg fill_copy_reg;
    reg [`LV_TROW_W-1:0] fill_luma_start_reg;
    reg [`LV_TROW_W-1:0] fill_chroma_start_reg;
    reg [`LV_TROW_W-1:0] fill_row_reg;
    reg fill_open_reg;
    reg [`LV_MBX_W-1:0] fill_x_reg;
    reg [1:0] fill_beat_reg;
    reg fill_upper_reg;
    reg scan_reg;

    wire [`LV_TROW_W-1:0] luma_rows = {height_mbs, 2'b00};
    wire [`LV_TROW_W-1:0] chroma_rows = {1'b0, height_mbs, 1'b0};
    wire [`LV_TROW_W-1:0] luma_limit = luma_done + WINDOW[`LV_TROW_W-1:0];
    wire [`LV_TROW_W-1:0] chroma_limit = chroma_done + WINDOW[`LV_TROW_W-1:0];

    wire fill_phase_done;
    wire tile_in_window = tile_plane ? (tile_row < chroma_limit) : (tile_row < luma_limit);
    wire fill_in_window = (fill_phase_reg == F_CHROMA) ? (fill_row_reg < chroma_limit) :
        (fill_phase_reg == F_LUMA) ? (fill_row_reg < luma_limit) : 1'b1;
    wire fill_comp = (HAS_RC != 0) &&
        ((fill_phase_reg == F_COMP_LUMA) || (fill_phase_reg == F_COMP_CHROMA));
    wire fill_header = (HAS_RC != 0) &&
        ((fill_phase_reg == F_HDR_LUMA) || (fill_phase_reg == F_HDR_CHROMA));
    wire fill_chroma = (fill_phase_reg == F_CHROMA) || ((HAS_RC != 0) &&
        ((fill_phase_reg == F_COMP_CHROMA) || (fill_phase_reg == F_HDR_CHROMA)));
    // A header row of W four-byte headers takes ceil(W/8) beats
    wire [`LV_MBX_W-1:0] header_beats = {3'd0, width_mbs[8:3]} + {8'd0, |width_mbs[2:0]};
    wire tile_open = tile_valid && tile_in_window && (m_comp_ready || !rc);
    wire fill_hold = fill_load_reg || scan_reg;

    always @(*) begin
        take_tile        = 1'b0;
        take_mrec        = 1'b0;
        take_fill        = 1'b0;
        m_beat_valid     = 1'b0;
        m_beat_kind      = tile_plane ? KIND_CHROMA : KIND_LUMA;
        m_beat_section   = SEC_RAW;
        m_beat_chroma    = tile_plane;
        m_beat_row       = tile_row;
        m_beat_x         = tile_x;
        m_beat_index     = {1'b0, tile_half};
        m_beat_unit_last = tile_half;
        m_beat_upper     = 1'b0;
        m_beat_data      = tile_data;
        m_beat_mb_addr   = mrec_mb_addr;
        if (running) begin
            if (mrec_valid && (lock_mrec_reg || (!lock_tile_reg && (prefer_mrec_reg ||
                                                                       !tile_open)))) begin
                take_mrec = 1'b1;
            end else if (tile_open && !lock_mrec_reg) begin
                take_tile = 1'b1;
            end
            if (take_mrec) begin
                m_beat_valid     = 1'b1;
                m_beat_kind      = KIND_MOTION;
                m_beat_row       = {2'b00, mrec_row_reg};
                m_beat_x         = mrec_col_reg;
                m_beat_index     = mrec_beat;
                m_beat_unit_last = mrec_last;
                m_beat_data      = mrec_data;
            end else if (take_tile) begin
                m_beat_valid = 1'b1;
            end
        end else if (filling) begin
            m_beat_kind = (fill_phase_reg == F_LUMA) ? KIND_LUMA :
                (fill_phase_reg == F_CHROMA) ? KIND_CHROMA :
                (fill_phase_reg == F_MOTION) ? KIND_MOTION : KIND_OTHER;
            m_beat_section = fill_header ? SEC_HDR : fill_comp ? SEC_COMP : SEC_RAW;
            m_beat_chroma = fill_chroma;
            m_beat_row = fill_row_reg;
            m_beat_x = fill_x_reg;
            m_beat_index = fill_beat_reg;
            m_beat_mb_addr = mrec_next_reg;
            if (fill_phase_reg == F_MOTION) begin
                m_beat_unit_last = (fill_beat_reg == 2'd3);
                m_beat_data      = {`LV_MEM_DW{1'b0}};
            end else if (fill_header) begin
                // Zero headers mark the compressed tiles as stored raw
                m_beat_unit_last = 1'b1;
                m_beat_upper     = fill_upper_reg;
                m_beat_data      = {`LV_MEM_DW{1'b0}};
            end else begin
                m_beat_unit_last = fill_beat_reg[0];
                m_beat_data      = GRAY;
            end
            if (!fill_hold && !fill_phase_done && fill_phase_reg != F_END &&
                (fill_phase_reg == F_MOTION || (fill_open_reg && fill_in_window))) begin
                take_fill    = 1'b1;
                m_beat_valid = 1'b1;
            end
        end
    end

    assign tile_ready = (running && take_tile && m_beat_ready) || sinking;

    // The next tile beat waits for the compressor's buffer room
    assign comp_wait = (HAS_RC != 0) && running && rc && tile_valid && tile_in_window &&
        !m_comp_ready;
    assign mrec_ready = (running && take_mrec && m_beat_ready) || sinking;

    // The compressor sees every tile beat taken, and a beat is taken only
    // when both can accept it
    assign m_comp_valid = (HAS_RC != 0) && running && take_tile && m_beat_ready && rc;
    assign m_comp_data = tile_data;
    assign m_comp_plane = tile_plane;
    assign m_comp_x = tile_x;
    assign m_comp_row = tile_row;
    assign m_comp_half = tile_half;

    // ------------------------------------------------------------------------
    // Record order
    // ------------------------------------------------------------------------
    wire fill_step = m_beat_ready && take_fill;
    // The picture size is held while the picture runs, so its product is
    // taken from a register, off the path into the record counters.
    reg [`LV_MBADDR_W-1:0] mb_total_reg;

    always @(posedge clk) begin
        mb_total_reg <= width_mbs * height_mbs;
    end

    always @(posedge clk) begin
        if (take_tile && m_beat_ready) begin
            tile_plane_taken_reg <= tile_plane;
            tile_row_taken_reg   <= tile_row;
        end
    end

    always @(posedge clk) begin
        if (!rst_n || start) begin
            mrec_col_reg    <= {`LV_MBX_W{1'b0}};
            mrec_row_reg    <= {`LV_MBY_W{1'b0}};
            mrec_next_reg   <= {`LV_MBADDR_W{1'b0}};
            mrec_beats_reg  <= 2'd0;
            lock_mrec_reg   <= 1'b0;
            lock_tile_reg   <= 1'b0;
            prefer_mrec_reg <= 1'b0;
        end else begin
            if (take_mrec && m_beat_ready) begin
                mrec_beats_reg <= m_beat_unit_last ? 2'd0 : mrec_beats_reg + 2'd1;
            end
            if ((take_mrec && m_beat_ready) || (fill_step && fill_phase_reg == F_MOTION)) begin
                lock_mrec_reg <= take_mrec && !m_beat_unit_last;
                if (m_beat_unit_last) begin
                    mrec_next_reg <= mrec_next_reg + 1'b1;
                    if (mrec_col_reg == width_mbs - 1'b1) begin
                        mrec_col_reg <= {`LV_MBX_W{1'b0}};
                        mrec_row_reg <= mrec_row_reg + 1'b1;
                    end else begin
                        mrec_col_reg <= mrec_col_reg + 1'b1;
                    end
                end
            end
            if (take_tile && m_beat_ready) begin
                lock_tile_reg <= !tile_half;
            end
            if ((take_tile || take_mrec) && m_beat_ready && m_beat_unit_last) begin
                prefer_mrec_reg <= take_tile;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Abort fill
    // ------------------------------------------------------------------------
    assign fill_phase_done = (fill_phase_reg == F_MOTION) ? (mrec_next_reg >= mb_total_reg) :
        (fill_phase_reg == F_END) ? 1'b0 :
        fill_chroma ? (fill_row_reg >= chroma_rows) : (fill_row_reg >= luma_rows);

    wire [`LV_MBX_W-1:0] fill_last_x = fill_header ? header_beats - 1'b1 : width_mbs - 1'b1;
    wire [2:0] fill_next_phase = fill_phase_reg + 3'd1;
    wire fill_copy_wait = fill_copy_reg && (fill_next_phase == F_LUMA) && !writes_idle;
    wire fill_copy_first = (HAS_RC != 0) && rc;

    // Row start. Tiles of a row arrive in column order, so the tiles written
    // before the fill are the first ones of the row, and its written segments
    // are the first ones of its compressor count. The counts are registered
    // in the first cycle and the start column is taken in the second, to keep
    // the count read off the path into the row and column registers.
    reg row_read_reg;
    reg [`LV_MBX_W-1:0] row_raw_reg;
    reg [`LV_MBX_W-1:0] row_comp_reg;
    reg row_half_reg;

    wire row_load = filling && !fill_hold && !fill_open_reg && !fill_phase_done &&
        (fill_phase_reg != F_MOTION) && (fill_phase_reg != F_END);
    wire row_check = row_load && row_read_reg;
    wire [`LV_MBX_W-3:0] row_segments = row_comp_reg[`LV_MBX_W-1:2] +
        {{(`LV_MBX_W - 3) {1'b0}}, |row_comp_reg[1:0]};
    wire [`LV_MBX_W-1:0] row_comp_x = {row_segments, 2'b00};
    wire [`LV_MBX_W-1:0] row_first_x = fill_header ? {3'b000, row_segments[`LV_MBX_W-3:1]} :
        fill_comp ? row_comp_x : row_raw_reg;
    wire row_empty = (fill_comp || fill_header) ? (row_comp_x >= width_mbs) :
        (row_raw_reg >= width_mbs);

    always @(posedge clk) begin
        if (!rst_n || fill_start) begin
            row_read_reg <= 1'b0;
        end else if (row_load) begin
            row_read_reg <= !row_read_reg;
        end
    end

    always @(posedge clk) begin
        if (row_load && !row_read_reg) begin
            row_raw_reg <= fill_chroma ? chroma_read_raw : luma_read_raw;
            row_comp_reg <= fill_chroma ? chroma_read_comp : luma_read_comp;
            row_half_reg <= lock_tile_reg && (tile_plane_taken_reg == fill_chroma) &&
                (tile_row_taken_reg == fill_row_reg);
        end
    end

    // Rows done may still move on at the edge of fill_start, since a row
    // completes a cycle after its last count. The start rows are therefore
    // taken a cycle later. A row below the done count reads as whole, so
    // a row that completes after that is still read right.
    always @(posedge clk) begin
        if (!rst_n) begin
            fill_load_reg <= 1'b0;
        end else begin
            fill_load_reg <= fill_start;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            fill_phase_reg        <= F_LUMA;
            fill_row_reg          <= {`LV_TROW_W{1'b0}};
            fill_open_reg         <= 1'b0;
            fill_luma_start_reg   <= {`LV_TROW_W{1'b0}};
            fill_chroma_start_reg <= {`LV_TROW_W{1'b0}};
            fill_x_reg            <= {`LV_MBX_W{1'b0}};
            fill_beat_reg         <= 2'd0;
            fill_upper_reg        <= 1'b0;
        end else if (fill_start) begin
            fill_phase_reg <= fill_copy_first ? F_COMP_LUMA : F_LUMA;
            fill_open_reg  <= 1'b0;
            fill_x_reg     <= {`LV_MBX_W{1'b0}};
            fill_beat_reg  <= 2'd0;
            fill_upper_reg <= 1'b0;
        end else if (fill_load_reg) begin
            fill_row_reg          <= luma_done;
            fill_luma_start_reg   <= luma_done;
            fill_chroma_start_reg <= chroma_done;
        end else if (filling && !fill_hold && fill_phase_done && !fill_copy_wait) begin
            fill_phase_reg <= fill_next_phase;
            fill_row_reg   <= (fill_next_phase == F_CHROMA || fill_next_phase == F_COMP_CHROMA ||
                               fill_next_phase == F_HDR_CHROMA) ? fill_chroma_start_reg :
                fill_luma_start_reg;
            fill_open_reg <= 1'b0;
            fill_x_reg <= {`LV_MBX_W{1'b0}};
            fill_beat_reg <= (fill_next_phase == F_MOTION) ? mrec_beats_reg : 2'd0;
            fill_upper_reg <= 1'b0;
        end else if (row_check) begin
            if (row_empty) begin
                fill_row_reg <= fill_row_reg + 1'b1;
            end else begin
                fill_open_reg <= 1'b1;
                fill_x_reg <= row_first_x;
                fill_beat_reg <= {
                    1'b0, (fill_phase_reg == F_LUMA || fill_phase_reg == F_CHROMA) && row_half_reg
                };
                fill_upper_reg <= fill_header && row_segments[0];
            end
        end else if (fill_step) begin
            if (fill_phase_reg == F_MOTION) begin
                fill_beat_reg <= fill_beat_reg + 2'd1;
            end else if (fill_header || fill_beat_reg[0]) begin
                fill_beat_reg  <= 2'd0;
                fill_upper_reg <= 1'b0;
                if (fill_x_reg == fill_last_x) begin
                    fill_open_reg <= 1'b0;
                    fill_row_reg  <= fill_row_reg + 1'b1;
                end else begin
                    fill_x_reg <= fill_x_reg + 1'b1;
                end
            end else begin
                fill_beat_reg <= 2'd1;
            end
        end
    end

    // The copy port belongs to the fill from its start until the last copy
    // write is acknowledged
    always @(posedge clk) begin
        if (!rst_n) begin
            fill_copy_reg <= 1'b0;
        end else if (fill_start) begin
            fill_copy_reg <= fill_copy_first;
        end else if (filling && !fill_hold && fill_phase_done && fill_next_phase == F_LUMA &&
                     writes_idle) begin
            fill_copy_reg <= 1'b0;
        end
    end

    // ------------------------------------------------------------------------
    // Count boundary
    // ------------------------------------------------------------------------
    // MB row by MB row from the first one with a row not done, one luma and
    // one CbCr tile row a step, and a fifth step for the last minimum. The
    // fill waits for the result. An MB counts as complete when its tiles,
    // and with a compressed copy their segments, were written.
    localparam SCAN_LAST = 3'd4;

    reg [`LV_MBY_W-1:0] scan_y_reg;
    reg [2:0] scan_step_reg;
    reg scan_read_reg;
    reg [`LV_MBX_W-1:0] scan_luma_reg;
    reg [`LV_MBX_W-1:0] scan_chroma_reg;
    reg [`LV_MBX_W-1:0] scan_min_reg;
    reg fill_rows_valid_reg;
    reg [`LV_MBY_W-1:0] fill_first_row_reg;
    reg [`LV_MBX_W-1:0] fill_first_col_reg;

    wire [`LV_MBY_W:0] luma_first_y = {1'b0, luma_done[`LV_TROW_W-1:2]};
    wire [`LV_MBY_W:0] chroma_first_y = chroma_done[`LV_TROW_W-1:1];
    wire [`LV_MBY_W:0] scan_first_y = (chroma_first_y < luma_first_y) ? chroma_first_y :
        luma_first_y;

    assign luma_read_row   = scan_reg ? {scan_y_reg, scan_step_reg[1:0]} : fill_row_reg;
    assign chroma_read_row = scan_reg ? {1'b0, scan_y_reg, scan_step_reg[0]} : fill_row_reg;

    wire [`LV_MBX_W-1:0] luma_complete = (rc && luma_read_comp < luma_read_raw) ?
        luma_read_comp : luma_read_raw;
    wire [`LV_MBX_W-1:0] chroma_complete = (rc && chroma_read_comp < chroma_read_raw) ?
        chroma_read_comp : chroma_read_raw;
    wire [`LV_MBX_W-1:0] scan_pair = (scan_chroma_reg < scan_luma_reg) ? scan_chroma_reg :
        scan_luma_reg;
    wire [`LV_MBX_W-1:0] scan_min = (scan_read_reg && scan_pair < scan_min_reg) ? scan_pair :
        scan_min_reg;
    wire scan_past = (scan_y_reg >= height_mbs);
    wire scan_found = (scan_step_reg == SCAN_LAST) && (scan_min < width_mbs);
    wire scan_end = scan_reg && (scan_past || scan_found);

    always @(posedge clk) begin
        if (!rst_n) begin
            scan_reg            <= 1'b0;
            scan_y_reg          <= {`LV_MBY_W{1'b0}};
            scan_step_reg       <= 3'd0;
            scan_read_reg       <= 1'b0;
            scan_min_reg        <= {`LV_MBX_W{1'b0}};
            fill_rows_valid_reg <= 1'b0;
            fill_first_row_reg  <= {`LV_MBY_W{1'b0}};
            fill_first_col_reg  <= {`LV_MBX_W{1'b0}};
        end else begin
            fill_rows_valid_reg <= scan_end;
            if (fill_load_reg) begin
                scan_reg      <= 1'b1;
                scan_y_reg    <= scan_first_y[`LV_MBY_W-1:0];
                scan_step_reg <= 3'd0;
                scan_read_reg <= 1'b0;
                scan_min_reg  <= width_mbs;
            end else if (scan_end) begin
                scan_reg           <= 1'b0;
                fill_first_row_reg <= scan_y_reg;
                fill_first_col_reg <= scan_past ? {`LV_MBX_W{1'b0}} : scan_min;
            end else if (scan_reg) begin
                scan_read_reg <= (scan_step_reg != SCAN_LAST);
                if (scan_step_reg == SCAN_LAST) begin
                    scan_y_reg    <= scan_y_reg + 1'b1;
                    scan_step_reg <= 3'd0;
                    scan_min_reg  <= width_mbs;
                end else begin
                    scan_step_reg <= scan_step_reg + 3'd1;
                    scan_min_reg  <= scan_min;
                end
            end
        end
    end

    always @(posedge clk) begin
        scan_luma_reg   <= luma_complete;
        scan_chroma_reg <= chroma_complete;
    end

    assign fill_rows_valid = fill_rows_valid_reg;
    assign fill_first_row = fill_first_row_reg;
    assign fill_first_col = fill_first_col_reg;
    assign fill_end = (fill_phase_reg == F_END);
    assign fill_copy = fill_copy_reg;

    // verilator lint_off UNUSEDSIGNAL
    wire unused = &{1'b0, scan_first_y[`LV_MBY_W]};
    // verilator lint_on UNUSEDSIGNAL
endmodule
