// ============================================================================
// lv_wb_source_formal.sv : write-back source beats against its input streams
// ============================================================================
`include "lv_defs.vh"

module lv_wb_source_formal (
    input wire                     clk,
    input wire                     start_in,
    input wire                     running_in,
    input wire [    `LV_MBX_W-1:0] width_in,
    input wire [    `LV_MBY_W-1:0] height_in,
    input wire [   `LV_TROW_W-1:0] luma_done,
    input wire [   `LV_TROW_W-1:0] chroma_done,
    input wire                     s_tile_valid,
    input wire                     s_tile_plane,
    input wire [    `LV_MBX_W-1:0] s_tile_x,
    input wire [   `LV_TROW_W-1:0] s_tile_row,
    input wire                     s_tile_half,
    input wire                     s_mrec_valid,
    input wire [ `LV_MBADDR_W-1:0] s_mrec_mb_addr,
    input wire [              1:0] s_mrec_beat,
    input wire                     s_mrec_last,
    input wire                     m_comp_ready,
    input wire                     m_beat_ready,
    input wire                     watch_plane,
    input wire [    `LV_MBX_W-1:0] watch_x,
    input wire [   `LV_TROW_W-1:0] watch_row,
    input wire                     watch_half,
    input wire [ `LV_MBADDR_W-1:0] watch_mb,
    input wire [              1:0] watch_beat
);
    localparam MBADDR_W = `LV_MBADDR_W;
    localparam KIND_LUMA = 2'd0;
    localparam KIND_CHROMA = 2'd1;
    localparam KIND_MOTION = 2'd2;

    // ------------------------------------------------------------------------
    // Reset in the first cycle, then one picture of 1 to 4 by 1 to 3 MBs
    // ------------------------------------------------------------------------
    reg init_reg = 1'b0;
    reg started_reg = 1'b0;
    reg [`LV_MBX_W-1:0] width_reg;
    reg [`LV_MBY_W-1:0] height_reg;
    reg watch_plane_reg;
    reg [`LV_MBX_W-1:0] watch_x_reg;
    reg [`LV_TROW_W-1:0] watch_row_reg;
    reg watch_half_reg;
    reg [MBADDR_W-1:0] watch_mb_reg;
    reg [1:0] watch_beat_reg;

    wire rst_n = init_reg;
    wire start = rst_n && start_in && !started_reg;
    wire running = started_reg && running_in;

    always @(posedge clk) begin
        init_reg <= 1'b1;
        if (start) begin
            started_reg <= 1'b1;
        end
        if (!init_reg) begin
            width_reg       <= width_in;
            height_reg      <= height_in;
            watch_plane_reg <= watch_plane;
            watch_x_reg     <= watch_x;
            watch_row_reg   <= watch_row;
            watch_half_reg  <= watch_half;
            watch_mb_reg    <= watch_mb;
            watch_beat_reg  <= watch_beat;
        end
    end

    always @(*) begin
        if (init_reg) begin
            assume (width_reg >= 1 && width_reg <= 4);
            assume (height_reg >= 1 && height_reg <= 3);
        end
    end

    // ------------------------------------------------------------------------
    // Unit under proof, running with no abort fill and the compressed copy off
    // ------------------------------------------------------------------------
    wire                       s_tile_ready;
    wire                       s_mrec_ready;
    wire                       fill_end;
    wire                       fill_copy;
    wire                       comp_wait;
    wire                       m_comp_valid;
    wire [`LV_TILE_BEAT_W-1:0] m_comp_data;
    wire                       m_comp_plane;
    wire [      `LV_MBX_W-1:0] m_comp_x;
    wire [     `LV_TROW_W-1:0] m_comp_row;
    wire                       m_comp_half;
    wire                       m_beat_valid;
    wire [                1:0] m_beat_kind;
    wire [                1:0] m_beat_section;
    wire                       m_beat_chroma;
    wire [     `LV_TROW_W-1:0] m_beat_row;
    wire [      `LV_MBX_W-1:0] m_beat_x;
    wire [                1:0] m_beat_index;
    wire                       m_beat_unit_last;
    wire                       m_beat_upper;
    wire [     `LV_MEM_DW-1:0] m_beat_data;
    wire [       MBADDR_W-1:0] m_beat_mb_addr;

    lv_wb_source #(
        .HAS_RC(1)
    ) u_dut (
        .clk             (clk),
        .rst_n           (rst_n),
        .start           (start),
        .running         (running),
        .filling         (1'b0),
        .sinking         (1'b0),
        .fill_start      (1'b0),
        .writes_idle     (1'b0),
        .rc              (1'b0),
        .width_mbs       (width_reg),
        .height_mbs      (height_reg),
        .luma_done       (luma_done),
        .chroma_done     (chroma_done),
        .luma_read_row   (),
        .luma_read_raw   ({`LV_MBX_W{1'b0}}),
        .luma_read_comp  ({`LV_MBX_W{1'b0}}),
        .chroma_read_row (),
        .chroma_read_raw ({`LV_MBX_W{1'b0}}),
        .chroma_read_comp({`LV_MBX_W{1'b0}}),
        .fill_end        (fill_end),
        .fill_copy       (fill_copy),
        .fill_rows_valid (),
        .fill_first_row  (),
        .fill_first_col  (),
        .comp_wait       (comp_wait),
        .s_tile_valid    (s_tile_valid),
        .s_tile_ready    (s_tile_ready),
        .s_tile_data     ({`LV_TILE_BEAT_W{1'b0}}),
        .s_tile_plane    (s_tile_plane),
        .s_tile_x        (s_tile_x),
        .s_tile_row      (s_tile_row),
        .s_tile_half     (s_tile_half),
        .s_mrec_valid    (s_mrec_valid),
        .s_mrec_ready    (s_mrec_ready),
        .s_mrec_data     ({`LV_MEM_DW{1'b0}}),
        .s_mrec_mb_addr  (s_mrec_mb_addr),
        .s_mrec_beat     (s_mrec_beat),
        .s_mrec_last     (s_mrec_last),
        .m_comp_valid    (m_comp_valid),
        .m_comp_ready    (m_comp_ready),
        .m_comp_data     (m_comp_data),
        .m_comp_plane    (m_comp_plane),
        .m_comp_x        (m_comp_x),
        .m_comp_row      (m_comp_row),
        .m_comp_half     (m_comp_half),
        .m_beat_valid    (m_beat_valid),
        .m_beat_ready    (m_beat_ready),
        .m_beat_kind     (m_beat_kind),
        .m_beat_section  (m_beat_section),
        .m_beat_chroma   (m_beat_chroma),
        .m_beat_row      (m_beat_row),
        .m_beat_x        (m_beat_x),
        .m_beat_index    (m_beat_index),
        .m_beat_unit_last(m_beat_unit_last),
        .m_beat_upper    (m_beat_upper),
        .m_beat_data     (m_beat_data),
        .m_beat_mb_addr  (m_beat_mb_addr)
    );

    // ------------------------------------------------------------------------
    // Tiles as deblocking sends them: inside the picture, each once, half 0
    // then half 1 of the same tile
    // ------------------------------------------------------------------------
    wire tile_take = s_tile_valid && s_tile_ready;
    reg half_open_reg;
    reg half_plane_reg;
    reg [`LV_MBX_W-1:0] half_x_reg;
    reg [`LV_TROW_W-1:0] half_row_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            half_open_reg <= 1'b0;
        end else if (tile_take) begin
            half_open_reg  <= !s_tile_half;
            half_plane_reg <= s_tile_plane;
            half_x_reg     <= s_tile_x;
            half_row_reg   <= s_tile_row;
        end
    end

    wire in_watch_tile = s_tile_plane == watch_plane_reg && s_tile_x == watch_x_reg &&
        s_tile_row == watch_row_reg && s_tile_half == watch_half_reg;
    reg [1:0] tile_in_reg;

    always @(*) begin
        if (s_tile_valid) begin
            assume (started_reg);
            assume (s_tile_x < width_reg);
            assume (s_tile_row < (s_tile_plane ? {1'b0, height_reg, 1'b0} :
                                  {height_reg, 2'b00}));
            assume (s_tile_half == half_open_reg);
            if (half_open_reg) begin
                assume (s_tile_plane == half_plane_reg && s_tile_x == half_x_reg &&
                        s_tile_row == half_row_reg);
            end
            if (in_watch_tile) begin
                assume (tile_in_reg == 2'd0);
            end
        end
    end

    // ------------------------------------------------------------------------
    // Records as the MV unit sends them: in MB address order, beats 0 to 3,
    // beat 3 last
    // ------------------------------------------------------------------------
    wire mrec_take = s_mrec_valid && s_mrec_ready;
    reg [MBADDR_W-1:0] record_in_reg;
    reg [1:0] beat_in_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            record_in_reg <= {MBADDR_W{1'b0}};
            beat_in_reg   <= 2'd0;
        end else if (mrec_take) begin
            beat_in_reg <= beat_in_reg + 2'd1;
            if (beat_in_reg == 2'd3) begin
                record_in_reg <= record_in_reg + 1'b1;
            end
        end
    end

    always @(*) begin
        if (s_mrec_valid) begin
            assume (started_reg);
            assume (s_mrec_mb_addr == record_in_reg);
            assume (record_in_reg < width_reg * height_reg);
            assume (s_mrec_beat == beat_in_reg);
            assume (s_mrec_last == (beat_in_reg == 2'd3));
        end
    end

    // ------------------------------------------------------------------------
    // Beats handed on, and those of the watched tile half and record beat
    // ------------------------------------------------------------------------
    wire beat_take = m_beat_valid && m_beat_ready;
    wire beat_motion = m_beat_kind == KIND_MOTION;
    wire out_watch_tile = !beat_motion && m_beat_chroma == watch_plane_reg &&
        m_beat_x == watch_x_reg && m_beat_row == watch_row_reg &&
        m_beat_index == {1'b0, watch_half_reg};
    wire in_watch_mrec = s_mrec_mb_addr == watch_mb_reg && s_mrec_beat == watch_beat_reg;
    wire out_watch_mrec = beat_motion && m_beat_mb_addr == watch_mb_reg &&
        m_beat_index == watch_beat_reg;

    reg [MBADDR_W-1:0] record_out_reg;
    reg [1:0] beat_out_reg;
    reg [1:0] tile_out_reg;
    reg [1:0] mrec_in_reg;
    reg [1:0] mrec_out_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            record_out_reg <= {MBADDR_W{1'b0}};
            beat_out_reg   <= 2'd0;
            tile_in_reg    <= 2'd0;
            tile_out_reg   <= 2'd0;
            mrec_in_reg    <= 2'd0;
            mrec_out_reg   <= 2'd0;
        end else begin
            if (beat_take && beat_motion) begin
                beat_out_reg <= beat_out_reg + 2'd1;
                if (beat_out_reg == 2'd3) begin
                    record_out_reg <= record_out_reg + 1'b1;
                end
            end
            if (tile_take && in_watch_tile && tile_in_reg != 2'd3) begin
                tile_in_reg <= tile_in_reg + 2'd1;
            end
            if (beat_take && out_watch_tile && tile_out_reg != 2'd3) begin
                tile_out_reg <= tile_out_reg + 2'd1;
            end
            if (mrec_take && in_watch_mrec && mrec_in_reg != 2'd3) begin
                mrec_in_reg <= mrec_in_reg + 2'd1;
            end
            if (beat_take && out_watch_mrec && mrec_out_reg != 2'd3) begin
                mrec_out_reg <= mrec_out_reg + 2'd1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // F1: every beat as the burst unit's proof assumes it, each beat once
    // ------------------------------------------------------------------------
    always @(*) begin
        if (rst_n && m_beat_valid) begin
            f1_running: assert (running);
            f1_raw: assert (m_beat_section == 2'd0 && m_beat_kind != 2'd3 && !m_beat_upper);
            f1_plane: assert (beat_motion || m_beat_chroma == (m_beat_kind == KIND_CHROMA));
            if (!beat_motion) begin
                f1_tile_x: assert (m_beat_x < width_reg);
                f1_tile_row: assert (m_beat_row < (m_beat_chroma ? {1'b0, height_reg, 1'b0} :
                                                   {height_reg, 2'b00}));
                f1_tile_last: assert (!m_beat_index[1] && m_beat_unit_last == m_beat_index[0]);
            end else begin
                f1_mrec_mb: assert (m_beat_mb_addr < width_reg * height_reg);
                f1_mrec_place: assert (m_beat_x < width_reg && {8'd0, m_beat_row} * width_reg +
                                       {8'd0, m_beat_x} == m_beat_mb_addr);
                f1_mrec_last: assert (m_beat_unit_last == (m_beat_index == 2'd3));
            end
        end
        if (rst_n) begin
            f1_tile_once: assert (tile_out_reg <= tile_in_reg && tile_in_reg <= 2'd1);
            f1_mrec_once: assert (mrec_out_reg <= mrec_in_reg && mrec_in_reg <= 2'd1);
        end
    end

    // ------------------------------------------------------------------------
    // Invariants: record counters and the contents of both input registers
    // ------------------------------------------------------------------------
    wire tile_out_valid = u_dut.u_tile_in.out_valid_reg;
    wire tile_skid_valid = u_dut.u_tile_in.skid_valid_reg;
    wire mrec_out_valid = u_dut.u_mrec_in.out_valid_reg;
    wire mrec_skid_valid = u_dut.u_mrec_in.skid_valid_reg;
    localparam TILE_W = `LV_TILE_BEAT_W + 1 + `LV_MBX_W + `LV_TROW_W + 1;
    localparam MREC_W = `LV_MEM_DW + MBADDR_W + 3;
    wire [TILE_W-1:0] tile_out_data = u_dut.u_tile_in.out_data_reg;
    wire [TILE_W-1:0] tile_skid_data = u_dut.u_tile_in.skid_data_reg;
    wire [MREC_W-1:0] mrec_out_data = u_dut.u_mrec_in.out_data_reg;
    wire [MREC_W-1:0] mrec_skid_data = u_dut.u_mrec_in.skid_data_reg;

    function automatic tile_ok(input [TILE_W-1:0] entry);
        reg plane;
        reg [`LV_MBX_W-1:0] x;
        reg [`LV_TROW_W-1:0] row;
        begin
            plane = entry[1+`LV_MBX_W+`LV_TROW_W];
            x = entry[1+`LV_TROW_W+:`LV_MBX_W];
            row = entry[1+:`LV_TROW_W];
            tile_ok = x < width_reg &&
                row < (plane ? {1'b0, height_reg, 1'b0} : {height_reg, 2'b00});
        end
    endfunction

    function automatic [MBADDR_W+2:0] mrec_pos(input [MREC_W-1:0] entry);
        mrec_pos = entry[MBADDR_W+2:0];
    endfunction

    function automatic tile_watched(input [TILE_W-1:0] entry);
        tile_watched = entry[0+:1+`LV_TROW_W+`LV_MBX_W+1] ==
            {watch_plane_reg, watch_x_reg, watch_row_reg, watch_half_reg};
    endfunction

    function automatic mrec_watched(input [MREC_W-1:0] entry);
        mrec_watched = entry[1+:MBADDR_W+2] == {watch_mb_reg, watch_beat_reg};
    endfunction

    // Record position, beat and last flag of the count after n beats
    function automatic [MBADDR_W+2:0] mrec_at(input [MBADDR_W-1:0] record, input [1:0] beat);
        mrec_at = {record, beat, beat == 2'd3};
    endfunction

    wire [MBADDR_W-1:0] record_out_next = record_out_reg + (beat_out_reg == 2'd3);
    wire [1:0] beat_out_next = beat_out_reg + 2'd1;

    always @(*) begin
        if (rst_n) begin
            i_started: assert (started_reg || !tile_out_valid && !mrec_out_valid);
            i_unstarted: assert (started_reg || record_in_reg == 0 && beat_in_reg == 2'd0 &&
                                 record_out_reg == 0 && beat_out_reg == 2'd0 &&
                                 tile_in_reg == 2'd0 && tile_out_reg == 2'd0 &&
                                 mrec_in_reg == 2'd0 && mrec_out_reg == 2'd0);
            i_skid: assert (!tile_skid_valid || tile_out_valid);
            i_mskid: assert (!mrec_skid_valid || mrec_out_valid);
            i_tile_out: assert (!tile_out_valid || tile_ok(tile_out_data));
            i_tile_skid: assert (!tile_skid_valid || tile_ok(tile_skid_data));
            i_next: assert (u_dut.mrec_next_reg == record_out_reg &&
                            u_dut.mrec_col_reg < width_reg &&
                            {8'd0, u_dut.mrec_row_reg} * width_reg + {8'd0, u_dut.mrec_col_reg} ==
                            u_dut.mrec_next_reg);
            i_lock: assert (u_dut.lock_mrec_reg == (beat_out_reg != 2'd0));
            i_mrec_out: assert (!mrec_out_valid ||
                                mrec_pos(mrec_out_data) == mrec_at(record_out_reg, beat_out_reg));
            i_mrec_skid: assert (!mrec_skid_valid ||
                                 mrec_pos(mrec_skid_data) == mrec_at(record_out_next, beat_out_next));
            i_mrec_in: assert ({record_in_reg, beat_in_reg} == {record_out_reg, beat_out_reg} +
                               {{MBADDR_W{1'b0}}, mrec_out_valid} +
                               {{MBADDR_W{1'b0}}, mrec_skid_valid});
            i_record_in: assert (record_in_reg < width_reg * height_reg ||
                                 record_in_reg == width_reg * height_reg && beat_in_reg == 2'd0);
            i_watch_tile: assert (tile_in_reg == tile_out_reg +
                                  {1'b0, tile_out_valid && tile_watched(tile_out_data)} +
                                  {1'b0, tile_skid_valid && tile_watched(tile_skid_data)});
            i_watch_mrec: assert (mrec_in_reg == mrec_out_reg +
                                  {1'b0, mrec_out_valid && mrec_watched(mrec_out_data)} +
                                  {1'b0, mrec_skid_valid && mrec_watched(mrec_skid_data)});
            i_watch_taken: assert ((mrec_in_reg != 2'd0) ==
                                   ({watch_mb_reg, watch_beat_reg} < {record_in_reg, beat_in_reg}));
            i_watch_past: assert ((mrec_out_reg != 2'd0) ==
                                  ({watch_mb_reg, watch_beat_reg} < {record_out_reg, beat_out_reg}));
        end
    end

    // ------------------------------------------------------------------------
    // Cover: a tile's second half and a record's last beat handed on
    // ------------------------------------------------------------------------
    always @(*) begin
        if (rst_n) begin
            c_tile: cover (beat_take && !beat_motion && m_beat_unit_last && m_beat_row != 0);
            c_mrec: cover (beat_take && beat_motion && m_beat_unit_last && m_beat_row != 0);
        end
    end

    // verilator lint_off UNUSEDSIGNAL
    wire unused = &{1'b0, fill_end, fill_copy, comp_wait, m_comp_valid, m_comp_data, m_comp_plane,
        m_comp_x, m_comp_row, m_comp_half, m_beat_data};
    // verilator lint_on UNUSEDSIGNAL
endmodule
