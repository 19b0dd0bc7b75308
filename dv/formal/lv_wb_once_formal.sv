// ============================================================================
// lv_wb_once_formal.sv : write-back writes each buffer byte at most once
// ============================================================================
`include "lv_defs.vh"

// ============================================================================
// Writes of one port that cover the watched byte
// ============================================================================
// Data may lead its address by whole bursts, so the watched lane of each beat
// sent before its address is kept until that address is taken.
module lv_wb_once_port (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [   `LV_ADDR_W-1:0] watch_addr,
    input  wire                     m_awvalid,
    input  wire                     m_awready,
    input  wire [   `LV_ADDR_W-1:0] m_awaddr,
    input  wire [`LV_MEM_LEN_W-1:0] m_awlen,
    input  wire                     m_wvalid,
    input  wire                     m_wready,
    input  wire [   `LV_MEM_SW-1:0] m_wstrb,
    input  wire                     m_wlast,
    input  wire                     m_bvalid,
    input  wire                     m_bready,
    output wire                     b_allowed,
    output wire [              1:0] hits
);
    localparam RING = 8;
    localparam RING_W = 3;
    localparam COUNT_W = 7;

    wire               aw_take = m_awvalid && m_awready;
    wire               w_take = m_wvalid && m_wready;
    wire               b_take = m_bvalid && m_bready;

    // ------------------------------------------------------------------------
    // Burst counts: addresses, complete data and responses
    // ------------------------------------------------------------------------
    reg  [COUNT_W-1:0] aw_count_reg;
    reg  [COUNT_W-1:0] w_count_reg;
    reg  [COUNT_W-1:0] b_count_reg;
    reg  [        2:0] w_beat_reg;

    wire [COUNT_W-1:0] aw_lead = aw_count_reg - w_count_reg;
    wire [COUNT_W-1:0] w_lead = w_count_reg - aw_count_reg;
    wire               address_known = aw_lead != {COUNT_W{1'b0}} && !aw_lead[COUNT_W-1];
    wire               data_ahead = w_lead != {COUNT_W{1'b0}} && !w_lead[COUNT_W-1];
    wire [ RING_W-1:0] aw_slot = aw_count_reg[RING_W-1:0];
    wire [ RING_W-1:0] w_slot = w_count_reg[RING_W-1:0];

    assign b_allowed = aw_count_reg != b_count_reg && w_count_reg != b_count_reg;

    // ------------------------------------------------------------------------
    // Watched beat of a burst
    // ------------------------------------------------------------------------
    wire [`LV_ADDR_W-1:0] watch_beat = {watch_addr[`LV_ADDR_W-1:5], 5'd0};
    wire [`LV_ADDR_W-1:0] distance = watch_beat - m_awaddr;
    wire aw_covers = distance[`LV_ADDR_W-1:8] == 0 && distance[7:5] <= m_awlen;
    wire [2:0] aw_index = distance[7:5];
    wire lane = m_wstrb[watch_addr[4:0]];

    // Address side per burst, and the lanes and beats of data sent before it
    reg covers_reg[0:RING-1];
    reg [2:0] index_reg[0:RING-1];
    reg [2:0] length_reg[0:RING-1];
    reg [7:0] early_reg[0:RING-1];
    reg [3:0] sent_reg[0:RING-1];
    integer i;

    // ------------------------------------------------------------------------
    // Hits
    // ------------------------------------------------------------------------
    wire w_now_paired = aw_take && aw_count_reg == w_count_reg;
    wire                  hit_w = w_take && (address_known ? covers_reg[w_slot] &&
                                             index_reg[w_slot] == w_beat_reg && lane :
                                             w_now_paired && aw_covers &&
                                             aw_index == w_beat_reg && lane);
    wire                  hit_aw = aw_take && aw_covers && (data_ahead ||
                                                            aw_count_reg == w_count_reg) &&
        early_reg[aw_slot][aw_index];

    assign hits = {1'b0, hit_w} + {1'b0, hit_aw};

    always @(posedge clk) begin
        if (!rst_n) begin
            aw_count_reg <= {COUNT_W{1'b0}};
            w_count_reg  <= {COUNT_W{1'b0}};
            b_count_reg  <= {COUNT_W{1'b0}};
            w_beat_reg   <= 3'd0;
            for (i = 0; i < RING; i = i + 1) begin
                early_reg[i] <= 8'd0;
                sent_reg[i]  <= 4'd0;
            end
        end else begin
            if (aw_take) begin
                aw_count_reg        <= aw_count_reg + 1'b1;
                covers_reg[aw_slot] <= aw_covers;
                index_reg[aw_slot]  <= aw_index;
                length_reg[aw_slot] <= m_awlen;
                early_reg[aw_slot]  <= 8'd0;
                sent_reg[aw_slot]   <= 4'd0;
            end
            if (w_take) begin
                w_beat_reg <= m_wlast ? 3'd0 : w_beat_reg + 3'd1;
                if (m_wlast) begin
                    w_count_reg <= w_count_reg + 1'b1;
                end
                if (!address_known && !w_now_paired) begin
                    early_reg[w_slot][w_beat_reg] <= lane;
                    sent_reg[w_slot]              <= {1'b0, w_beat_reg} + 4'd1;
                end
            end
            if (b_take) begin
                b_count_reg <= b_count_reg + 1'b1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Port rules the pairing relies on, and the reach of its ring
    // ------------------------------------------------------------------------
    always @(*) begin
        if (rst_n) begin
            h_ring: assert (aw_lead < RING || w_lead < RING);
            if (m_awvalid) begin
                h_aligned: assert (m_awaddr[4:0] == 5'd0);
            end
            if (w_take && address_known) begin
                h_last: assert (m_wlast == (w_beat_reg == length_reg[w_slot]));
            end
            if (w_take && !address_known && w_now_paired) begin
                h_last_paired: assert (m_wlast == (w_beat_reg == m_awlen));
            end
            if (aw_take && aw_count_reg == w_count_reg) begin
                h_early_part: assert (w_beat_reg <= m_awlen);
            end
            if (aw_take && data_ahead) begin
                h_early_length: assert (sent_reg[aw_slot] == {1'b0, m_awlen} + 4'd1);
            end
        end
    end
endmodule

// ============================================================================
// Write-back harness
// ============================================================================
module lv_wb_once_formal (
    input wire clk,

    // Free stimulus
    input wire                    s_start_valid,
    input wire [  `LV_ADDR_W-1:0] s_start_base,
    input wire [   `LV_MBX_W-1:0] s_start_width_mbs,
    input wire [   `LV_MBY_W-1:0] s_start_height_mbs,
    input wire                    s_start_rc,
    input wire                    abort_request,
    input wire                    s_tile_valid,
    input wire                    s_tile_plane,
    input wire [   `LV_MBX_W-1:0] s_tile_x,
    input wire [  `LV_TROW_W-1:0] s_tile_row,
    input wire                    s_tile_half,
    input wire                    s_tile_last,
    input wire                    s_mrec_valid,
    input wire [`LV_MBADDR_W-1:0] s_mrec_mb_addr,
    input wire [             1:0] s_mrec_beat,
    input wire                    s_mrec_last,
    input wire                    m_wb_awready,
    input wire                    m_wb_wready,
    input wire                    m_wb_bvalid,
    input wire [  `LV_RESP_W-1:0] m_wb_bresp,
    input wire                    m_rc_awready,
    input wire                    m_rc_wready,
    input wire                    m_rc_bvalid,
    input wire [  `LV_RESP_W-1:0] m_rc_bresp,
    input wire                    m_done_ready,
    input wire [            14:0] watch_offset
);
    localparam MAX_WIDTH_MBS = 4;
    localparam MAX_HEIGHT_MBS = 3;
`ifdef LV_FORMAL_EDGE
    localparam HAS_RC = 0;
`else
    localparam HAS_RC = 1;
`endif

    // ------------------------------------------------------------------------
    // Reset in the first cycle only
    // ------------------------------------------------------------------------
    reg  init_reg = 1'b0;
    wire rst_n = init_reg;

    always @(posedge clk) init_reg <= 1'b1;

    // ------------------------------------------------------------------------
    // Unit under proof
    // ------------------------------------------------------------------------
    wire                     s_start_ready;
    wire                     s_tile_ready;
    wire                     s_mrec_ready;
    wire                     m_wb_awvalid;
    wire [   `LV_ADDR_W-1:0] m_wb_awaddr;
    wire [`LV_MEM_LEN_W-1:0] m_wb_awlen;
    wire [`LV_MEM_LID_W-1:0] m_wb_awid;
    wire                     m_wb_wvalid;
    wire [   `LV_MEM_DW-1:0] m_wb_wdata;
    wire [   `LV_MEM_SW-1:0] m_wb_wstrb;
    wire                     m_wb_wlast;
    wire                     m_wb_bready;
    wire                     m_rc_awvalid;
    wire [   `LV_ADDR_W-1:0] m_rc_awaddr;
    wire [`LV_MEM_LEN_W-1:0] m_rc_awlen;
    wire [`LV_MEM_LID_W-1:0] m_rc_awid;
    wire                     m_rc_wvalid;
    wire [   `LV_MEM_DW-1:0] m_rc_wdata;
    wire [   `LV_MEM_SW-1:0] m_rc_wstrb;
    wire                     m_rc_wlast;
    wire                     m_rc_bready;
    wire [   `LV_TROW_W-1:0] progress;
    wire                     fill_rows_valid;
    wire [    `LV_MBY_W-1:0] fill_first_row;
    wire                     stall_rc_write;
    wire                     mb_done;
    wire                     m_done_valid;
    wire [  `LV_FLAGS_W-1:0] m_done_flags;
    wire                     m_done_aborted;

    lv_writeback #(
        .HAS_RC(HAS_RC)
    ) u_dut (
        .clk               (clk),
        .rst_n             (rst_n),
        .s_start_valid     (s_start_valid),
        .s_start_ready     (s_start_ready),
        .s_start_base      (s_start_base),
        .s_start_width_mbs (s_start_width_mbs),
        .s_start_height_mbs(s_start_height_mbs),
        .s_start_rc        (s_start_rc),
        .abort_request     (abort_request),
        .s_tile_valid      (s_tile_valid),
        .s_tile_ready      (s_tile_ready),
        .s_tile_data       ({`LV_TILE_BEAT_W{1'b0}}),
        .s_tile_plane      (s_tile_plane),
        .s_tile_x          (s_tile_x),
        .s_tile_row        (s_tile_row),
        .s_tile_half       (s_tile_half),
        .s_tile_last       (s_tile_last),
        .s_mrec_valid      (s_mrec_valid),
        .s_mrec_ready      (s_mrec_ready),
        .s_mrec_data       ({`LV_MEM_DW{1'b0}}),
        .s_mrec_mb_addr    (s_mrec_mb_addr),
        .s_mrec_beat       (s_mrec_beat),
        .s_mrec_last       (s_mrec_last),
        .m_wb_awvalid      (m_wb_awvalid),
        .m_wb_awready      (m_wb_awready),
        .m_wb_awaddr       (m_wb_awaddr),
        .m_wb_awlen        (m_wb_awlen),
        .m_wb_awid         (m_wb_awid),
        .m_wb_wvalid       (m_wb_wvalid),
        .m_wb_wready       (m_wb_wready),
        .m_wb_wdata        (m_wb_wdata),
        .m_wb_wstrb        (m_wb_wstrb),
        .m_wb_wlast        (m_wb_wlast),
        .m_wb_bvalid       (m_wb_bvalid),
        .m_wb_bready       (m_wb_bready),
        .m_wb_bresp        (m_wb_bresp),
        .m_wb_bid          ({`LV_MEM_LID_W{1'b0}}),
        .m_rc_awvalid      (m_rc_awvalid),
        .m_rc_awready      (m_rc_awready),
        .m_rc_awaddr       (m_rc_awaddr),
        .m_rc_awlen        (m_rc_awlen),
        .m_rc_awid         (m_rc_awid),
        .m_rc_wvalid       (m_rc_wvalid),
        .m_rc_wready       (m_rc_wready),
        .m_rc_wdata        (m_rc_wdata),
        .m_rc_wstrb        (m_rc_wstrb),
        .m_rc_wlast        (m_rc_wlast),
        .m_rc_bvalid       (m_rc_bvalid),
        .m_rc_bready       (m_rc_bready),
        .m_rc_bresp        (m_rc_bresp),
        .m_rc_bid          ({`LV_MEM_LID_W{1'b0}}),
        .progress          (progress),
        .fill_rows_valid   (fill_rows_valid),
        .fill_first_row    (fill_first_row),
        .stall_rc_write    (stall_rc_write),
        .mb_done           (mb_done),
        .m_done_valid      (m_done_valid),
        .m_done_ready      (m_done_ready),
        .m_done_flags      (m_done_flags),
        .m_done_aborted    (m_done_aborted)
    );

    // ------------------------------------------------------------------------
    // One picture of 1 to 4 by 1 to 3 MBs at a 4,096-byte aligned base
    // ------------------------------------------------------------------------
    wire start_take = s_start_valid && s_start_ready;
    reg seen_reg = 1'b0;
    reg rc_reg;
    reg aborted_reg;
    reg [`LV_ADDR_W-1:0] base_reg;
    reg [`LV_MBX_W-1:0] width_reg;
    reg [`LV_MBY_W-1:0] height_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            seen_reg    <= 1'b0;
            aborted_reg <= 1'b0;
        end else begin
            if (start_take) begin
                seen_reg   <= 1'b1;
                rc_reg     <= s_start_rc;
                base_reg   <= s_start_base;
                width_reg  <= s_start_width_mbs;
                height_reg <= s_start_height_mbs;
            end
            if (seen_reg && abort_request) begin
                aborted_reg <= 1'b1;
            end
        end
    end

    always @(*) begin
        if (s_start_valid) begin
            assume (!seen_reg);
            assume (s_start_base[11:0] == 12'd0);
            assume (s_start_width_mbs >= 1 && s_start_width_mbs <= MAX_WIDTH_MBS);
            assume (s_start_height_mbs >= 1 && s_start_height_mbs <= MAX_HEIGHT_MBS);
`ifdef LV_FORMAL_COPY_OFF
            assume (!s_start_rc);
`endif
`ifdef LV_FORMAL_COPY_ON
            assume (s_start_rc);
`endif
        end
    end

    // ------------------------------------------------------------------------
    // Tiles as deblocking sends them
    // ------------------------------------------------------------------------
    // Each tile once, half 0 then half 1, and the tiles of one tile row in
    // column order from column 0, so a row's next tile is its count. The last
    // beat of the picture carries tile_last.
    reg [2:0] luma_tiles_reg[0:11];
    reg [2:0] chroma_tiles_reg[0:5];
    reg [6:0] tiles_reg;
    reg half_open_reg;
    reg half_plane_reg;
    reg [1:0] half_x_reg;
    reg [3:0] half_row_reg;
    wire tile_take = s_tile_valid && s_tile_ready;
    wire [2:0] row_tiles = s_tile_plane ? chroma_tiles_reg[s_tile_row[2:0]] :
        luma_tiles_reg[s_tile_row[3:0]];
    wire [6:0] picture_tiles = 7'd6 * width_reg[2:0] * height_reg[1:0];
    integer i;

    always @(posedge clk) begin
        if (!rst_n) begin
            tiles_reg     <= 7'd0;
            half_open_reg <= 1'b0;
            for (i = 0; i < 12; i = i + 1) begin
                luma_tiles_reg[i] <= 3'd0;
            end
            for (i = 0; i < 6; i = i + 1) begin
                chroma_tiles_reg[i] <= 3'd0;
            end
        end else if (tile_take) begin
            half_open_reg  <= !s_tile_half;
            half_plane_reg <= s_tile_plane;
            half_x_reg     <= s_tile_x[1:0];
            half_row_reg   <= s_tile_row[3:0];
            if (s_tile_half) begin
                tiles_reg <= tiles_reg + 7'd1;
                if (s_tile_plane) begin
                    chroma_tiles_reg[s_tile_row[2:0]] <= row_tiles + 3'd1;
                end else begin
                    luma_tiles_reg[s_tile_row[3:0]] <= row_tiles + 3'd1;
                end
            end
        end
    end

    always @(*) begin
        if (s_tile_valid) begin
            assume (seen_reg);
            assume (s_tile_plane ? s_tile_row < {height_reg, 1'b0} :
                    s_tile_row < {height_reg, 2'b00});
            assume (s_tile_x == {6'd0, row_tiles} && row_tiles < width_reg);
            assume (s_tile_half == half_open_reg);
            if (half_open_reg) begin
                assume (s_tile_plane == half_plane_reg && s_tile_x[1:0] == half_x_reg &&
                        s_tile_row[3:0] == half_row_reg);
            end
            assume (s_tile_last == (s_tile_half && tiles_reg + 7'd1 == picture_tiles));
        end
    end

    // ------------------------------------------------------------------------
    // Records as the MV unit sends them, in MB address order, beats 0 to 3
    // ------------------------------------------------------------------------
    reg [4:0] record_reg;
    reg [1:0] beat_reg;
    wire mrec_take = s_mrec_valid && s_mrec_ready;

    always @(posedge clk) begin
        if (!rst_n) begin
            record_reg <= 5'd0;
            beat_reg   <= 2'd0;
        end else if (mrec_take) begin
            beat_reg <= beat_reg + 2'd1;
            if (beat_reg == 2'd3) begin
                record_reg <= record_reg + 5'd1;
            end
        end
    end

    always @(*) begin
        if (s_mrec_valid) begin
            assume (seen_reg);
            assume (s_mrec_mb_addr == {12'd0, record_reg});
            assume (record_reg < width_reg[2:0] * height_reg[1:0]);
            assume (s_mrec_beat == beat_reg);
            assume (s_mrec_last == (beat_reg == 2'd3));
        end
    end

    // ------------------------------------------------------------------------
    // Offers held with their payload until taken, except into the fill
    // ------------------------------------------------------------------------
    reg tile_offer_reg;
    reg mrec_offer_reg;
    reg [`LV_MBX_W+`LV_TROW_W+3:0] tile_payload_reg;
    reg [`LV_MBADDR_W+2:0] mrec_payload_reg;
    reg wb_b_offer_reg;
    reg rc_b_offer_reg;
    reg [`LV_RESP_W-1:0] wb_bresp_reg;
    reg [`LV_RESP_W-1:0] rc_bresp_reg;
    wire [`LV_MBX_W+`LV_TROW_W+3:0] tile_payload = {
        s_tile_plane, s_tile_x, s_tile_row, s_tile_half, s_tile_last
    };
    wire [`LV_MBADDR_W+2:0] mrec_payload = {s_mrec_mb_addr, s_mrec_beat, s_mrec_last};

    always @(posedge clk) begin
        if (!rst_n) begin
            tile_offer_reg <= 1'b0;
            mrec_offer_reg <= 1'b0;
            wb_b_offer_reg <= 1'b0;
            rc_b_offer_reg <= 1'b0;
        end else begin
            tile_offer_reg   <= s_tile_valid && !s_tile_ready;
            mrec_offer_reg   <= s_mrec_valid && !s_mrec_ready;
            wb_b_offer_reg   <= m_wb_bvalid && !m_wb_bready;
            rc_b_offer_reg   <= m_rc_bvalid && !m_rc_bready;
            tile_payload_reg <= tile_payload;
            mrec_payload_reg <= mrec_payload;
            wb_bresp_reg     <= m_wb_bresp;
            rc_bresp_reg     <= m_rc_bresp;
        end
    end

    always @(*) begin
        if (tile_offer_reg && !aborted_reg) begin
            assume (s_tile_valid && tile_payload == tile_payload_reg);
        end
        if (mrec_offer_reg && !aborted_reg) begin
            assume (s_mrec_valid && mrec_payload == mrec_payload_reg);
        end
        if (wb_b_offer_reg) begin
            assume (m_wb_bvalid && m_wb_bresp == wb_bresp_reg);
        end
        if (rc_b_offer_reg) begin
            assume (m_rc_bvalid && m_rc_bresp == rc_bresp_reg);
        end
    end

    // ------------------------------------------------------------------------
    // Memory: a response only for a burst with its address and all its data
    // ------------------------------------------------------------------------
    reg [14:0] watch_offset_reg;
    wire [`LV_ADDR_W-1:0] watch_addr = base_reg + {25'd0, watch_offset_reg};
    wire wb_b_allowed;
    wire rc_b_allowed;
    wire [1:0] wb_hits;
    wire [1:0] rc_hits;

    always @(posedge clk) begin
        if (!init_reg) begin
            watch_offset_reg <= watch_offset;
        end
    end

    lv_wb_once_port u_wb_port (
        .clk       (clk),
        .rst_n     (rst_n),
        .watch_addr(watch_addr),
        .m_awvalid (m_wb_awvalid),
        .m_awready (m_wb_awready),
        .m_awaddr  (m_wb_awaddr),
        .m_awlen   (m_wb_awlen),
        .m_wvalid  (m_wb_wvalid),
        .m_wready  (m_wb_wready),
        .m_wstrb   (m_wb_wstrb),
        .m_wlast   (m_wb_wlast),
        .m_bvalid  (m_wb_bvalid),
        .m_bready  (m_wb_bready),
        .b_allowed (wb_b_allowed),
        .hits      (wb_hits)
    );

    lv_wb_once_port u_rc_port (
        .clk       (clk),
        .rst_n     (rst_n),
        .watch_addr(watch_addr),
        .m_awvalid (m_rc_awvalid),
        .m_awready (m_rc_awready),
        .m_awaddr  (m_rc_awaddr),
        .m_awlen   (m_rc_awlen),
        .m_wvalid  (m_rc_wvalid),
        .m_wready  (m_rc_wready),
        .m_wstrb   (m_rc_wstrb),
        .m_wlast   (m_rc_wlast),
        .m_bvalid  (m_rc_bvalid),
        .m_bready  (m_rc_bready),
        .b_allowed (rc_b_allowed),
        .hits      (rc_hits)
    );

    always @(*) begin
        if (m_wb_bvalid) begin
            assume (wb_b_allowed);
        end
        if (m_rc_bvalid) begin
            assume (rc_b_allowed);
        end
    end

`ifdef LV_FORMAL_SMALL
    // ------------------------------------------------------------------------
    // Short case: one MB, luma tile row 1 only, memory at full speed
    // ------------------------------------------------------------------------
    // A row written ahead of the rows below it is the case where a fill from
    // the rows done writes a tile again. Narrowing the run to it reaches the
    // fill that follows.
    always @(*) begin
        if (s_start_valid) begin
            assume (s_start_base == 40'h10000);
            assume (s_start_width_mbs == 9'd1 && s_start_height_mbs == 9'd1);
        end
        if (s_tile_valid) begin
            assume (!s_tile_plane && s_tile_row == 11'd1);
        end
        assume (!s_mrec_valid);
        assume (m_wb_awready && m_wb_wready && m_rc_awready && m_rc_wready);
        assume (m_wb_bvalid == wb_b_allowed && m_rc_bvalid == rc_b_allowed);
        assume (m_wb_bresp == 2'd0 && m_rc_bresp == 2'd0);
    end
`endif

    // ------------------------------------------------------------------------
    // F8: the watched byte written at most once
    // ------------------------------------------------------------------------
    reg written_reg;
    wire [2:0] hits = {1'b0, wb_hits} + {1'b0, rc_hits};

    always @(posedge clk) begin
        if (!rst_n) begin
            written_reg <= 1'b0;
        end else if (hits != 3'd0) begin
            written_reg <= 1'b1;
        end
    end

    always @(*) begin
        if (rst_n) begin
            f8_once: assert (hits == 3'd0 || !written_reg && hits == 3'd1);
            if (!seen_reg) begin
                f8_idle: assert (!m_wb_awvalid && !m_wb_wvalid && !m_rc_awvalid && !m_rc_wvalid);
            end
            f8_ids: assert (!m_wb_awvalid || m_wb_awid == 2'd0);
        end
    end

    // ------------------------------------------------------------------------
    // Reach: fill writes next to tiles written before the abort
    // ------------------------------------------------------------------------
    // Sections of a picture of up to 4 by 3 MBs: raw luma at 0, compressed
    // luma at 0x2000, one 256-byte row each. The second half of the first
    // tile not taken in a row, and a copy write of a row short of its width,
    // can only be written by the fill, because the stand-in compressor writes
    // complete segments only.
    wire done_take = m_done_valid && m_done_ready;
    wire [3:0] watch_row = watch_offset_reg[11:8];
    wire [1:0] watch_col = watch_offset_reg[7:6];
    wire in_raw_luma = watch_offset_reg[14:12] == 3'd0;
    wire in_comp_luma = watch_offset_reg[14:12] == 3'd2;
    wire [2:0] watch_row_tiles = luma_tiles_reg[watch_row];

    always @(*) begin
        if (rst_n) begin
            c_fill_partial: cover (aborted_reg && wb_hits != 2'd0 && in_raw_luma &&
                                   watch_offset_reg[5] && watch_row_tiles != 3'd0 &&
                                   {1'b0, watch_col} == watch_row_tiles);
            c_fill_copy: cover (aborted_reg && rc_reg && rc_hits != 2'd0 && in_comp_luma &&
                                tiles_reg != 7'd0 && watch_row_tiles < width_reg);
            c_done: cover (done_take && m_done_aborted && rc_reg && tiles_reg != 7'd0);
        end
    end

    // verilator lint_off UNUSEDSIGNAL
    wire unused = &{1'b0, m_wb_wdata, m_rc_wdata, m_rc_awid, progress, fill_rows_valid,
        fill_first_row, stall_rc_write, mb_done, m_done_flags};
    // verilator lint_on UNUSEDSIGNAL
endmodule
