// ============================================================================
// lv_writeback_formal.sv : write-back proof harness, bounds and progress
// ============================================================================
`include "lv_defs.vh"

module lv_writeback_formal (
    input wire clk,

    // Free stimulus
    input wire                       rst_n,
    input wire                       s_start_valid,
    input wire [     `LV_ADDR_W-1:0] s_start_base,
    input wire [      `LV_MBX_W-1:0] s_start_width_mbs,
    input wire [      `LV_MBY_W-1:0] s_start_height_mbs,
    input wire                       abort_request,
    input wire                       s_tile_valid,
    input wire                       s_tile_plane,
    input wire [      `LV_MBX_W-1:0] s_tile_x,
    input wire [     `LV_TROW_W-1:0] s_tile_row,
    input wire                       s_tile_half,
    input wire                       s_tile_last,
    input wire                       s_mrec_valid,
    input wire [   `LV_MBADDR_W-1:0] s_mrec_mb_addr,
    input wire [                1:0] s_mrec_beat,
    input wire                       s_mrec_last,
    input wire                       m_wb_awready,
    input wire                       m_wb_wready,
    input wire                       m_wb_bvalid,
    input wire [     `LV_RESP_W-1:0] m_wb_bresp,
    input wire [  `LV_MEM_LID_W-1:0] m_wb_bid,
    input wire                       m_rc_awready,
    input wire                       m_rc_wready,
    input wire                       m_rc_bvalid,
    input wire [     `LV_RESP_W-1:0] m_rc_bresp,
    input wire                       m_done_ready
);
    // ------------------------------------------------------------------------
    // Proof sizes
    // ------------------------------------------------------------------------
    localparam MAX_WIDTH_MBS = 4;
    localparam MAX_HEIGHT_MBS = 3;

    // ------------------------------------------------------------------------
    // Unit under proof
    // ------------------------------------------------------------------------
    wire                      s_start_ready;
    wire                      s_tile_ready;
    wire                      s_mrec_ready;
    wire                      m_wb_awvalid;
    wire [    `LV_ADDR_W-1:0] m_wb_awaddr;
    wire [ `LV_MEM_LEN_W-1:0] m_wb_awlen;
    wire [ `LV_MEM_LID_W-1:0] m_wb_awid;
    wire                      m_wb_wvalid;
    wire [    `LV_MEM_DW-1:0] m_wb_wdata;
    wire [    `LV_MEM_SW-1:0] m_wb_wstrb;
    wire                      m_wb_wlast;
    wire                      m_wb_bready;
    wire                      m_rc_awvalid;
    wire [    `LV_ADDR_W-1:0] m_rc_awaddr;
    wire [ `LV_MEM_LEN_W-1:0] m_rc_awlen;
    wire [ `LV_MEM_LID_W-1:0] m_rc_awid;
    wire                      m_rc_wvalid;
    wire [    `LV_MEM_DW-1:0] m_rc_wdata;
    wire [    `LV_MEM_SW-1:0] m_rc_wstrb;
    wire                      m_rc_wlast;
    wire                      m_rc_bready;
    wire [    `LV_TROW_W-1:0] progress;
    wire                      mb_done;
    wire                      m_done_valid;
    wire [   `LV_FLAGS_W-1:0] m_done_flags;
    wire                      m_done_aborted;

    // Sample values play no part in addresses or progress
    wire [`LV_TILE_BEAT_W-1:0] s_tile_data = {`LV_TILE_BEAT_W{1'b0}};
    wire [     `LV_MEM_DW-1:0] s_mrec_data = {`LV_MEM_DW{1'b0}};

    lv_writeback u_dut (
        .clk               (clk),
        .rst_n             (rst_n),
        .s_start_valid     (s_start_valid),
        .s_start_ready     (s_start_ready),
        .s_start_base      (s_start_base),
        .s_start_width_mbs (s_start_width_mbs),
        .s_start_height_mbs(s_start_height_mbs),
        .s_start_rc        (1'b0),
        .abort_request     (abort_request),
        .s_tile_valid      (s_tile_valid),
        .s_tile_ready      (s_tile_ready),
        .s_tile_data       (s_tile_data),
        .s_tile_plane      (s_tile_plane),
        .s_tile_x          (s_tile_x),
        .s_tile_row        (s_tile_row),
        .s_tile_half       (s_tile_half),
        .s_tile_last       (s_tile_last),
        .s_mrec_valid      (s_mrec_valid),
        .s_mrec_ready      (s_mrec_ready),
        .s_mrec_data       (s_mrec_data),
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
        .m_wb_bid          (m_wb_bid),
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
        .mb_done           (mb_done),
        .m_done_valid      (m_done_valid),
        .m_done_ready      (m_done_ready),
        .m_done_flags      (m_done_flags),
        .m_done_aborted    (m_done_aborted)
    );

    // ------------------------------------------------------------------------
    // Reset in the first cycle only
    // ------------------------------------------------------------------------
    reg init_reg = 1'b0;
    always @(posedge clk) init_reg <= 1'b1;
    always @(*) assume (rst_n == init_reg);

    // ------------------------------------------------------------------------
    // Picture of the harness
    // ------------------------------------------------------------------------
    wire start_take = s_start_valid && s_start_ready;
    reg seen_reg = 1'b0;
    reg [`LV_ADDR_W-1:0] base_reg;
    reg [`LV_MBX_W-1:0] width_reg;
    reg [`LV_MBY_W-1:0] height_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            seen_reg <= 1'b0;
        end else if (start_take) begin
            seen_reg   <= 1'b1;
            base_reg   <= s_start_base;
            width_reg  <= s_start_width_mbs;
            height_reg <= s_start_height_mbs;
        end
    end

    // Bases are aligned to 4,096 bytes, geometry within the proof sizes
    always @(*) begin
        if (s_start_valid) begin
            assume (s_start_base[11:0] == 12'd0);
            assume (s_start_width_mbs >= 1 && s_start_width_mbs <= MAX_WIDTH_MBS);
            assume (s_start_height_mbs >= 1 && s_start_height_mbs <= MAX_HEIGHT_MBS);
        end
    end

`ifdef LV_FORMAL_LOW_BASE
    // Bases on 128 MiB boundaries below the top 128 MiB of the address space,
    // past the reach of any tile coordinate or record address. The offsets
    // then never carry into the base bits.
    always @(*) begin
        if (s_start_valid) begin
            assume (s_start_base[26:0] == 27'd0);
            assume (s_start_base[`LV_ADDR_W-1:27] != {(`LV_ADDR_W - 27) {1'b1}});
        end
    end
`endif

    // Buffer size from the picture buffer layout, written out section by
    // section. Every step is a power of two.
    function [19:0] roundup;
        input [19:0] value;
        input [19:0] step;
        begin
            roundup = (value + step - 20'd1) & ~(step - 20'd1);
        end
    endfunction

    wire [19:0] pitch = {roundup({11'd0, width_reg}, 20'd4), 6'd0};
    wire [19:0] header_pitch = roundup({9'd0, width_reg, 2'd0}, 20'd128);
    wire [19:0] rows = {9'd0, height_reg, 2'd0};
    wire [19:0] chroma_rows = {10'd0, height_reg, 1'd0};
    wire [19:0] buffer_size = 2 * roundup(rows * pitch, 20'd4096) +
        2 * roundup(chroma_rows * pitch, 20'd4096) + roundup(rows * header_pitch, 20'd4096) +
        roundup(chroma_rows * header_pitch, 20'd4096) +
        roundup({9'd0, width_reg[3:0], 7'd0} * {11'd0, height_reg}, 20'd4096);

    // ------------------------------------------------------------------------
    // Memory side: a write response only for an issued burst
    // ------------------------------------------------------------------------
    // The compressor is cut out, so the copy port counts only while the
    // abort fill owns it.
    reg [5:0] open_bursts_reg;
    reg [5:0] copy_bursts_reg;
    wire fill_copy = u_dut.fill_copy;
    wire aw_take = m_wb_awvalid && m_wb_awready;
    wire b_take = m_wb_bvalid && m_wb_bready;
    wire copy_aw_take = fill_copy && m_rc_awvalid && m_rc_awready;
    wire copy_b_take = fill_copy && m_rc_bvalid && m_rc_bready;

    always @(posedge clk) begin
        if (!rst_n) begin
            open_bursts_reg <= 6'd0;
            copy_bursts_reg <= 6'd0;
        end else begin
            open_bursts_reg <= open_bursts_reg + {5'd0, aw_take} - {5'd0, b_take};
            copy_bursts_reg <= copy_bursts_reg + {5'd0, copy_aw_take} - {5'd0, copy_b_take};
        end
    end

    always @(*) begin
        if (m_wb_bvalid) begin
            assume (open_bursts_reg != 6'd0);
        end
        if (fill_copy && m_rc_bvalid) begin
            assume (copy_bursts_reg != 6'd0);
        end
    end

    // ------------------------------------------------------------------------
    // F3: every burst inside the picture buffer
    // ------------------------------------------------------------------------
    wire [`LV_ADDR_W:0] burst_low = {1'b0, m_wb_awaddr};
    wire [`LV_ADDR_W:0] burst_high = burst_low + {{(`LV_ADDR_W - 8) {1'b0}}, {1'b0, m_wb_awlen} + 4'd1,
        5'd0};
    wire [`LV_ADDR_W:0] buffer_low = {1'b0, base_reg};
    wire [`LV_ADDR_W:0] buffer_high = buffer_low + {21'd0, buffer_size};

    wire [`LV_ADDR_W:0] copy_low = {1'b0, m_rc_awaddr};
    wire [`LV_ADDR_W:0] copy_high = copy_low + {{(`LV_ADDR_W - 8) {1'b0}}, {1'b0, m_rc_awlen} + 4'd1,
        5'd0};

    always @(*) begin
        if (rst_n && m_wb_awvalid) begin
            f3_seen: assert (seen_reg);
            f3_low: assert (burst_low >= buffer_low);
            f3_high: assert (burst_high <= buffer_high);
        end
        if (rst_n && fill_copy && m_rc_awvalid) begin
            f3_copy_seen: assert (seen_reg);
            f3_copy_low: assert (copy_low >= buffer_low);
            f3_copy_high: assert (copy_high <= buffer_high);
        end
    end

`ifdef LV_FORMAL_BOUNDS
    // ------------------------------------------------------------------------
    // One picture per trace
    // ------------------------------------------------------------------------
    // A second start would check the bursts of the first picture still in
    // flight against the second one's buffer, so the induction proof takes
    // one picture, any geometry within the proof sizes and any base.
    always @(*) begin
        if (seen_reg) begin
            assume (!s_start_valid);
        end
    end

    // ------------------------------------------------------------------------
    // Strengthening invariants: layout, picture registers, open burst and
    // the burst queue
    // ------------------------------------------------------------------------
    function [31:0] align4k;
        input [31:0] value;
        begin
            align4k = (value + 32'd4095) & 32'hFFFF_F000;
        end
    endfunction

    wire [ 6:0] segments = width_reg[8:2] + {6'd0, |width_reg[1:0]};
    wire [ 4:0] lines = width_reg[8:5] + {3'd0, |width_reg[4:0]};
    wire [15:0] luma_units = segments * height_reg;
    wire [13:0] header_units = lines * height_reg;
    wire [17:0] mb_units = width_reg * height_reg;
    wire [31:0] raw_chroma = align4k({6'd0, luma_units, 10'd0});
    wire [31:0] comp_luma = align4k(raw_chroma + {7'd0, luma_units, 9'd0});
    wire [31:0] comp_chroma = align4k(comp_luma + {6'd0, luma_units, 10'd0});
    wire [31:0] header_luma = align4k(comp_chroma + {7'd0, luma_units, 9'd0});
    wire [31:0] header_chroma = align4k(header_luma + {9'd0, header_units, 9'd0});
    wire [31:0] motion = align4k(header_chroma + {10'd0, header_units, 8'd0});
    wire [31:0] total = motion + {7'd0, mb_units, 7'd0};

    wire [7:0] layout_stages = u_dut.u_layout.valid_reg;
    wire layout_out = u_dut.u_layout.out_valid;
    wire [2:0] state = u_dut.state_reg;
    wire pipe_empty = !u_dut.u_burst.i_valid_reg && !u_dut.u_burst.a_valid_reg &&
        !u_dut.u_burst.b_valid_reg && !u_dut.u_burst.open_reg &&
        (u_dut.u_burst.u_aw.count_reg == 3'd0);
    wire layout_started = u_dut.start_reg;
    wire [`LV_ADDR_W:0] open_low = {1'b0, u_dut.u_burst.open_addr_reg};
    wire [`LV_ADDR_W:0] open_high = open_low + {{(`LV_ADDR_W - 8) {1'b0}},
        {1'b0, u_dut.u_burst.open_len_reg} + 4'd1, 5'd0};

    always @(*) begin
        if (rst_n) begin
            if (!seen_reg) begin
                i_idle: assert (state == 3'd0 && pipe_empty && !layout_out &&
                                layout_stages == 8'd0 && !layout_started);
            end else begin
                i_base: assert (u_dut.base_reg == base_reg);
                i_one_layout: assert ((layout_stages & (layout_stages - 8'd1)) == 8'd0);
                i_size: assert (u_dut.width_reg == width_reg && u_dut.height_reg == height_reg);
                i_stage1: assert (layout_started || u_dut.u_layout.luma_units_reg == luma_units &&
                                  u_dut.u_layout.header_units_reg == header_units &&
                                  u_dut.u_layout.mbs_reg == mb_units &&
                                  u_dut.u_layout.tile_pitch == {1'b0, segments, 8'd0} &&
                                  u_dut.u_layout.header_pitch == {lines, 7'd0});
                if (layout_stages[7:1] != 7'd0 || layout_out) begin
                    i_raw_chroma: assert (u_dut.u_layout.raw_chroma_offset == raw_chroma);
                end
                if (layout_stages[7:2] != 6'd0 || layout_out) begin
                    i_comp_luma: assert (u_dut.u_layout.comp_luma_offset == comp_luma);
                end
                if (layout_stages[7:3] != 5'd0 || layout_out) begin
                    i_comp_chroma: assert (u_dut.u_layout.comp_chroma_offset == comp_chroma);
                end
                if (layout_stages[7:4] != 4'd0 || layout_out) begin
                    i_header_luma: assert (u_dut.u_layout.header_luma_offset == header_luma);
                end
                if (layout_stages[7:5] != 3'd0 || layout_out) begin
                    i_header_chroma: assert (u_dut.u_layout.header_chroma_offset == header_chroma);
                end
                if (layout_stages[7:6] != 2'd0 || layout_out) begin
                    i_motion: assert (u_dut.u_layout.motion_offset == motion);
                end
                if (layout_stages[7] || layout_out) begin
                    i_total: assert (u_dut.u_layout.total_bytes == total);
                end
                if (state == 3'd1) begin
                    i_layout: assert (pipe_empty && (layout_out ? layout_stages == 8'h80 :
                                                     (layout_stages != 8'd0) != layout_started));
                end else begin
                    i_end: assert (u_dut.end_reg == buffer_low + {9'd0, total});
                    i_after: assert (layout_out && layout_stages == 8'd0 && !layout_started);
                end
            end
            if (u_dut.u_burst.open_reg) begin
                i_open: assert (seen_reg && open_low >= buffer_low && open_high <= buffer_high);
                i_open_next: assert (u_dut.u_burst.open_next_reg == open_high[`LV_ADDR_W-1:0]);
            end
            if (u_dut.u_burst.b_valid_reg) begin
                i_beat_end: assert (u_dut.u_burst.b_end_reg == {1'b0, u_dut.u_burst.b_addr_reg} +
                                    {{(`LV_ADDR_W - 5) {1'b0}}, 6'd32});
            end
            i_aw_count: assert (u_dut.u_burst.u_aw.count_reg <= 3'd4);
            i_aw_ptr: assert (u_dut.u_burst.u_aw.wr_ptr_reg ==
                              u_dut.u_burst.u_aw.rd_ptr_reg + u_dut.u_burst.u_aw.count_reg[1:0]);
        end
    end

    // The layout's end against the buffer size of the harness, which rounds
    // the motion section up to 4,096 bytes as well
    always @(*) begin
        if (rst_n && seen_reg) begin
            i_geometry: assert (width_reg >= 1 && width_reg <= MAX_WIDTH_MBS &&
                                height_reg >= 1 && height_reg <= MAX_HEIGHT_MBS &&
                                base_reg[11:0] == 12'd0);
            i_formula: assert (total <= buffer_size);
        end
    end

    genvar slot;
    generate
        for (slot = 0; slot < 4; slot = slot + 1) begin : g_aw
            wire [1:0] rank = slot[1:0] - u_dut.u_burst.u_aw.rd_ptr_reg;
            wire held = ({1'b0, rank} < u_dut.u_burst.u_aw.count_reg);
            wire [`LV_ADDR_W+2:0] word = u_dut.u_burst.u_aw.mem_reg[slot];
            wire [`LV_ADDR_W:0] low = {1'b0, word[`LV_ADDR_W-1:0]};
            wire [`LV_ADDR_W:0] high = low + {{(`LV_ADDR_W - 8) {1'b0}},
                {1'b0, word[`LV_ADDR_W+:3]} + 4'd1, 5'd0};

            always @(*) begin
                if (rst_n && held) begin
                    i_aw_entry: assert (seen_reg && low >= buffer_low && high <= buffer_high);
                end
            end
        end
    endgenerate

    // Reachability of the fill and of writes in the last section. With no
    // tile or record taken, a burst after an abort is a fill burst.
    reg aborted_reg = 1'b0;
    reg taken_reg = 1'b0;

    always @(posedge clk) begin
        if (!rst_n) begin
            aborted_reg <= 1'b0;
            taken_reg   <= 1'b0;
        end else begin
            if (seen_reg && abort_request) begin
                aborted_reg <= 1'b1;
            end
            if (s_tile_valid && s_tile_ready || s_mrec_valid && s_mrec_ready) begin
                taken_reg <= 1'b1;
            end
        end
    end

    always @(*) begin
        if (rst_n) begin
            c_fill_burst: cover (aborted_reg && !taken_reg && aw_take);
            c_motion_burst: cover (m_wb_awvalid && m_wb_awaddr >= base_reg + {8'd0, motion});
        end
    end
`endif

`ifdef LV_FORMAL_PROGRESS
    // ------------------------------------------------------------------------
    // Tile and record streams as deblocking and the MV unit send them
    // ------------------------------------------------------------------------
    // Proof of progress at the full proof size
    always @(*) begin
        if (s_start_valid) begin
            assume (s_start_width_mbs == MAX_WIDTH_MBS);
            assume (s_start_height_mbs == MAX_HEIGHT_MBS);
        end
    end

    // Each tile once per picture, inside it, half 0 then half 1
    reg [47:0] luma_sent_reg;
    reg [23:0] chroma_sent_reg;
    reg half_open_reg;
    reg half_plane_reg;
    reg [1:0] half_x_reg;
    reg [3:0] half_row_reg;
    wire tile_take = s_tile_valid && s_tile_ready;
    wire [5:0] luma_tile = {s_tile_row[3:0], s_tile_x[1:0]};
    wire [4:0] chroma_tile = {s_tile_row[2:0], s_tile_x[1:0]};

    always @(posedge clk) begin
        if (!rst_n || start_take) begin
            luma_sent_reg   <= 48'd0;
            chroma_sent_reg <= 24'd0;
            half_open_reg   <= 1'b0;
        end else if (tile_take) begin
            half_open_reg  <= !s_tile_half;
            half_plane_reg <= s_tile_plane;
            half_x_reg     <= s_tile_x[1:0];
            half_row_reg   <= s_tile_row[3:0];
            if (s_tile_half && s_tile_plane) begin
                chroma_sent_reg[chroma_tile] <= 1'b1;
            end else if (s_tile_half) begin
                luma_sent_reg[luma_tile] <= 1'b1;
            end
        end
    end

    always @(*) begin
        if (s_tile_valid) begin
            assume (s_tile_x < MAX_WIDTH_MBS);
            assume (s_tile_plane ? (s_tile_row < 2 * MAX_HEIGHT_MBS) :
                    (s_tile_row < 4 * MAX_HEIGHT_MBS));
            assume (s_tile_plane ? !chroma_sent_reg[chroma_tile] : !luma_sent_reg[luma_tile]);
            assume (s_tile_half == half_open_reg);
            if (half_open_reg) begin
                assume (s_tile_plane == half_plane_reg);
                assume (s_tile_x[1:0] == half_x_reg);
                assume (s_tile_row[3:0] == half_row_reg);
            end
        end
    end

    // Records in MB address order, beats 0 to 3
    reg [4:0] record_reg;
    reg [1:0] beat_reg;
    wire mrec_take = s_mrec_valid && s_mrec_ready;

    always @(posedge clk) begin
        if (!rst_n || start_take) begin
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
            assume (s_mrec_mb_addr == {12'd0, record_reg});
            assume (record_reg < MAX_WIDTH_MBS * MAX_HEIGHT_MBS);
            assume (s_mrec_beat == beat_reg);
            assume (s_mrec_last == (beat_reg == 2'd3));
        end
    end

    // ------------------------------------------------------------------------
    // Acknowledged beats, from the bursts in issue order
    // ------------------------------------------------------------------------
    // One ID, so responses return in issue order.
    localparam SECTION = 4096;
    localparam MOTION_SECTION = 6 * SECTION;

    reg [`LV_ADDR_W-1:0] burst_addr_reg[0:15];
    reg [2:0] burst_len_reg[0:15];
    reg [3:0] burst_head_reg;
    reg [3:0] burst_tail_reg;
    reg [7:0] luma_ack_reg[0:11];
    reg [7:0] chroma_ack_reg[0:5];
    reg [7:0] motion_ack_reg[0:5];
    integer i;

    // The memory takes at most 16 writes at once, the depth of the queue
    // above. The burst unit alone would let up to 64 wait.
    always @(*) begin
        if (open_bursts_reg >= 6'd16) begin
            assume (!m_wb_awready);
        end
    end

    wire [`LV_ADDR_W-1:0] acked_offset = burst_addr_reg[burst_head_reg] - base_reg;
    wire [2:0] acked_beat = acked_offset[7:5];
    wire [7:0] acked_mask = (8'd2 << burst_len_reg[burst_head_reg]) - 8'd1;
    wire [7:0] acked_beats = acked_mask << acked_beat;
    wire [3:0] acked_block = acked_offset[11:8];
    wire [`LV_ADDR_W-13:0] acked_section = acked_offset[`LV_ADDR_W-1:12];

    always @(posedge clk) begin
        if (!rst_n || start_take) begin
            burst_head_reg <= 4'd0;
            burst_tail_reg <= 4'd0;
            for (i = 0; i < 12; i = i + 1) begin
                luma_ack_reg[i] <= 8'd0;
            end
            for (i = 0; i < 6; i = i + 1) begin
                chroma_ack_reg[i] <= 8'd0;
                motion_ack_reg[i] <= 8'd0;
            end
        end else begin
            if (aw_take) begin
                burst_addr_reg[burst_tail_reg] <= m_wb_awaddr;
                burst_len_reg[burst_tail_reg]  <= m_wb_awlen;
                burst_tail_reg                 <= burst_tail_reg + 4'd1;
            end
            if (b_take) begin
                burst_head_reg <= burst_head_reg + 4'd1;
                if (acked_section == 0 && acked_block < 12) begin
                    luma_ack_reg[acked_block] <= luma_ack_reg[acked_block] | acked_beats;
                end
                if (acked_section == 1 && acked_block < 6) begin
                    chroma_ack_reg[acked_block] <= chroma_ack_reg[acked_block] | acked_beats;
                end
                if (acked_section == 6 && acked_block < 6) begin
                    motion_ack_reg[acked_block] <= motion_ack_reg[acked_block] | acked_beats;
                end
            end
        end
    end

    // Leading complete rows of each kind
    reg [4:0] luma_lead;
    reg [4:0] chroma_lead;
    reg [4:0] motion_lead;
    reg luma_gap;
    reg chroma_gap;
    reg motion_gap;

    always @(*) begin
        luma_lead = 5'd0;
        chroma_lead = 5'd0;
        motion_lead = 5'd0;
        luma_gap = 1'b0;
        chroma_gap = 1'b0;
        motion_gap = 1'b0;
        for (i = 0; i < 12; i = i + 1) begin
            if (luma_ack_reg[i] != 8'hff) luma_gap = 1'b1;
            if (!luma_gap) luma_lead = luma_lead + 5'd1;
        end
        for (i = 0; i < 6; i = i + 1) begin
            if (chroma_ack_reg[i] != 8'hff) chroma_gap = 1'b1;
            if (!chroma_gap) chroma_lead = chroma_lead + 5'd1;
        end
        for (i = 0; i < 3; i = i + 1) begin
            if (motion_ack_reg[2*i] != 8'hff || motion_ack_reg[2*i+1] != 8'hff) motion_gap = 1'b1;
            if (!motion_gap) motion_lead = motion_lead + 5'd1;
        end
    end

    // ------------------------------------------------------------------------
    // F1: progress only over acknowledged rows
    // ------------------------------------------------------------------------
    // Luma row r needs p > r, chroma row c needs p > 2c+1, MB row y p > 4y+3.
    always @(*) begin
        if (rst_n && seen_reg) begin
            f1_luma: assert ({2'd0, progress} <= {8'd0, luma_lead});
            f1_chroma: assert ({2'd0, progress} <= {7'd0, chroma_lead, 1'b1});
            f1_motion: assert ({2'd0, progress} <= {6'd0, motion_lead, 2'b11});
        end
    end
`endif

    // verilator lint_off UNUSEDSIGNAL
    wire unused = &{1'b0, m_wb_awid, m_wb_wvalid, m_wb_wdata, m_wb_wstrb, m_wb_wlast, mb_done,
        m_rc_awid, m_rc_wvalid, m_rc_wdata, m_rc_wstrb, m_rc_wlast,
        m_done_valid, m_done_flags, m_done_aborted};
    // verilator lint_on UNUSEDSIGNAL
endmodule
