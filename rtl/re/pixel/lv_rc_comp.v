// ============================================================================
// lv_rc_comp.v : reference tile compressor and segment write-combine
// ============================================================================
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
    integer i;

    localparam ENTRIES = 32;
    localparam ENTRY_W = 5;
    localparam ROW_BITS = `LV_CMP_ROW_MAX_BITS;
    localparam TILE_BITS = 8 * `LV_TILE_BYTES;
    localparam LEN_W = `LV_RC_ROW_LEN_W;
    localparam HDR_W = `LV_RC_HDR_W;
    localparam SIZE_W = 7;
    localparam TOTAL_W = 9;
    localparam WORD_W = TILE_BITS + HDR_W + SIZE_W;
    localparam SEG_W = `LV_MBX_W - 2;
    localparam DW = `LV_MEM_DW;
    localparam SW = `LV_MEM_SW;
    localparam ACC_W = DW + TILE_BITS;

    // ------------------------------------------------------------------------
    // Segment buffer entries
    // ------------------------------------------------------------------------
    // Any entry takes any segment. A tile finds its segment's entry by tag,
    // or takes the lowest free one, or waits while all are open.
    reg                   busy_reg                         [0:ENTRIES-1];
    reg                   queued_reg                       [0:ENTRIES-1];
    reg                   plane_reg                        [0:ENTRIES-1];
    reg  [`LV_TROW_W-1:0] row_reg                          [0:ENTRIES-1];
    reg  [     SEG_W-1:0] seg_reg                          [0:ENTRIES-1];
    reg  [           3:0] arrived_reg                      [0:ENTRIES-1];
    reg  [           3:0] expected_reg                     [0:ENTRIES-1];
    reg  [   TOTAL_W-1:0] total_reg                        [0:ENTRIES-1];

    wire [     SEG_W-1:0] in_seg = s_tile_x[`LV_MBX_W-1:2];
    reg  [   ENTRY_W-1:0] in_entry;
    reg                   entry_mine;
    reg                   entry_free;
    reg  [   ENTRY_W-1:0] free_entry;

    always @(*) begin
        entry_mine = 1'b0;
        entry_free = 1'b0;
        in_entry   = {ENTRY_W{1'b0}};
        free_entry = {ENTRY_W{1'b0}};
        for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
            if (!busy_reg[i]) begin
                entry_free = 1'b1;
                free_entry = i[ENTRY_W-1:0];
            end
        end
        for (i = 0; i < ENTRIES; i = i + 1) begin
            if (busy_reg[i] && !queued_reg[i] && plane_reg[i] == s_tile_plane &&
                row_reg[i] == s_tile_row && seg_reg[i] == in_seg) begin
                entry_mine = 1'b1;
                in_entry   = i[ENTRY_W-1:0];
            end
        end
        if (!entry_mine) begin
            in_entry = free_entry;
        end
    end

    wire [`LV_TROW_W-1:0] plane_rows = s_tile_plane ? {1'b0, height_mbs, 1'b0} :
        {height_mbs, 2'b00};
    wire in_picture = (s_tile_x < width_mbs) && (s_tile_row < plane_rows);

    // Tiles of the segment: four, or what is left at the right edge
    wire [`LV_MBX_W-1:0] seg_left = width_mbs - {in_seg, 2'b00};
    wire [3:0] in_expected = (seg_left >= 4) ? 4'b1111 : (seg_left == 3) ? 4'b0111 :
        (seg_left == 2) ? 4'b0011 : 4'b0001;

    reg flushing_reg;
    wire pipe_empty;

    assign s_tile_ready = !flushing_reg && (!in_picture || entry_free || entry_mine);

    wire take = s_tile_valid && s_tile_ready && in_picture;
    wire claim = take && !entry_mine;

    wire [5:0] ready_count;
    wire [2:0] aw_count;
    wire [3:0] wdata_count;
    wire [4:0] acct_count;

    // ------------------------------------------------------------------------
    // Row coders, two rows a beat
    // ------------------------------------------------------------------------
    localparam CODER_LATENCY = 5;

    wire                coded_valid;
    wire [         2:0] coded_k       [0:1];
    wire [   LEN_W-1:0] coded_length  [0:1];
    wire [ROW_BITS-1:0] coded_bits    [0:1];
    wire                coded_valid_b;

    lv_rc_row_enc u_coder0 (
        .clk     (clk),
        .rst_n   (rst_n),
        .s_valid (take),
        .s_row   (s_tile_data[127:0]),
        .m_valid (coded_valid),
        .m_k     (coded_k[0]),
        .m_length(coded_length[0]),
        .m_code  (coded_bits[0])
    );

    lv_rc_row_enc u_coder1 (
        .clk     (clk),
        .rst_n   (rst_n),
        .s_valid (take),
        .s_row   (s_tile_data[255:128]),
        .m_valid (coded_valid_b),
        .m_k     (coded_k[1]),
        .m_length(coded_length[1]),
        .m_code  (coded_bits[1])
    );

    // Beat fields beside the coders
    reg [     DW-1:0] side_data_reg  [0:CODER_LATENCY-1];
    reg [ENTRY_W-1:0] side_entry_reg [0:CODER_LATENCY-1];
    reg [        1:0] side_column_reg[0:CODER_LATENCY-1];
    reg               side_half_reg  [0:CODER_LATENCY-1];
    reg               side_valid_reg [0:CODER_LATENCY-1];

    always @(posedge clk) begin
        side_data_reg[0]   <= s_tile_data;
        side_entry_reg[0]  <= in_entry;
        side_column_reg[0] <= s_tile_x[1:0];
        side_half_reg[0]   <= s_tile_half;
        for (i = 1; i < CODER_LATENCY; i = i + 1) begin
            side_data_reg[i]   <= side_data_reg[i-1];
            side_entry_reg[i]  <= side_entry_reg[i-1];
            side_column_reg[i] <= side_column_reg[i-1];
            side_half_reg[i]   <= side_half_reg[i-1];
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            for (i = 0; i < CODER_LATENCY; i = i + 1) begin
                side_valid_reg[i] <= 1'b0;
            end
        end else begin
            side_valid_reg[0] <= take;
            for (i = 1; i < CODER_LATENCY; i = i + 1) begin
                side_valid_reg[i] <= side_valid_reg[i-1];
            end
        end
    end

    wire [DW-1:0] beat_data = side_data_reg[CODER_LATENCY-1];
    wire [ENTRY_W-1:0] beat_entry = side_entry_reg[CODER_LATENCY-1];
    wire [1:0] beat_column = side_column_reg[CODER_LATENCY-1];
    wire beat_half = side_half_reg[CODER_LATENCY-1];

    // ------------------------------------------------------------------------
    // Tile assembly: rows back to back, or raw
    // ------------------------------------------------------------------------
    reg [TILE_BITS-1:0] bits_reg;
    reg [LEN_W+1:0] position_reg;
    reg [HDR_W/2-1:0] lengths_reg;
    reg long_row_reg;
    reg [DW-1:0] raw_low_reg;

    wire [LEN_W+1:0] position = beat_half ? position_reg : {(LEN_W + 2) {1'b0}};
    wire [LEN_W+1:0] second = position + {2'b00, coded_length[0]};
    wire [LEN_W+1:0] after = second + {2'b00, coded_length[1]};
    wire [ TILE_BITS-1:0] first_placed = {coded_bits[0], {(TILE_BITS - ROW_BITS) {1'b0}}} >>
        position;
    wire [TILE_BITS-1:0] second_placed = {coded_bits[1], {(TILE_BITS - ROW_BITS) {1'b0}}} >> second;
    wire [ TILE_BITS-1:0] bits = (beat_half ? bits_reg : {TILE_BITS{1'b0}}) | first_placed |
        second_placed;
    wire long_row = (beat_half && long_row_reg) || (coded_length[0] > `LV_CMP_ROW_MAX_BITS) ||
        (coded_length[1] > `LV_CMP_ROW_MAX_BITS);
    wire tile_raw = long_row || (after >= `LV_CMP_TILE_RAW_BITS);
    wire tile_done = coded_valid && beat_half;

    always @(posedge clk) begin
        if (coded_valid && !beat_half) begin
            bits_reg     <= bits;
            position_reg <= after;
            lengths_reg  <= {coded_length[1][7:0], coded_length[0][7:0]};
            long_row_reg <= long_row;
            raw_low_reg  <= beat_data;
        end
    end

    // Coded bits go to memory first byte first
    reg [TILE_BITS-1:0] coded_bytes;

    always @(*) begin
        for (i = 0; i < TILE_BITS / 8; i = i + 1) begin
            coded_bytes[8*i+:8] = bits[TILE_BITS-1-8*i-:8];
        end
    end

    wire [    HDR_W-1:0] tile_header = tile_raw ? {HDR_W{1'b0}} :
        {coded_length[1][7:0], coded_length[0][7:0], lengths_reg};
    wire [SIZE_W-1:0] tile_size = tile_raw ? 7'd64 : after[9:3] + {6'd0, |after[2:0]};
    wire [TILE_BITS-1:0] tile_data = tile_raw ? {beat_data, raw_low_reg} : coded_bytes;

    // ------------------------------------------------------------------------
    // Tile store, four words an entry
    // ------------------------------------------------------------------------
    wire store_rd_en;
    wire [ENTRY_W+1:0] store_rd_addr;
    wire [WORD_W-1:0] store_rd_data;

    lv_ram_tp #(
        .WIDTH(WORD_W),
        .DEPTH(ENTRIES * 4)
    ) u_store (
        .clk    (clk),
        .wr_en  (tile_done),
        .wr_addr({beat_entry, beat_column}),
        .wr_data({tile_size, tile_header, tile_data}),
        .rd_en  (store_rd_en),
        .rd_addr(store_rd_addr),
        .rd_data(store_rd_data)
    );

    // ------------------------------------------------------------------------
    // Entry state
    // ------------------------------------------------------------------------
    wire [3:0] arrived_next = arrived_reg[beat_entry] | (4'b0001 << beat_column);
    wire segment_full = tile_done && (arrived_next == expected_reg[beat_entry]);
    reg release_valid;
    reg [ENTRY_W-1:0] release_entry;

    always @(posedge clk) begin
        if (!rst_n) begin
            for (i = 0; i < ENTRIES; i = i + 1) begin
                busy_reg[i]   <= 1'b0;
                queued_reg[i] <= 1'b0;
            end
        end else begin
            for (i = 0; i < ENTRIES; i = i + 1) begin
                if (claim && in_entry == i[ENTRY_W-1:0]) begin
                    busy_reg[i]   <= 1'b1;
                    queued_reg[i] <= 1'b0;
                end else if (release_valid && release_entry == i[ENTRY_W-1:0]) begin
                    busy_reg[i]   <= 1'b0;
                    queued_reg[i] <= 1'b0;
                end else if (segment_full && beat_entry == i[ENTRY_W-1:0]) begin
                    queued_reg[i] <= 1'b1;
                end else if (flushing_reg && pipe_empty && !queued_reg[i]) begin
                    busy_reg[i] <= 1'b0;
                end
            end
        end
    end

    always @(posedge clk) begin
        for (i = 0; i < ENTRIES; i = i + 1) begin
            if (claim && in_entry == i[ENTRY_W-1:0]) begin
                plane_reg[i]    <= s_tile_plane;
                row_reg[i]      <= s_tile_row;
                seg_reg[i]      <= in_seg;
                arrived_reg[i]  <= 4'd0;
                expected_reg[i] <= in_expected;
                total_reg[i]    <= {TOTAL_W{1'b0}};
            end else if (tile_done && beat_entry == i[ENTRY_W-1:0]) begin
                arrived_reg[i] <= arrived_next;
                total_reg[i]   <= total_reg[i] + {2'd0, tile_size};
            end
        end
    end

    // Entries whose tiles have all arrived, in completion order
    wire               ready_valid;
    wire               ready_pop;
    wire [ENTRY_W-1:0] ready_entry;
    wire               ready_in_ready;

    lv_fifo #(
        .WIDTH(ENTRY_W),
        .DEPTH(32)
    ) u_ready (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(segment_full),
        .s_ready(ready_in_ready),
        .s_data (beat_entry),
        .m_valid(ready_valid),
        .m_ready(ready_pop),
        .m_data (ready_entry),
        .count  (ready_count)
    );

    reg side_busy;

    always @(*) begin
        side_busy = 1'b0;
        for (i = 0; i < CODER_LATENCY; i = i + 1) begin
            side_busy = side_busy || side_valid_reg[i];
        end
    end

    assign pipe_empty = !take && !side_busy;

    always @(posedge clk) begin
        if (!rst_n || start) begin
            flushing_reg <= 1'b0;
        end else if (flush) begin
            flushing_reg <= 1'b1;
        end
    end

    // ------------------------------------------------------------------------
    // Drain: one data burst and one header beat per segment
    // ------------------------------------------------------------------------
    localparam D_IDLE = 3'd0;
    localparam D_ADDR = 3'd1;
    localparam D_ISSUE = 3'd2;
    localparam D_READ = 3'd3;
    localparam D_APPEND = 3'd4;
    localparam D_EMIT = 3'd5;
    localparam D_HEADER = 3'd6;

    reg  [           2:0] drain_state_reg;
    reg  [   ENTRY_W-1:0] drain_entry_reg;
    reg                   drain_plane_reg;
    reg  [`LV_TROW_W-1:0] drain_row_reg;
    reg  [     SEG_W-1:0] drain_seg_reg;
    reg  [   TOTAL_W-1:0] drain_total_reg;
    reg  [           2:0] drain_tiles_reg;
    reg  [           1:0] drain_column_reg;
    reg  [          31:0] drain_row_offset_reg;
    reg  [          31:0] drain_header_row_reg;
    reg  [     ACC_W-1:0] acc_reg;
    reg  [           6:0] fill_reg;
    reg  [           3:0] beats_left_reg;
    reg  [   4*HDR_W-1:0] headers_reg;

    wire [`LV_ADDR_W-1:0] data_addr;
    wire [`LV_ADDR_W-1:0] header_addr;
    wire [           3:0] data_beats = drain_total_reg[8:5] + {3'd0, |drain_total_reg[4:0]};

    wire                  aw_ready;
    wire                  acct_ready;
    wire                  wdata_ready;
    wire                  aw_push;
    wire [`LV_ADDR_W+2:0] aw_data;
    wire                  w_push;
    wire [       DW+SW:0] w_data;

    // The entry's fields are read once, when it leaves the queue
    assign ready_pop = (drain_state_reg == D_IDLE) && ready_valid;

    wire [`LV_MBX_W-1:0] drain_tile_count = width_mbs - {drain_seg_reg, 2'b00};

    always @(posedge clk) begin
        if (ready_pop) begin
            drain_entry_reg <= ready_entry;
            drain_plane_reg <= plane_reg[ready_entry];
            drain_row_reg   <= row_reg[ready_entry];
            drain_seg_reg   <= seg_reg[ready_entry];
            drain_total_reg <= total_reg[ready_entry];
        end
        if (drain_state_reg == D_ADDR) begin
            drain_row_offset_reg <= drain_row_reg * {16'd0, tile_pitch};
            drain_header_row_reg <= drain_row_reg * {20'd0, header_pitch};
            drain_tiles_reg      <= (drain_tile_count >= 4) ? 3'd4 : drain_tile_count[2:0];
        end
    end

    assign data_addr = base + {8'd0, drain_plane_reg ? comp_chroma_offset : comp_luma_offset} +
        {8'd0, drain_row_offset_reg} + {{(`LV_ADDR_W - SEG_W - 8) {1'b0}}, drain_seg_reg, 8'd0};
    assign header_addr = base + {8'd0, drain_plane_reg ? header_chroma_offset :
        header_luma_offset} + {8'd0, drain_header_row_reg} +
        {{(`LV_ADDR_W - SEG_W - 4) {1'b0}}, drain_seg_reg[SEG_W-1:1], 5'd0};

    // Tile read and byte append
    wire [TILE_BITS-1:0] read_tile = store_rd_data[TILE_BITS-1:0];
    wire [HDR_W-1:0] read_header = store_rd_data[TILE_BITS+:HDR_W];
    wire [SIZE_W-1:0] read_size = store_rd_data[TILE_BITS+HDR_W+:SIZE_W];
    wire last_column = ({1'b0, drain_column_reg} + 3'd1 == drain_tiles_reg);
    wire [ACC_W-1:0] appended = acc_reg | ({{DW{1'b0}}, read_tile} << {fill_reg[4:0], 3'd0});
    wire [7:0] fill_after = {3'd0, fill_reg[4:0]} + {1'b0, read_size};
    wire emit_full = (fill_reg >= 7'd32);
    wire emit_last = (beats_left_reg == 4'd1);

    // Strobes of the final partial beat
    wire [SW-1:0] last_strobe = (fill_reg[4:0] == 5'd0) ? {SW{1'b1}} :
        ~({SW{1'b1}} << fill_reg[4:0]);
    wire [SW/2-1:0] header_bytes = (drain_tiles_reg == 3'd4) ? 16'hFFFF :
        (drain_tiles_reg == 3'd3) ? 16'h0FFF : (drain_tiles_reg == 3'd2) ? 16'h00FF : 16'h000F;
    wire [SW-1:0] header_strobe = drain_seg_reg[0] ? {header_bytes, {(SW / 2) {1'b0}}} :
        {{(SW / 2) {1'b0}}, header_bytes};
    wire [DW-1:0] header_data = drain_seg_reg[0] ? {headers_reg, {(DW / 2) {1'b0}}} :
        {{(DW / 2) {1'b0}}, headers_reg};

    assign store_rd_en   = (drain_state_reg == D_READ);
    assign store_rd_addr = {drain_entry_reg, drain_column_reg};

    wire emit_needed = emit_full || (last_column && fill_reg != 7'd0);
    wire emit_step = (drain_state_reg == D_EMIT) && wdata_ready && emit_needed;
    wire header_step = (drain_state_reg == D_HEADER) && wdata_ready && aw_ready;

    assign aw_push = ((drain_state_reg == D_ISSUE) && aw_ready && acct_ready) || header_step;
    assign aw_data = (drain_state_reg == D_HEADER) ? {3'd0, header_addr} :
        {data_beats[2:0] - 3'd1, data_addr};
    assign w_push = emit_step || header_step;
    assign w_data = header_step ? {1'b1, header_strobe, header_data} :
        {emit_last, emit_last ? last_strobe : {SW{1'b1}}, acc_reg[DW-1:0]};

    always @(*) begin
        release_valid = header_step;
        release_entry = drain_entry_reg;
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            drain_state_reg <= D_IDLE;
        end else begin
            case (drain_state_reg)
                D_IDLE: begin
                    if (ready_valid) begin
                        drain_state_reg <= D_ADDR;
                    end
                end
                D_ADDR:   drain_state_reg <= D_ISSUE;
                D_ISSUE: begin
                    if (aw_ready && acct_ready) begin
                        drain_state_reg <= D_READ;
                    end
                end
                D_READ:   drain_state_reg <= D_APPEND;
                D_APPEND: drain_state_reg <= D_EMIT;
                D_EMIT: begin
                    if (!emit_needed) begin
                        drain_state_reg <= last_column ? D_HEADER : D_READ;
                    end
                end
                D_HEADER: begin
                    if (header_step) begin
                        drain_state_reg <= D_IDLE;
                    end
                end
                default:  drain_state_reg <= D_IDLE;
            endcase
        end
    end

    always @(posedge clk) begin
        case (drain_state_reg)
            D_ISSUE: begin
                drain_column_reg <= 2'd0;
                acc_reg          <= {ACC_W{1'b0}};
                fill_reg         <= 7'd0;
                beats_left_reg   <= data_beats;
            end
            D_APPEND: begin
                acc_reg <= appended;
                fill_reg <= fill_after[6:0];
                headers_reg[HDR_W*drain_column_reg+:HDR_W] <= read_header;
            end
            D_EMIT: begin
                if (emit_step) begin
                    acc_reg        <= acc_reg >> DW;
                    fill_reg       <= emit_full ? fill_reg - 7'd32 : 7'd0;
                    beats_left_reg <= beats_left_reg - 4'd1;
                end else if (!emit_needed) begin
                    drain_column_reg <= drain_column_reg + 2'd1;
                end
            end
            default: begin
            end
        endcase
    end

    // ------------------------------------------------------------------------
    // Channel queues
    // ------------------------------------------------------------------------
    localparam ACCT_W = 1 + `LV_TROW_W + 3;

    wire [`LV_ADDR_W+2:0] aw_head;
    wire [       DW+SW:0] w_head;
    wire                  w_valid;
    wire [    ACCT_W-1:0] acct_head;
    wire                  acct_valid;
    wire                  acct_pop;

    lv_fifo #(
        .WIDTH(`LV_ADDR_W + 3),
        .DEPTH(4)
    ) u_aw (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(aw_push),
        .s_ready(aw_ready),
        .s_data (aw_data),
        .m_valid(m_rc_awvalid),
        .m_ready(m_rc_awready),
        .m_data (aw_head),
        .count  (aw_count)
    );

    lv_fifo #(
        .WIDTH(DW + SW + 1),
        .DEPTH(8)
    ) u_wdata (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(w_push),
        .s_ready(wdata_ready),
        .s_data (w_data),
        .m_valid(w_valid),
        .m_ready(m_rc_wready),
        .m_data (w_head),
        .count  (wdata_count)
    );

    // Two responses per segment: the data burst, then the header beat
    lv_fifo #(
        .WIDTH(ACCT_W),
        .DEPTH(16)
    ) u_acct (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid((drain_state_reg == D_ISSUE) && aw_ready && acct_ready),
        .s_ready(acct_ready),
        .s_data ({drain_plane_reg, drain_row_reg, drain_tiles_reg}),
        .m_valid(acct_valid),
        .m_ready(acct_pop),
        .m_data (acct_head),
        .count  (acct_count)
    );

    assign m_rc_awaddr = aw_head[`LV_ADDR_W-1:0];
    assign m_rc_awlen  = aw_head[`LV_ADDR_W+:3];
    assign m_rc_awid   = {`LV_MEM_LID_W{1'b0}};
    assign m_rc_wvalid = w_valid;
    assign m_rc_wdata  = w_head[DW-1:0];
    assign m_rc_wstrb  = w_head[DW+:SW];
    assign m_rc_wlast  = w_head[DW+SW];

    reg second_reg;
    reg axi_error_reg;

    assign m_rc_bready = acct_valid;
    assign acct_pop    = acct_valid && m_rc_bvalid && second_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            second_reg    <= 1'b0;
            axi_error_reg <= 1'b0;
        end else begin
            if (m_rc_bvalid && m_rc_bready) begin
                second_reg <= !second_reg;
            end
            if (start) begin
                axi_error_reg <= 1'b0;
            end else if (m_rc_bvalid && m_rc_bready && m_rc_bresp != `LV_RESP_OKAY) begin
                axi_error_reg <= 1'b1;
            end
        end
    end

    assign done_valid = acct_pop;
    assign done_plane = acct_head[ACCT_W-1];
    assign done_row   = acct_head[3+:`LV_TROW_W];
    assign done_tiles = acct_head[2:0];
    assign axi_error  = axi_error_reg;

    reg any_busy;

    always @(*) begin
        any_busy = 1'b0;
        for (i = 0; i < ENTRIES; i = i + 1) begin
            any_busy = any_busy || busy_reg[i];
        end
    end

    assign idle = !any_busy && pipe_empty && !ready_valid && (drain_state_reg == D_IDLE) &&
        !acct_valid && !w_valid && !m_rc_awvalid;

    // verilator lint_off UNUSEDSIGNAL
    wire unused = &{1'b0, coded_k[0], coded_k[1], coded_valid_b, ready_in_ready, m_rc_bid,
        fill_after[7], data_beats[3], ready_count, aw_count, wdata_count, acct_count};
    // verilator lint_on UNUSEDSIGNAL
endmodule
