// ============================================================================
// lv_writeback.v : tile and motion record writes, progress
// ============================================================================
`include "lv_defs.vh"

module lv_writeback #(
    parameter HAS_RC = 1
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // Picture start
    input  wire                       s_start_valid,
    output wire                       s_start_ready,
    input  wire [     `LV_ADDR_W-1:0] s_start_base,
    input  wire [      `LV_MBX_W-1:0] s_start_width_mbs,
    input  wire [      `LV_MBY_W-1:0] s_start_height_mbs,
    input  wire                       s_start_rc,
    input  wire                       abort_request,
    // Tiles
    input  wire                       s_tile_valid,
    output wire                       s_tile_ready,
    input  wire [`LV_TILE_BEAT_W-1:0] s_tile_data,
    input  wire                       s_tile_plane,
    input  wire [      `LV_MBX_W-1:0] s_tile_x,
    input  wire [     `LV_TROW_W-1:0] s_tile_row,
    input  wire                       s_tile_half,
    input  wire                       s_tile_last,
    // Motion records
    input  wire                       s_mrec_valid,
    output wire                       s_mrec_ready,
    input  wire [     `LV_MEM_DW-1:0] s_mrec_data,
    input  wire [   `LV_MBADDR_W-1:0] s_mrec_mb_addr,
    input  wire [                1:0] s_mrec_beat,
    input  wire                       s_mrec_last,
    // Write port
    output wire                       m_wb_awvalid,
    input  wire                       m_wb_awready,
    output wire [     `LV_ADDR_W-1:0] m_wb_awaddr,
    output wire [  `LV_MEM_LEN_W-1:0] m_wb_awlen,
    output wire [  `LV_MEM_LID_W-1:0] m_wb_awid,
    output wire                       m_wb_wvalid,
    input  wire                       m_wb_wready,
    output wire [     `LV_MEM_DW-1:0] m_wb_wdata,
    output wire [     `LV_MEM_SW-1:0] m_wb_wstrb,
    output wire                       m_wb_wlast,
    input  wire                       m_wb_bvalid,
    output wire                       m_wb_bready,
    input  wire [     `LV_RESP_W-1:0] m_wb_bresp,
    input  wire [  `LV_MEM_LID_W-1:0] m_wb_bid,
    // Compressed copy write port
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
    input  wire [  `LV_MEM_LID_W-1:0] m_rc_bid,
    // Progress and completion
    output wire [     `LV_TROW_W-1:0] progress,
    output wire                       fill_rows_valid,
    output wire [      `LV_MBY_W-1:0] fill_first_row,
    output wire [      `LV_MBX_W-1:0] fill_first_col,
    output wire                       stall_rc_write,
    output wire                       mb_done,
    output wire                       m_done_valid,
    input  wire                       m_done_ready,
    output wire [    `LV_FLAGS_W-1:0] m_done_flags,
    output wire                       m_done_aborted
);
    // ------------------------------------------------------------------------
    // States
    // ------------------------------------------------------------------------
    localparam S_IDLE = 3'd0;
    localparam S_LAYOUT = 3'd1;
    localparam S_RUN = 3'd2;
    localparam S_DRAIN = 3'd3;
    localparam S_FILL = 3'd4;
    localparam S_FLUSH = 3'd5;
    localparam S_DONE = 3'd6;

    // ------------------------------------------------------------------------
    // Picture parameters
    // ------------------------------------------------------------------------
    reg  [           2:0] state_reg;
    reg  [`LV_ADDR_W-1:0] base_reg;
    // One bit wider than an address, so a buffer at the top of the address
    // space cannot wrap past the check.
    reg  [  `LV_ADDR_W:0] end_reg;
    reg  [ `LV_MBX_W-1:0] width_reg;
    reg  [ `LV_MBY_W-1:0] height_reg;
    reg                   aborted_reg;
    reg                   abort_pending_reg;
    reg                   bounds_error_reg;
    reg                   axi_error_reg;
    wire                  rc;

    wire                  start = s_start_valid && s_start_ready;
    reg                   start_reg;
    wire                  layout_valid;
    wire [          15:0] layout_tile_pitch;
    wire [          11:0] layout_header_pitch;
    wire [          31:0] layout_raw_chroma;
    wire [          31:0] layout_comp_luma;
    wire [          31:0] layout_comp_chroma;
    wire [          31:0] layout_header_luma;
    wire [          31:0] layout_header_chroma;
    wire [          31:0] layout_motion;
    wire [          31:0] layout_total;

    // The layout starts from the registered picture size, a cycle after the
    // start. Its valid flag of the previous picture drops a cycle later.
    wire                  layout_ready = layout_valid && !start_reg;

    lv_buf_layout u_layout (
        .clk                 (clk),
        .rst_n               (rst_n),
        .in_valid            (start_reg),
        .width_mbs           (width_reg),
        .height_mbs          (height_reg),
        .out_valid           (layout_valid),
        .tile_pitch          (layout_tile_pitch),
        .header_pitch        (layout_header_pitch),
        .raw_chroma_offset   (layout_raw_chroma),
        .comp_luma_offset    (layout_comp_luma),
        .comp_chroma_offset  (layout_comp_chroma),
        .header_luma_offset  (layout_header_luma),
        .header_chroma_offset(layout_header_chroma),
        .motion_offset       (layout_motion),
        .total_bytes         (layout_total)
    );

    wire running = (state_reg == S_RUN);
    wire filling = (state_reg == S_FILL);
    wire sinking = (state_reg == S_DRAIN) || (state_reg == S_FILL) || (state_reg == S_FLUSH);

    // ------------------------------------------------------------------------
    // Units
    // ------------------------------------------------------------------------
    wire                       comp_valid;
    wire                       comp_ready;
    wire [`LV_TILE_BEAT_W-1:0] comp_data;
    wire                       comp_plane;
    wire [      `LV_MBX_W-1:0] comp_x;
    wire [     `LV_TROW_W-1:0] comp_row;
    wire                       comp_half;
    wire                       comp_idle;
    wire                       comp_axi_error;
    wire                       comp_done_valid;
    wire                       comp_done_plane;
    wire [     `LV_TROW_W-1:0] comp_done_row;
    wire [                2:0] comp_done_tiles;

    wire                       beat_valid;
    wire                       beat_ready;
    wire [                1:0] beat_kind;
    wire [                1:0] beat_section;
    wire                       beat_chroma;
    wire [     `LV_TROW_W-1:0] beat_row;
    wire [      `LV_MBX_W-1:0] beat_x;
    wire [                1:0] beat_index;
    wire                       beat_unit_last;
    wire                       beat_upper;
    wire [     `LV_MEM_DW-1:0] beat_data;
    wire [   `LV_MBADDR_W-1:0] beat_mb_addr;

    wire                       count_valid;
    wire [                1:0] count_kind;
    wire [     `LV_TROW_W-1:0] count_row;
    wire [                2:0] count_units;
    wire                       burst_bounds_error;
    wire                       burst_axi_error;
    wire                       burst_idle;

    wire [     `LV_TROW_W-1:0] luma_done;
    wire [     `LV_TROW_W-1:0] chroma_done;
    wire [     `LV_TROW_W-1:0] luma_read_row;
    wire [      `LV_MBX_W-1:0] luma_read_raw;
    wire [      `LV_MBX_W-1:0] luma_read_comp;
    wire [     `LV_TROW_W-1:0] chroma_read_row;
    wire [      `LV_MBX_W-1:0] chroma_read_raw;
    wire [      `LV_MBX_W-1:0] chroma_read_comp;
    wire                       all_done;
    wire                       fill_end;
    wire                       fill_copy;
    wire                       comp_wait;

    // Write port of the burst unit, on the copy port while the fill writes
    // the compressed copy
    wire                       burst_awvalid;
    wire                       burst_awready;
    wire [     `LV_ADDR_W-1:0] burst_awaddr;
    wire [  `LV_MEM_LEN_W-1:0] burst_awlen;
    wire [  `LV_MEM_LID_W-1:0] burst_awid;
    wire                       burst_wvalid;
    wire                       burst_wready;
    wire [     `LV_MEM_DW-1:0] burst_wdata;
    wire [     `LV_MEM_SW-1:0] burst_wstrb;
    wire                       burst_wlast;
    wire                       burst_bvalid;
    wire                       burst_bready;
    wire [     `LV_RESP_W-1:0] burst_bresp;

    wire idle_pipe = burst_idle && comp_idle;
    wire fill_start = (state_reg == S_DRAIN) && idle_pipe;

    lv_wb_source #(
        .HAS_RC(HAS_RC)
    ) u_source (
        .clk             (clk),
        .rst_n           (rst_n),
        .start           (start),
        .running         (running),
        .filling         (filling),
        .sinking         (sinking),
        .fill_start      (fill_start),
        .writes_idle     (burst_idle),
        .rc              (rc),
        .width_mbs       (width_reg),
        .height_mbs      (height_reg),
        .luma_done       (luma_done),
        .chroma_done     (chroma_done),
        .luma_read_row   (luma_read_row),
        .luma_read_raw   (luma_read_raw),
        .luma_read_comp  (luma_read_comp),
        .chroma_read_row (chroma_read_row),
        .chroma_read_raw (chroma_read_raw),
        .chroma_read_comp(chroma_read_comp),
        .fill_end        (fill_end),
        .fill_copy       (fill_copy),
        .fill_rows_valid (fill_rows_valid),
        .fill_first_row  (fill_first_row),
        .fill_first_col  (fill_first_col),
        .comp_wait       (comp_wait),
        .s_tile_valid    (s_tile_valid),
        .s_tile_ready    (s_tile_ready),
        .s_tile_data     (s_tile_data),
        .s_tile_plane    (s_tile_plane),
        .s_tile_x        (s_tile_x),
        .s_tile_row      (s_tile_row),
        .s_tile_half     (s_tile_half),
        .s_mrec_valid    (s_mrec_valid),
        .s_mrec_ready    (s_mrec_ready),
        .s_mrec_data     (s_mrec_data),
        .s_mrec_mb_addr  (s_mrec_mb_addr),
        .s_mrec_beat     (s_mrec_beat),
        .s_mrec_last     (s_mrec_last),
        .m_comp_valid    (comp_valid),
        .m_comp_ready    (comp_ready),
        .m_comp_data     (comp_data),
        .m_comp_plane    (comp_plane),
        .m_comp_x        (comp_x),
        .m_comp_row      (comp_row),
        .m_comp_half     (comp_half),
        .m_beat_valid    (beat_valid),
        .m_beat_ready    (beat_ready),
        .m_beat_kind     (beat_kind),
        .m_beat_section  (beat_section),
        .m_beat_chroma   (beat_chroma),
        .m_beat_row      (beat_row),
        .m_beat_x        (beat_x),
        .m_beat_index    (beat_index),
        .m_beat_unit_last(beat_unit_last),
        .m_beat_upper    (beat_upper),
        .m_beat_data     (beat_data),
        .m_beat_mb_addr  (beat_mb_addr)
    );

    lv_wb_burst #(
        .HAS_RC(HAS_RC)
    ) u_burst (
        .clk                 (clk),
        .rst_n               (rst_n),
        .base                (base_reg),
        .buffer_end          (end_reg),
        .tile_pitch          (layout_tile_pitch),
        .header_pitch        (layout_header_pitch),
        .raw_chroma_offset   (layout_raw_chroma),
        .comp_luma_offset    (layout_comp_luma),
        .comp_chroma_offset  (layout_comp_chroma),
        .header_luma_offset  (layout_header_luma),
        .header_chroma_offset(layout_header_chroma),
        .motion_offset       (layout_motion),
        .s_beat_valid        (beat_valid),
        .s_beat_ready        (beat_ready),
        .s_beat_kind         (beat_kind),
        .s_beat_section      (beat_section),
        .s_beat_chroma       (beat_chroma),
        .s_beat_row          (beat_row),
        .s_beat_x            (beat_x),
        .s_beat_index        (beat_index),
        .s_beat_unit_last    (beat_unit_last),
        .s_beat_upper        (beat_upper),
        .s_beat_data         (beat_data),
        .s_beat_mb_addr      (beat_mb_addr),
        .m_wb_awvalid        (burst_awvalid),
        .m_wb_awready        (burst_awready),
        .m_wb_awaddr         (burst_awaddr),
        .m_wb_awlen          (burst_awlen),
        .m_wb_awid           (burst_awid),
        .m_wb_wvalid         (burst_wvalid),
        .m_wb_wready         (burst_wready),
        .m_wb_wdata          (burst_wdata),
        .m_wb_wstrb          (burst_wstrb),
        .m_wb_wlast          (burst_wlast),
        .m_wb_bvalid         (burst_bvalid),
        .m_wb_bready         (burst_bready),
        .m_wb_bresp          (burst_bresp),
        .count_valid         (count_valid),
        .count_kind          (count_kind),
        .count_row           (count_row),
        .count_units         (count_units),
        .bounds_error        (burst_bounds_error),
        .axi_error           (burst_axi_error),
        .idle                (burst_idle)
    );

    // ------------------------------------------------------------------------
    // Raw port
    // ------------------------------------------------------------------------
    // The fill's copy writes leave by the copy port, and the burst unit is
    // idle whenever the port changes hands (lv_wb_source).
    assign m_wb_awvalid = burst_awvalid && !fill_copy;
    assign m_wb_awaddr  = burst_awaddr;
    assign m_wb_awlen   = burst_awlen;
    assign m_wb_awid    = burst_awid;
    assign m_wb_wvalid  = burst_wvalid && !fill_copy;
    assign m_wb_wdata   = burst_wdata;
    assign m_wb_wstrb   = burst_wstrb;
    assign m_wb_wlast   = burst_wlast;
    assign m_wb_bready  = burst_bready && !fill_copy;

    // A row of an RC picture also needs its compressed copy and headers. The
    // abort fill writes those ahead of its raw rows, so they are no longer
    // needed once its copy writes are acknowledged.
    lv_wb_progress #(
        .HAS_RC(HAS_RC)
    ) u_progress (
        .clk             (clk),
        .rst_n           (rst_n),
        .start           (start),
        .active          (state_reg != S_IDLE),
        .comp_needed     (rc && !(filling && !fill_copy) && (state_reg != S_FLUSH)),
        .width_mbs       (width_reg),
        .height_mbs      (height_reg),
        .count_valid     (count_valid),
        .count_kind      (count_kind),
        .count_row       (count_row),
        .count_units     (count_units),
        .comp_done_valid (comp_done_valid),
        .comp_done_plane (comp_done_plane),
        .comp_done_row   (comp_done_row),
        .comp_done_tiles (comp_done_tiles),
        .luma_done       (luma_done),
        .chroma_done     (chroma_done),
        .luma_read_row   (luma_read_row),
        .luma_read_raw   (luma_read_raw),
        .luma_read_comp  (luma_read_comp),
        .chroma_read_row (chroma_read_row),
        .chroma_read_raw (chroma_read_raw),
        .chroma_read_comp(chroma_read_comp),
        .progress        (progress),
        .mb_done         (mb_done),
        .all_done        (all_done)
    );

    // ------------------------------------------------------------------------
    // Compressed copy
    // ------------------------------------------------------------------------
    // The edge build writes no compressed copy (HAS_RC = 0), so it has no
    // compressor, no copy flag and no copy write port.
    generate
        if (HAS_RC != 0) begin : g_comp
            reg                     rc_reg;
            reg                     stall_rc_write_reg;
            wire                    comp_awvalid;
            wire [  `LV_ADDR_W-1:0] comp_awaddr;
            wire [`LV_MEM_LEN_W-1:0] comp_awlen;
            wire [`LV_MEM_LID_W-1:0] comp_awid;
            wire                    comp_wvalid;
            wire [  `LV_MEM_DW-1:0] comp_wdata;
            wire [  `LV_MEM_SW-1:0] comp_wstrb;
            wire                    comp_wlast;
            wire                    comp_bready;

            always @(posedge clk) begin
                if (!rst_n) begin
                    rc_reg <= 1'b0;
                end else if (start) begin
                    rc_reg <= s_start_rc;
                end
            end

            assign rc = rc_reg;

            lv_rc_comp u_comp (
                .clk                 (clk),
                .rst_n               (rst_n),
                .start               (start),
                .base                (base_reg),
                .width_mbs           (width_reg),
                .height_mbs          (height_reg),
                .tile_pitch          (layout_tile_pitch),
                .header_pitch        (layout_header_pitch),
                .comp_luma_offset    (layout_comp_luma),
                .comp_chroma_offset  (layout_comp_chroma),
                .header_luma_offset  (layout_header_luma),
                .header_chroma_offset(layout_header_chroma),
                .flush               (state_reg == S_DRAIN),
                .idle                (comp_idle),
                .axi_error           (comp_axi_error),
                .s_tile_valid        (comp_valid),
                .s_tile_ready        (comp_ready),
                .s_tile_data         (comp_data),
                .s_tile_plane        (comp_plane),
                .s_tile_x            (comp_x),
                .s_tile_row          (comp_row),
                .s_tile_half         (comp_half),
                .done_valid          (comp_done_valid),
                .done_plane          (comp_done_plane),
                .done_row            (comp_done_row),
                .done_tiles          (comp_done_tiles),
                .m_rc_awvalid        (comp_awvalid),
                .m_rc_awready        (m_rc_awready),
                .m_rc_awaddr         (comp_awaddr),
                .m_rc_awlen          (comp_awlen),
                .m_rc_awid           (comp_awid),
                .m_rc_wvalid         (comp_wvalid),
                .m_rc_wready         (m_rc_wready),
                .m_rc_wdata          (comp_wdata),
                .m_rc_wstrb          (comp_wstrb),
                .m_rc_wlast          (comp_wlast),
                .m_rc_bvalid         (m_rc_bvalid),
                .m_rc_bready         (comp_bready),
                .m_rc_bresp          (m_rc_bresp),
                .m_rc_bid            (m_rc_bid)
            );

            // Copy port: the compressor's, or the fill's while it writes the
            // copy. The compressor is idle through the fill, so it neither
            // issues nor waits for a write there.
            assign m_rc_awvalid  = fill_copy ? burst_awvalid : comp_awvalid;
            assign m_rc_awaddr   = fill_copy ? burst_awaddr : comp_awaddr;
            assign m_rc_awlen    = fill_copy ? burst_awlen : comp_awlen;
            assign m_rc_awid     = fill_copy ? burst_awid : comp_awid;
            assign m_rc_wvalid   = fill_copy ? burst_wvalid : comp_wvalid;
            assign m_rc_wdata    = fill_copy ? burst_wdata : comp_wdata;
            assign m_rc_wstrb    = fill_copy ? burst_wstrb : comp_wstrb;
            assign m_rc_wlast    = fill_copy ? burst_wlast : comp_wlast;
            assign m_rc_bready   = fill_copy ? burst_bready : comp_bready;

            assign burst_awready = fill_copy ? m_rc_awready : m_wb_awready;
            assign burst_wready  = fill_copy ? m_rc_wready : m_wb_wready;
            assign burst_bvalid  = fill_copy ? m_rc_bvalid : m_wb_bvalid;
            assign burst_bresp   = fill_copy ? m_rc_bresp : m_wb_bresp;

            // An input is held while the next tile beat waits for the
            // compressor, registered
            always @(posedge clk) begin
                if (!rst_n) begin
                    stall_rc_write_reg <= 1'b0;
                end else begin
                    stall_rc_write_reg <= comp_wait && ((s_tile_valid && !s_tile_ready) ||
                                                        (s_mrec_valid && !s_mrec_ready));
                end
            end

            assign stall_rc_write = stall_rc_write_reg;
        end else begin : g_no_comp
            assign rc              = 1'b0;
            assign comp_ready      = 1'b0;
            assign comp_idle       = 1'b1;
            assign comp_axi_error  = 1'b0;
            assign comp_done_valid = 1'b0;
            assign comp_done_plane = 1'b0;
            assign comp_done_row   = {`LV_TROW_W{1'b0}};
            assign comp_done_tiles = 3'd0;
            assign stall_rc_write  = 1'b0;

            assign m_rc_awvalid    = 1'b0;
            assign m_rc_awaddr     = {`LV_ADDR_W{1'b0}};
            assign m_rc_awlen      = {`LV_MEM_LEN_W{1'b0}};
            assign m_rc_awid       = {`LV_MEM_LID_W{1'b0}};
            assign m_rc_wvalid     = 1'b0;
            assign m_rc_wdata      = {`LV_MEM_DW{1'b0}};
            assign m_rc_wstrb      = {`LV_MEM_SW{1'b0}};
            assign m_rc_wlast      = 1'b0;
            assign m_rc_bready     = 1'b1;

            assign burst_awready   = m_wb_awready;
            assign burst_wready    = m_wb_wready;
            assign burst_bvalid    = m_wb_bvalid;
            assign burst_bresp     = m_wb_bresp;

            // verilator lint_off UNUSEDSIGNAL
            wire unused_comp = &{1'b0, s_start_rc, comp_valid, comp_data, comp_plane, comp_x,
                comp_row, comp_half, comp_wait, m_rc_awready, m_rc_wready, m_rc_bvalid,
                m_rc_bresp, m_rc_bid, layout_comp_luma, layout_comp_chroma,
                layout_header_luma, layout_header_chroma, layout_header_pitch};
            // verilator lint_on UNUSEDSIGNAL
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Picture sequencing
    // ------------------------------------------------------------------------
    assign s_start_ready = (state_reg == S_IDLE);
    assign m_done_valid = (state_reg == S_DONE);
    assign m_done_aborted = aborted_reg;
    assign m_done_flags   = ({`LV_FLAGS_W{1'b0}} |
                             ({{(`LV_FLAGS_W-1){1'b0}}, bounds_error_reg} << `LV_ERRF_WR_BOUNDS) |
                             ({{(`LV_FLAGS_W-1){1'b0}}, axi_error_reg || comp_axi_error} <<
                              `LV_ERRF_AXI));

    always @(posedge clk) begin
        if (start) begin
            base_reg   <= s_start_base;
            width_reg  <= s_start_width_mbs;
            height_reg <= s_start_height_mbs;
        end
        if (state_reg == S_LAYOUT && layout_ready) begin
            end_reg <= {1'b0, base_reg} + {9'd0, layout_total};
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            start_reg <= 1'b0;
        end else begin
            start_reg <= start;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg         <= S_IDLE;
            aborted_reg       <= 1'b0;
            abort_pending_reg <= 1'b0;
            bounds_error_reg  <= 1'b0;
            axi_error_reg     <= 1'b0;
        end else begin
            if (burst_bounds_error) begin
                bounds_error_reg <= 1'b1;
            end
            if (state_reg == S_IDLE || state_reg == S_DRAIN) begin
                abort_pending_reg <= 1'b0;
            end else if (abort_request && (state_reg == S_LAYOUT || state_reg == S_RUN)) begin
                abort_pending_reg <= 1'b1;
            end
            if (burst_axi_error) begin
                axi_error_reg <= 1'b1;
            end
            case (state_reg)
                S_IDLE: begin
                    if (s_start_valid) begin
                        state_reg        <= S_LAYOUT;
                        aborted_reg      <= 1'b0;
                        bounds_error_reg <= 1'b0;
                        axi_error_reg    <= 1'b0;
                    end
                end
                S_LAYOUT: begin
                    if (layout_ready) begin
                        state_reg <= S_RUN;
                    end
                end
                S_RUN: begin
                    if (abort_request || abort_pending_reg) begin
                        state_reg   <= S_DRAIN;
                        aborted_reg <= 1'b1;
                    end else if (all_done) begin
                        state_reg <= S_DONE;
                    end
                end
                S_DRAIN: begin
                    if (fill_start) begin
                        state_reg <= S_FILL;
                    end
                end
                S_FILL: begin
                    if (fill_end) begin
                        state_reg <= S_FLUSH;
                    end
                end
                S_FLUSH: begin
                    if (all_done && idle_pipe) begin
                        state_reg <= S_DONE;
                    end
                end
                S_DONE: begin
                    if (m_done_ready) begin
                        state_reg <= S_IDLE;
                    end
                end
                default: state_reg <= S_IDLE;
            endcase
        end
    end

    // verilator lint_off UNUSEDSIGNAL
    wire unused = &{1'b0, s_tile_last, m_wb_bid};
    // verilator lint_on UNUSEDSIGNAL
endmodule
