// ============================================================================
// lv_rc_decomp.v : reference tile reads from the compressed copy
// ============================================================================
`include "lv_defs.vh"

module lv_rc_decomp (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      rc_enable,
    // Engine picture start
    input  wire                      start_valid,
    input  wire [     `LV_MBX_W-1:0] start_width_mbs,
    input  wire [     `LV_MBY_W-1:0] start_height_mbs,
    // Reference table writes of the engine
    input  wire                      ref_wr_valid,
    input  wire [     `LV_DPB_W-1:0] ref_wr_index,
    input  wire [    `LV_ADDR_W-1:0] ref_wr_base,
    input  wire                      ref_wr_present,
    input  wire                      ref_wr_compressed,
    // Tile reads from the engine
    input  wire                      s_ref_arvalid,
    output wire                      s_ref_arready,
    input  wire [    `LV_ADDR_W-1:0] s_ref_araddr,
    input  wire [ `LV_MEM_LEN_W-1:0] s_ref_arlen,
    input  wire [  `LV_REF_ID_W-1:0] s_ref_arid,
    input  wire [      `LV_RT_W-1:0] s_ref_artile,
    output wire                      s_ref_rvalid,
    input  wire                      s_ref_rready,
    output wire                      s_ref_rlast,
    output wire [    `LV_MEM_DW-1:0] s_ref_rdata,
    output wire [    `LV_RESP_W-1:0] s_ref_rresp,
    output wire [  `LV_REF_ID_W-1:0] s_ref_rid,
    // L2 port
    output wire                      m_l2_arvalid,
    input  wire                      m_l2_arready,
    output wire [    `LV_ADDR_W-1:0] m_l2_araddr,
    output wire [ `LV_MEM_LEN_W-1:0] m_l2_arlen,
    output wire [ `LV_MEM_LID_W-1:0] m_l2_arid,
    output wire [`LV_L2_SECTORS-1:0] m_l2_arfill,
    input  wire                      m_l2_rvalid,
    output wire                      m_l2_rready,
    input  wire                      m_l2_rlast,
    input  wire [    `LV_MEM_DW-1:0] m_l2_rdata,
    input  wire [    `LV_RESP_W-1:0] m_l2_rresp,
    input  wire [ `LV_MEM_LID_W-1:0] m_l2_rid,
    // Pulse: a bad tile was returned as gray
    output wire                      decomp_error
);
    integer i;

    localparam DW = `LV_MEM_DW;
    localparam TILE_BITS = 8 * `LV_TILE_BYTES;
    localparam ROW_BITS = `LV_CMP_ROW_MAX_BITS;
    localparam ENTRIES = 1 << `LV_DPB_W;
    localparam DECODERS = 4;
    localparam HC = 16;
    localparam HC_W = 4;
    localparam USERS_W = 5;
    localparam DATA_DEPTH = 64;
    localparam DATA_ADDR_W = 6;
    localparam HALF_W = DW / 2;
    localparam ID_W = `LV_REF_ID_W;
    // Raw tile reads ask the L2 for the missing sectors of their whole block,
    // compressed reads for their own sectors only
    localparam ID_HEADER = 2'd0;
    localparam ID_DATA = 2'd1;
    localparam ID_RAW = 2'd1 | (2'd1 << `LV_L2_LID_WHOLE);

    // ------------------------------------------------------------------------
    // Reference table copy and picture layout
    // ------------------------------------------------------------------------
    reg [`LV_ADDR_W-1:0] ref_base_reg      [0:ENTRIES-1];
    reg                  ref_present_reg   [0:ENTRIES-1];
    reg                  ref_compressed_reg[0:ENTRIES-1];

    always @(posedge clk) begin
        if (!rst_n) begin
            for (i = 0; i < ENTRIES; i = i + 1) begin
                ref_present_reg[i]    <= 1'b0;
                ref_compressed_reg[i] <= 1'b0;
            end
        end else if (ref_wr_valid) begin
            ref_present_reg[ref_wr_index]    <= ref_wr_present;
            ref_compressed_reg[ref_wr_index] <= ref_wr_compressed;
        end
    end

    always @(posedge clk) begin
        if (ref_wr_valid) begin
            ref_base_reg[ref_wr_index] <= ref_wr_base;
        end
    end

    wire        layout_valid;
    wire [15:0] tile_pitch;
    wire [11:0] header_pitch;
    wire [31:0] raw_chroma_offset;
    wire [31:0] comp_luma_offset;
    wire [31:0] comp_chroma_offset;
    wire [31:0] header_luma_offset;
    wire [31:0] header_chroma_offset;
    wire [31:0] motion_offset;
    wire [31:0] total_bytes;

    // The picture size is registered before the layout, which is timed from
    // flops. Reads wait while the start is in this register.
    reg                 start_reg;
    reg [`LV_MBX_W-1:0] width_reg;
    reg [`LV_MBY_W-1:0] height_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            start_reg <= 1'b0;
        end else begin
            start_reg <= start_valid;
        end
        if (start_valid) begin
            width_reg  <= start_width_mbs;
            height_reg <= start_height_mbs;
        end
    end

    lv_buf_layout u_layout (
        .clk                 (clk),
        .rst_n               (rst_n),
        .in_valid            (start_reg),
        .width_mbs           (width_reg),
        .height_mbs          (height_reg),
        .out_valid           (layout_valid),
        .tile_pitch          (tile_pitch),
        .header_pitch        (header_pitch),
        .raw_chroma_offset   (raw_chroma_offset),
        .comp_luma_offset    (comp_luma_offset),
        .comp_chroma_offset  (comp_chroma_offset),
        .header_luma_offset  (header_luma_offset),
        .header_chroma_offset(header_chroma_offset),
        .motion_offset       (motion_offset),
        .total_bytes         (total_bytes)
    );

    // ------------------------------------------------------------------------
    // Stage A: tile addresses from the entry base and the layout
    // ------------------------------------------------------------------------
    // Request: {id, coded slot, column in segment, header half, raw, header,
    // slot addresses}
    localparam REQ_W = 2 + ID_W + 1 + 2 + 1 + 3 * `LV_ADDR_W;

    wire                  req_ready;
    wire [           3:0] req_count;
    reg                   a1_valid_reg;
    reg                   a2_valid_reg;

    // Room in the request queue for the tiles in the two address stages
    assign s_ref_arready = layout_valid && !start_reg && (req_count <= 4'd5);

    wire take = s_ref_arvalid && s_ref_arready;
    wire [`LV_DPB_W-1:0] entry = s_ref_artile[`LV_RT_ENTRY];

    reg [`LV_ADDR_W-1:0] a1_base_reg;
    reg                  a1_compressed_reg;
    reg                  a1_plane_reg;
    reg [`LV_TROW_W-1:0] a1_row_reg;
    reg [ `LV_MBX_W-1:0] a1_x_reg;
    reg [      ID_W-1:0] a1_id_reg;

    // Tiles of the segment inside the picture, less one
    wire [`LV_MBX_W-1:0] segment_room = width_reg - {a1_x_reg[`LV_MBX_W-1:2], 2'd0};

    always @(posedge clk) begin
        if (take) begin
            a1_base_reg       <= ref_base_reg[entry];
            a1_compressed_reg <= rc_enable && ref_present_reg[entry] && ref_compressed_reg[entry];
            a1_plane_reg      <= s_ref_artile[`LV_RT_PLANE];
            a1_row_reg        <= s_ref_artile[`LV_RT_ROW];
            a1_x_reg          <= s_ref_artile[`LV_RT_X];
            a1_id_reg         <= s_ref_arid;
        end
    end

    reg [`LV_ADDR_W-1:0] a2_base_reg;
    reg                  a2_compressed_reg;
    reg                  a2_plane_reg;
    reg [ `LV_MBX_W-1:0] a2_x_reg;
    reg [      ID_W-1:0] a2_id_reg;
    reg [           1:0] a2_last_reg;
    reg [          31:0] a2_tile_row_reg;
    reg [          31:0] a2_header_row_reg;

    always @(posedge clk) begin
        a2_base_reg       <= a1_base_reg;
        a2_compressed_reg <= a1_compressed_reg;
        a2_plane_reg      <= a1_plane_reg;
        a2_x_reg          <= a1_x_reg;
        a2_id_reg         <= a1_id_reg;
        a2_last_reg       <= (segment_room > 9'd3) ? 2'd3 : segment_room[1:0] - 2'd1;
        a2_tile_row_reg   <= a1_row_reg * tile_pitch;
        a2_header_row_reg <= a1_row_reg * header_pitch;
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            a1_valid_reg <= 1'b0;
            a2_valid_reg <= 1'b0;
        end else begin
            a1_valid_reg <= take;
            a2_valid_reg <= a1_valid_reg;
        end
    end

    wire [`LV_ADDR_W-1:0] raw_addr = a2_base_reg +
        {8'd0, a2_plane_reg ? raw_chroma_offset : 32'd0} + {8'd0, a2_tile_row_reg} +
        {{(`LV_ADDR_W - `LV_MBX_W - 6) {1'b0}}, a2_x_reg, 6'd0};
    wire [`LV_ADDR_W-1:0] slot_addr = a2_base_reg +
        {8'd0, a2_plane_reg ? comp_chroma_offset : comp_luma_offset} + {8'd0, a2_tile_row_reg} +
        {{(`LV_ADDR_W - `LV_MBX_W - 6) {1'b0}}, a2_x_reg[`LV_MBX_W-1:2], 8'd0};
    wire [`LV_ADDR_W-1:0] header_addr = a2_base_reg +
        {8'd0, a2_plane_reg ? header_chroma_offset : header_luma_offset} +
        {8'd0, a2_header_row_reg} +
        {{(`LV_ADDR_W - `LV_MBX_W - 2) {1'b0}}, a2_x_reg[`LV_MBX_W-1:3], 5'd0};

    wire                  req_valid;
    wire                  req_pop;
    wire [     REQ_W-1:0] req_head;

    lv_fifo #(
        .WIDTH(REQ_W),
        .DEPTH(8)
    ) u_requests (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(a2_valid_reg),
        .s_ready(req_ready),
        .s_data ({a2_last_reg, a2_id_reg, a2_compressed_reg, a2_x_reg[1:0], a2_x_reg[2], raw_addr,
                  header_addr, slot_addr}),
        .m_valid(req_valid),
        .m_ready(req_pop),
        .m_data (req_head),
        .count  (req_count)
    );

    wire [`LV_ADDR_W-1:0] req_slot = req_head[0+:`LV_ADDR_W];
    wire [`LV_ADDR_W-1:0] req_header = req_head[`LV_ADDR_W+:`LV_ADDR_W];
    wire [`LV_ADDR_W-1:0] req_raw = req_head[2*`LV_ADDR_W+:`LV_ADDR_W];
    wire                  req_half = req_head[3*`LV_ADDR_W];
    wire [           1:0] req_column = req_head[3*`LV_ADDR_W+1+:2];
    wire                  req_compressed = req_head[3*`LV_ADDR_W+3];
    wire [      ID_W-1:0] req_id = req_head[3*`LV_ADDR_W+4+:ID_W];
    wire [           1:0] req_last = req_head[3*`LV_ADDR_W+4+ID_W+:2];

    // ------------------------------------------------------------------------
    // Stage B: header cache lookup and header reads of compressed tiles
    // ------------------------------------------------------------------------
    // Pending: {id, header entry, compressed, column, half, raw address, slot
    // address}
    localparam PEND_W = 2 + ID_W + HC_W + 1 + 2 + 1 + 2 * `LV_ADDR_W;
    localparam HTAG_W = `LV_ADDR_W - 5;

    wire pend_ready;
    wire pend_pop;
    wire header_ar;
    wire data_ar;

    // A header read waiting for the port keeps it, so its address stays put
    reg header_hold_reg;
    wire data_wants;

    // Header cache: whole header sectors, each the headers of two segments.
    // An entry is taken by its read and by every tile that found it, and is
    // replaced only once all of them have passed stage C, so a tile always
    // reads the headers it was matched with. Tags are dropped at a picture
    // start and at every table write, since the buffer behind an address may
    // then hold another picture.
    reg  [    HTAG_W-1:0] hc_tag_reg     [0:HC-1];
    reg  [        HC-1:0] hc_tag_valid_reg;
    reg  [        HC-1:0] hc_ready_reg;
    reg  [   USERS_W-1:0] hc_users_reg   [0:HC-1];
    reg  [        DW-1:0] hc_data_reg    [0:HC-1];
    reg  [`LV_RESP_W-1:0] hc_resp_reg    [0:HC-1];
    reg  [      HC_W-1:0] hc_next_reg;

    wire [        HC-1:0] hc_hit_vec;
    wire [        HC-1:0] hc_free_vec;

    genvar e;
    generate
        for (e = 0; e < HC; e = e + 1) begin : g_header_entry
            assign hc_hit_vec[e]  = hc_tag_valid_reg[e] && (hc_tag_reg[e] == req_header[`LV_ADDR_W-1:5]);
            assign hc_free_vec[e] = (hc_users_reg[e] == {USERS_W{1'b0}});
        end
    endgenerate

    // Matching entry
    reg [HC_W-1:0] hc_hit_index;

    always @(*) begin
        hc_hit_index = {HC_W{1'b0}};
        for (i = 0; i < HC; i = i + 1) begin
            if (hc_hit_vec[i]) begin
                hc_hit_index = i[HC_W-1:0];
            end
        end
    end

    // Victim: the first free entry from the replacement pointer on
    wire [2*HC-1:0] hc_free_twice = {hc_free_vec, hc_free_vec} >> hc_next_reg;
    reg  [  HC_W-1:0] hc_victim_step;
    reg               hc_victim_found;

    always @(*) begin
        hc_victim_step  = {HC_W{1'b0}};
        hc_victim_found = 1'b0;
        for (i = HC - 1; i >= 0; i = i - 1) begin
            if (hc_free_twice[i]) begin
                hc_victim_step  = i[HC_W-1:0];
                hc_victim_found = 1'b1;
            end
        end
    end

    wire [HC_W-1:0] hc_victim = hc_next_reg + hc_victim_step;
    wire            req_hit = req_compressed && (|hc_hit_vec);
    wire [HC_W-1:0] req_entry = req_hit ? hc_hit_index : hc_victim;

    assign header_ar = req_valid && req_compressed && !req_hit && pend_ready && hc_victim_found &&
        (header_hold_reg || !data_wants);
    assign req_pop = req_valid && pend_ready &&
        (!req_compressed || req_hit || (header_ar && m_l2_arready));

    wire header_issue = header_ar && m_l2_arready;

    always @(posedge clk) begin
        if (!rst_n) begin
            header_hold_reg <= 1'b0;
        end else begin
            header_hold_reg <= header_ar && !m_l2_arready;
        end
    end

    // Entries of the header reads in flight, which return in order
    wire            inflight_valid;
    wire [HC_W-1:0] inflight_entry;
    wire            inflight_in_ready;
    wire [HC_W:0]   inflight_count;
    wire            header_beat = m_l2_rvalid && m_l2_rid == ID_HEADER;

    lv_fifo #(
        .WIDTH(HC_W),
        .DEPTH(HC)
    ) u_header_entries (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(header_issue),
        .s_ready(inflight_in_ready),
        .s_data (hc_victim),
        .m_valid(inflight_valid),
        .m_ready(header_beat),
        .m_data (inflight_entry),
        .count  (inflight_count)
    );

    wire              pend_valid;
    wire [PEND_W-1:0] pend_head;
    wire [       4:0] pend_count;
    wire [  HC_W-1:0] pend_entry;
    wire              pend_compressed;

    // Users of each entry
    always @(posedge clk) begin
        for (i = 0; i < HC; i = i + 1) begin
            if (!rst_n) begin
                hc_users_reg[i] <= {USERS_W{1'b0}};
            end else begin
                hc_users_reg[i] <= hc_users_reg[i] +
                    {{(USERS_W - 1) {1'b0}}, req_pop && req_compressed && (req_entry == i[HC_W-1:0])} -
                    {{(USERS_W - 1) {1'b0}}, pend_pop && pend_compressed && (pend_entry == i[HC_W-1:0])};
            end
        end
    end

    // Tags, allocation and returning header beats
    always @(posedge clk) begin
        if (!rst_n) begin
            hc_tag_valid_reg <= {HC{1'b0}};
            hc_ready_reg     <= {HC{1'b0}};
            hc_next_reg      <= {HC_W{1'b0}};
        end else begin
            if (header_issue) begin
                hc_tag_valid_reg[hc_victim] <= 1'b1;
                hc_ready_reg[hc_victim]     <= 1'b0;
                hc_next_reg                 <= hc_victim + 1'b1;
            end
            if (header_beat) begin
                hc_ready_reg[inflight_entry] <= 1'b1;
                // A header that came back with an error is not kept
                if (m_l2_rresp != `LV_RESP_OKAY) begin
                    hc_tag_valid_reg[inflight_entry] <= 1'b0;
                end
            end
            if (start_valid || ref_wr_valid) begin
                hc_tag_valid_reg <= {HC{1'b0}};
            end
        end
        if (header_issue) begin
            hc_tag_reg[hc_victim] <= req_header[`LV_ADDR_W-1:5];
        end
        if (header_beat) begin
            hc_data_reg[inflight_entry] <= m_l2_rdata;
            hc_resp_reg[inflight_entry] <= m_l2_rresp;
        end
    end

    lv_fifo #(
        .WIDTH(PEND_W),
        .DEPTH(16)
    ) u_pending (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(req_pop),
        .s_ready(pend_ready),
        .s_data ({req_last, req_id, req_entry, req_compressed, req_column, req_half, req_raw,
                  req_slot}),
        .m_valid(pend_valid),
        .m_ready(pend_pop),
        .m_data (pend_head),
        .count  (pend_count)
    );

    // ------------------------------------------------------------------------
    // Data returns; space is reserved at the read
    // ------------------------------------------------------------------------
    wire                           data_valid;
    wire                           data_pop;
    wire [    DW+`LV_RESP_W-1:0] data_head;

    assign m_l2_rready = 1'b1;

    // Data beats in a RAM; the head word waits on the RAM output
    reg  [DATA_ADDR_W:0] data_write_reg;
    reg  [DATA_ADDR_W:0] data_read_reg;
    reg                  data_out_reg;
    wire                 data_push = m_l2_rvalid && (m_l2_rid == ID_DATA || m_l2_rid == ID_RAW);
    wire [DATA_ADDR_W:0] data_stored = data_write_reg - data_read_reg;
    wire                 data_read = (data_stored != {(DATA_ADDR_W + 1) {1'b0}}) &&
        (!data_out_reg || data_pop);

    lv_ram_tp #(
        .WIDTH(DW + `LV_RESP_W),
        .DEPTH(DATA_DEPTH)
    ) u_data_beats (
        .clk    (clk),
        .wr_en  (data_push),
        .wr_addr(data_write_reg[DATA_ADDR_W-1:0]),
        .wr_data({m_l2_rresp, m_l2_rdata}),
        .rd_en  (data_read),
        .rd_addr(data_read_reg[DATA_ADDR_W-1:0]),
        .rd_data(data_head)
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            data_write_reg <= {(DATA_ADDR_W + 1) {1'b0}};
            data_read_reg  <= {(DATA_ADDR_W + 1) {1'b0}};
            data_out_reg   <= 1'b0;
        end else begin
            if (data_push) begin
                data_write_reg <= data_write_reg + 1'b1;
            end
            if (data_read) begin
                data_read_reg <= data_read_reg + 1'b1;
                data_out_reg  <= 1'b1;
            end else if (data_pop) begin
                data_out_reg <= 1'b0;
            end
        end
    end

    assign data_valid = data_out_reg;

    // ------------------------------------------------------------------------
    // Stage C: header check, tile offset and data read
    // ------------------------------------------------------------------------
    wire [`LV_ADDR_W-1:0] pend_slot = pend_head[0+:`LV_ADDR_W];
    wire [`LV_ADDR_W-1:0] pend_raw = pend_head[`LV_ADDR_W+:`LV_ADDR_W];
    wire                  pend_half = pend_head[2*`LV_ADDR_W];
    wire [           1:0] pend_column = pend_head[2*`LV_ADDR_W+1+:2];
    assign pend_compressed = pend_head[2*`LV_ADDR_W+3];
    assign pend_entry = pend_head[2*`LV_ADDR_W+4+:HC_W];
    wire [      ID_W-1:0] pend_id = pend_head[2*`LV_ADDR_W+4+HC_W+:ID_W];
    wire [           1:0] pend_last = pend_head[2*`LV_ADDR_W+4+HC_W+ID_W+:2];

    // Headers of the tile's segment from its cache entry
    wire [    DW-1:0] header_sector = hc_data_reg[pend_entry];
    wire [HALF_W-1:0] segment_headers = pend_half ? header_sector[DW-1:HALF_W] :
        header_sector[HALF_W-1:0];
    wire              header_error = (hc_resp_reg[pend_entry] != `LV_RESP_OKAY);

    // Headers of the segment: each raw, coded or rejected, and its size
    wire [3:0] header_raw;
    wire [3:0] header_good;
    wire [27:0] header_size;

    genvar g;
    genvar b;
    generate
        for (g = 0; g < 4; g = g + 1) begin : g_header
            wire [31:0] header = segment_headers[32*g+:32];
            wire [3:0] in_range;
            wire [9:0] bits = {2'd0, header[7:0]} + {2'd0, header[15:8]} +
                {2'd0, header[23:16]} + {2'd0, header[31:24]};

            for (b = 0; b < 4; b = b + 1) begin : g_byte
                assign in_range[b] = (header[8*b+:8] >= `LV_CMP_ROW_MIN_BITS) &&
                    (header[8*b+:8] <= `LV_CMP_ROW_MAX_BITS);
            end

            assign header_raw[g]       = (header == 32'd0);
            assign header_good[g]      = header_raw[g] || (&in_range);
            assign header_size[7*g+:7] = header_raw[g] ? 7'd64 : bits[9:3] + {6'd0, |bits[2:0]};
        end
    endgenerate

    // A rejected header makes its own and every later tile of the segment bad
    wire [3:0] upto = (pend_column == 2'd0) ? 4'b0001 : (pend_column == 2'd1) ? 4'b0011 :
        (pend_column == 2'd2) ? 4'b0111 : 4'b1111;
    wire header_bad = |(upto & ~header_good);
    wire [8:0] tile_offset = ((pend_column > 2'd0) ? {2'd0, header_size[6:0]} : 9'd0) +
        ((pend_column > 2'd1) ? {2'd0, header_size[13:7]} : 9'd0) +
        ((pend_column > 2'd2) ? {2'd0, header_size[20:14]} : 9'd0);
    wire [6:0] own_size = header_size[7*pend_column+:7];
    wire [31:0] own_header = segment_headers[32*pend_column+:32];
    wire [8:0] tile_end = tile_offset + {2'd0, own_size} - 9'd1;
    wire [2:0] first_sector = tile_offset[7:5];
    wire [2:0] sector_span = tile_end[7:5] - first_sector;
    wire [1:0] sector_count = sector_span[1:0] + 2'd1;


    // Outcome of the pending tile
    wire c_gray = pend_compressed && (header_error || header_bad);
    wire [1:0] c_beats = !pend_compressed ? 2'd2 : c_gray ? 2'd0 : sector_count;
    // Slots are 256-byte aligned, so the sector is placed rather than added
    wire [`LV_ADDR_W-1:0] c_addr = !pend_compressed ? pend_raw :
        {pend_slot[`LV_ADDR_W-1:8], first_sector, 5'd0};
    wire c_coded = pend_compressed && !header_raw[pend_column];
    wire [4:0] c_skip = pend_compressed ? tile_offset[4:0] : 5'd0;

    // Assembly: {id, header error, gray, coded, beats, skip, lengths}
    localparam ASM_W = ID_W + 1 + 1 + 1 + 2 + 5 + 32;

    // The outcome is registered before the data read is issued, so the
    // header checks and offset sums stay off the L2 port.
    reg                  issue_valid_reg;
    reg [`LV_ADDR_W-1:0] issue_addr_reg;
    reg [           1:0] issue_beats_reg;
    reg                  issue_raw_reg;
    reg [          27:0] issue_sizes_reg;
    reg [           1:0] issue_last_reg;
    reg [     ASM_W-1:0] issue_asm_reg;

    // Data space for the beats of the reads in flight
    reg  [6:0] data_reserved_reg;
    wire       data_room = (data_reserved_reg + {5'd0, issue_beats_reg} <= DATA_DEPTH[6:0]);

    wire       asm_in_ready;
    wire       issue_none = (issue_beats_reg == 2'd0);
    wire       issue_done = issue_valid_reg && asm_in_ready &&
        (issue_none || (data_ar && m_l2_arready));
    wire       issue_free = !issue_valid_reg || issue_done;
    wire       pend_ok = pend_valid && (!pend_compressed || hc_ready_reg[pend_entry]);

    assign data_wants = issue_valid_reg && !issue_none && data_room && asm_in_ready;
    assign data_ar    = data_wants && !header_hold_reg;
    assign pend_pop   = pend_ok && issue_free;

    always @(posedge clk) begin
        if (!rst_n) begin
            issue_valid_reg <= 1'b0;
        end else if (pend_pop) begin
            issue_valid_reg <= 1'b1;
        end else if (issue_done) begin
            issue_valid_reg <= 1'b0;
        end
        if (pend_pop) begin
            issue_addr_reg  <= c_addr;
            issue_beats_reg <= c_beats;
            issue_raw_reg   <= !pend_compressed;
            issue_sizes_reg <= header_size;
            issue_last_reg  <= pend_last;
            issue_asm_reg   <= {pend_id, pend_compressed && header_error, c_gray, c_coded, c_beats,
                                c_skip, own_header};
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            data_reserved_reg <= 7'd0;
        end else begin
            data_reserved_reg <= data_reserved_reg +
                ((data_ar && m_l2_arready) ? {5'd0, issue_beats_reg} : 7'd0) - {6'd0, data_pop};
        end
    end

    // A data miss in the L2 also fetches every sector that the segment's
    // tiles inside the picture use, so the other tiles of the segment find
    // theirs. The sum is formed from the issue registers, off the header
    // check path.
    wire [9:0] segment_bytes = {3'd0, issue_sizes_reg[6:0]} +
        ((issue_last_reg > 2'd0) ? {3'd0, issue_sizes_reg[13:7]} : 10'd0) +
        ((issue_last_reg > 2'd1) ? {3'd0, issue_sizes_reg[20:14]} : 10'd0) +
        ((issue_last_reg > 2'd2) ? {3'd0, issue_sizes_reg[27:21]} : 10'd0);
    wire [2:0] segment_last = (segment_bytes[9:8] != 2'd0) ? 3'd7 :
        segment_bytes[7:5] - {2'd0, segment_bytes[4:0] == 5'd0};
    wire [7:0] segment_fill = 8'hFF >> (3'd7 - segment_last);

    assign m_l2_arvalid = data_ar || header_ar;
    assign m_l2_araddr  = data_ar ? issue_addr_reg : req_header;
    assign m_l2_arlen   = data_ar ? {1'b0, issue_beats_reg - 2'd1} : 3'd0;
    assign m_l2_arid    = !data_ar ? ID_HEADER : issue_raw_reg ? ID_RAW : ID_DATA;
    assign m_l2_arfill  = (data_ar && !issue_raw_reg) ? segment_fill : 8'h00;

    wire              asm_valid;
    wire [       4:0] asm_count;
    wire              asm_pop;
    wire [ASM_W-1:0] asm_head;

    lv_fifo #(
        .WIDTH(ASM_W),
        .DEPTH(16)
    ) u_assembly (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(issue_done),
        .s_ready(asm_in_ready),
        .s_data (issue_asm_reg),
        .m_valid(asm_valid),
        .m_ready(asm_pop),
        .m_data (asm_head),
        .count  (asm_count)
    );

    // ------------------------------------------------------------------------
    // Stage D: tile bytes from their sectors
    // ------------------------------------------------------------------------
    wire [31:0] asm_lengths = asm_head[31:0];
    wire [ 4:0] asm_skip = asm_head[36:32];
    wire [ 1:0] asm_beats = asm_head[38:37];
    wire        asm_coded = asm_head[39];
    wire        asm_gray = asm_head[40];
    wire        asm_header_error = asm_head[41];
    wire [ID_W-1:0] asm_id = asm_head[42+:ID_W];

    // The beats before the last wait here. The last goes straight into the
    // tile register, so a tile of n beats takes n cycles.
    reg  [     1:0] got_reg;
    reg  [2*DW-1:0] sectors_reg;
    reg             read_error_reg;
    reg  [3*DW-1:0] gathered;

    wire tile_free;
    wire no_beats = (asm_beats == 2'd0);
    wire last_beat = (got_reg == asm_beats - 2'd1);
    wire beat_error = (data_head[DW+:`LV_RESP_W] != `LV_RESP_OKAY);

    assign data_pop = asm_valid && !no_beats && data_valid && (!last_beat || tile_free);
    assign asm_pop  = asm_valid && tile_free && (no_beats || (data_valid && last_beat));

    always @(posedge clk) begin
        if (!rst_n) begin
            got_reg        <= 2'd0;
            read_error_reg <= 1'b0;
        end else if (asm_pop) begin
            got_reg        <= 2'd0;
            read_error_reg <= 1'b0;
        end else if (data_pop) begin
            got_reg <= got_reg + 2'd1;
            if (beat_error) begin
                read_error_reg <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (data_pop && !last_beat) begin
            sectors_reg[DW*got_reg[0]+:DW] <= data_head[DW-1:0];
        end
    end

    always @(*) begin
        gathered = {{DW{1'b0}}, sectors_reg};
        if (!no_beats) begin
            gathered[DW*got_reg+:DW] = data_head[DW-1:0];
        end
    end

    // verilator lint_off UNUSEDSIGNAL
    wire [3*DW-1:0] aligned = gathered >> {asm_skip, 3'd0};
    // verilator lint_on UNUSEDSIGNAL

    wire read_error = asm_header_error || read_error_reg || (!no_beats && beat_error);
    wire [TILE_BITS-1:0] plain_bytes = read_error ? {TILE_BITS{1'b0}} :
        asm_gray ? {(TILE_BITS / 8) {`LV_CMP_GRAY}} : aligned[TILE_BITS-1:0];

    // ------------------------------------------------------------------------
    // Tile register: the tile with its row starts
    // ------------------------------------------------------------------------
    reg                 tile_valid_reg;
    reg [TILE_BITS-1:0] tile_bytes_reg;
    reg                 tile_coded_reg;
    reg [         31:0] tile_lengths_reg;
    reg [          9:0] tile_row1_reg;
    reg [          9:0] tile_row2_reg;
    reg [          9:0] tile_row3_reg;
    reg [     ID_W-1:0] tile_id_reg;
    reg                 tile_error_reg;
    reg                 tile_gray_reg;

    wire tile_ready;
    wire tile_move = tile_valid_reg && tile_ready;

    assign tile_free = !tile_valid_reg || tile_move;

    always @(posedge clk) begin
        if (!rst_n) begin
            tile_valid_reg <= 1'b0;
        end else if (asm_pop) begin
            tile_valid_reg <= 1'b1;
        end else if (tile_move) begin
            tile_valid_reg <= 1'b0;
        end
        if (asm_pop) begin
            tile_bytes_reg   <= plain_bytes;
            tile_coded_reg   <= asm_coded && !asm_gray && !read_error;
            tile_lengths_reg <= asm_lengths;
            tile_row1_reg    <= {2'd0, asm_lengths[7:0]};
            tile_row2_reg    <= {2'd0, asm_lengths[7:0]} + {2'd0, asm_lengths[15:8]};
            tile_row3_reg    <= {2'd0, asm_lengths[7:0]} + {2'd0, asm_lengths[15:8]} +
                {2'd0, asm_lengths[23:16]};
            tile_id_reg      <= asm_id;
            tile_error_reg   <= read_error;
            tile_gray_reg    <= asm_gray && !read_error;
        end
    end

    // Coded bits first byte first, then each row at the sum of the lengths
    // before it
    reg [TILE_BITS-1:0] tile_bits;

    always @(*) begin
        for (i = 0; i < TILE_BITS / 8; i = i + 1) begin
            tile_bits[TILE_BITS-1-8*i-:8] = tile_bytes_reg[8*i+:8];
        end
    end

    // verilator lint_off UNUSEDSIGNAL
    wire [TILE_BITS-1:0] row1_bits = tile_bits << tile_row1_reg;
    wire [TILE_BITS-1:0] row2_bits = tile_bits << tile_row2_reg;
    wire [TILE_BITS-1:0] row3_bits = tile_bits << tile_row3_reg;
    // verilator lint_on UNUSEDSIGNAL
    wire [4*ROW_BITS-1:0] windows = {row3_bits[TILE_BITS-1-:ROW_BITS],
        row2_bits[TILE_BITS-1-:ROW_BITS], row1_bits[TILE_BITS-1-:ROW_BITS],
        tile_bits[TILE_BITS-1-:ROW_BITS]};

    // ------------------------------------------------------------------------
    // Stage E: tile decoders taken in turn, so tiles leave in order
    // ------------------------------------------------------------------------
    reg  [                     1:0] in_turn_reg;
    reg  [                     1:0] out_turn_reg;
    // Beside each tile: {read ID, read error, gray}
    localparam SIDE_W = ID_W + 2;

    wire [DECODERS*SIDE_W-1:0] dec_side;
    wire [          DECODERS-1:0] dec_ready;
    wire [          DECODERS-1:0] dec_valid;
    wire [          DECODERS-1:0] dec_bad;
    wire [DECODERS*TILE_BITS-1:0] dec_bytes;
    reg                             beat_reg;

    assign tile_ready = dec_ready[in_turn_reg];

    wire out_valid = dec_valid[out_turn_reg];
    wire out_last = beat_reg;
    wire out_take = out_valid && s_ref_rready;

    generate
        for (g = 0; g < DECODERS; g = g + 1) begin : g_decoder
            lv_rc_tile_dec #(
                .SIDE_W(SIDE_W)
            ) u_tile (
                .clk      (clk),
                .rst_n    (rst_n),
                .s_valid  (tile_move && in_turn_reg == g),
                .s_ready  (dec_ready[g]),
                .s_coded  (tile_coded_reg),
                .s_windows(windows),
                .s_lengths(tile_lengths_reg),
                .s_bytes  (tile_bytes_reg),
                .s_side   ({tile_id_reg, tile_error_reg, tile_gray_reg}),
                .m_valid  (dec_valid[g]),
                .m_ready  (out_take && out_last && out_turn_reg == g),
                .m_bytes  (dec_bytes[TILE_BITS*g+:TILE_BITS]),
                .m_bad    (dec_bad[g]),
                .m_side   (dec_side[SIDE_W*g+:SIDE_W])
            );
        end
    endgenerate

    always @(posedge clk) begin
        if (!rst_n) begin
            in_turn_reg  <= 2'd0;
            out_turn_reg <= 2'd0;
            beat_reg     <= 1'b0;
        end else begin
            if (tile_move) begin
                in_turn_reg <= in_turn_reg + 2'd1;
            end
            if (out_take) begin
                beat_reg <= !beat_reg;
                if (out_last) begin
                    out_turn_reg <= out_turn_reg + 2'd1;
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Output: two beats a tile, gray for a bad tile
    // ------------------------------------------------------------------------
    wire [TILE_BITS-1:0] out_tile = dec_bytes[TILE_BITS*out_turn_reg+:TILE_BITS];
    wire [SIDE_W-1:0] out_side = dec_side[SIDE_W*out_turn_reg+:SIDE_W];
    wire out_error = out_side[1];
    wire out_bad = dec_bad[out_turn_reg] || out_side[0];
    wire [TILE_BITS-1:0] out_bytes = dec_bad[out_turn_reg] ?
        {(TILE_BITS / 8) {`LV_CMP_GRAY}} : out_tile;

    assign s_ref_rvalid = out_valid;
    assign s_ref_rlast  = out_last;
    assign s_ref_rdata  = out_last ? out_bytes[TILE_BITS-1:DW] : out_bytes[DW-1:0];
    assign s_ref_rresp  = out_error ? `LV_RESP_SLVERR : `LV_RESP_OKAY;
    assign s_ref_rid    = out_side[2+:ID_W];

    assign decomp_error = out_take && out_last && out_bad && !out_error;

    // verilator lint_off UNUSEDSIGNAL
    wire unused = &{1'b0, s_ref_araddr, s_ref_arlen, m_l2_rlast, motion_offset, total_bytes,
        pend_count, req_ready, inflight_valid, inflight_in_ready, inflight_count, pend_slot[7:0],
        tile_end[8], tile_end[4:0], sector_span[2], asm_count};
    // verilator lint_on UNUSEDSIGNAL
endmodule
