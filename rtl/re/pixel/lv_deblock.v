// ============================================================================
// lv_deblock.v : deblocking filter and tile output
// ============================================================================
`include "lv_defs.vh"

module lv_deblock #(
    parameter MAX_WIDTH_MBS = `LV_MAX_WIDTH_MBS,
    parameter LINE_ADDR_W   = (MAX_WIDTH_MBS <= 2) ? 1 : $clog2(MAX_WIDTH_MBS)
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [      `LV_MBX_W-1:0] pic_width_mbs,
    input  wire [      `LV_MBY_W-1:0] pic_height_mbs,
    // Reconstructed blocks
    input  wire                       s_rec_valid,
    output wire                       s_rec_ready,
    input  wire [`LV_PRED_BEAT_W-1:0] s_rec_data,
    input  wire [ `LV_PRED_BLK_W-1:0] s_rec_blk,
    input  wire                       s_rec_mb_last,
    input  wire [      `LV_MBI_W-1:0] s_rec_mbi,
    // Motion information
    input  wire                       s_mvi_valid,
    output wire                       s_mvi_ready,
    input  wire [      `LV_MVI_W-1:0] s_mvi_data,
    input  wire [                1:0] s_mvi_quad,
    input  wire                       s_mvi_mb_last,
    // Tiles
    output wire                       m_tile_valid,
    input  wire                       m_tile_ready,
    output wire [`LV_TILE_BEAT_W-1:0] m_tile_data,
    output wire                       m_tile_plane,
    output wire [      `LV_MBX_W-1:0] m_tile_x,
    output wire [     `LV_TROW_W-1:0] m_tile_row,
    output wire                       m_tile_half,
    output wire                       m_tile_last
);
    integer k;
    genvar g;

    // ------------------------------------------------------------------------
    // Constants
    // ------------------------------------------------------------------------
    // Indices 52 to 63 never occur and repeat the last entry
    localparam [383:0] QPC = {
        {12{6'd39}},
        24'h9e79e7,
        96'h9a69a59659248e38a286081f,
        192'h79d75c6da6585d65544d24503ce34c2ca2481c61440c2040
    };

    // Filter states
    localparam F_IDLE = 4'd0;
    localparam F_READ = 4'd1;
    localparam F_XFER = 4'd2;
    localparam F_OPS = 4'd3;
    localparam F_DRAIN = 4'd4;
    localparam F_SHIFT = 4'd5;
    localparam F_FLUSH = 4'd6;
    localparam F_BOTTOM = 4'd7;
    localparam F_BOTTOM_WAIT = 4'd8;

    // Operation groups, in issue order
    localparam OPS = 48;

    localparam TOP_W = 16 + 6 + 6 + 6 + 4 + 1 + 20 + 256;

    // ------------------------------------------------------------------------
    // MB slots
    // ------------------------------------------------------------------------
    // Four slots rotate through the roles input, current, left and output.
    // The input slot follows the current one, and a job of the output unit
    // holds one of the two slots before it.
    reg  [           1:0] cur_slot_reg;
    wire [           1:0] in_slot = cur_slot_reg + 2'd1;
    wire [           1:0] left_slot = cur_slot_reg - 2'd1;

    // ------------------------------------------------------------------------
    // Input MB
    // ------------------------------------------------------------------------
    reg  [ `LV_MVI_W-1:0] in_mvi_reg                                   [0:3];
    reg  [ `LV_MBI_W-1:0] in_mbi_reg;
    reg                   in_rec_done_reg;
    reg                   in_mvi_done_reg;
    wire                  in_full = in_rec_done_reg && in_mvi_done_reg;
    reg  [           3:0] state_reg;
    reg  [ `LV_MBX_W-1:0] mb_x_reg;
    reg  [     TOP_W-1:0] info_top_reg;

    wire [`LV_KIND_W-1:0] in_kind = in_mbi_reg[`LV_MBI_KIND];
    // Column bits above the line buffer's depth are unused in narrow builds.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [ `LV_MBX_W-1:0] in_x = in_mbi_reg[`LV_MBI_X];
    /* verilator lint_on UNUSEDSIGNAL */

    assign s_rec_ready = !in_rec_done_reg;
    assign s_mvi_ready = !in_mvi_done_reg;

    // Block address in the slot, rows counted from block row -1
    wire rec_chroma = s_rec_blk[4];
    wire [1:0] rec_bx = rec_chroma ? {1'b0, s_rec_blk[0]} : {s_rec_blk[2], s_rec_blk[0]};
    wire [2:0] rec_row = (rec_chroma ? {2'b00, s_rec_blk[1]} : {1'b0, s_rec_blk[3], s_rec_blk[1]}) +
        3'd1;
    wire [3:0] rec_addr = rec_chroma ? 4'd10 + {3'd0, s_rec_blk[2]} * 4'd3 + {1'b0, rec_row} :
        {rec_row, rec_bx[1]};
    wire rec_we = s_rec_valid && s_rec_ready;

    always @(posedge clk) begin
        if (rec_we) begin
            in_mbi_reg <= s_rec_mbi;
        end
        if (s_mvi_valid && s_mvi_ready) begin
            in_mvi_reg[s_mvi_quad] <= s_mvi_data;
        end
    end

    wire take_in = (state_reg == F_XFER);

    always @(posedge clk) begin
        if (!rst_n) begin
            in_rec_done_reg <= 1'b0;
            in_mvi_done_reg <= 1'b0;
        end else begin
            if (rec_we && s_rec_mb_last) begin
                in_rec_done_reg <= 1'b1;
            end else if (take_in) begin
                in_rec_done_reg <= 1'b0;
            end
            if (s_mvi_valid && s_mvi_ready && s_mvi_mb_last) begin
                in_mvi_done_reg <= 1'b1;
            end else if (take_in) begin
                in_mvi_done_reg <= 1'b0;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Line buffers: four bottom rows per MB column, and bottom-row information
    // ------------------------------------------------------------------------
    // A pixel line word holds the luma blocks 0-3, then Cb 0-1 and Cr 0-1.
    wire                   lb_rd_en;
    reg  [LINE_ADDR_W-1:0] lb_rd_addr_reg;
    wire                   lb_wr_en;
    wire [LINE_ADDR_W-1:0] lb_wr_addr;
    wire [         1023:0] lb_wr_data;
    wire [         1023:0] lb_rd_data;
    wire                   info_wr_en;
    wire [      TOP_W-1:0] info_wr_data;
    wire [      TOP_W-1:0] info_rd_data;

    lv_ram_tp #(
        .WIDTH(1024),
        .DEPTH(MAX_WIDTH_MBS)
    ) u_pixel_line (
        .clk    (clk),
        .wr_en  (lb_wr_en),
        .wr_addr(lb_wr_addr),
        .wr_data(lb_wr_data),
        .rd_en  (lb_rd_en),
        .rd_addr(lb_rd_addr_reg),
        .rd_data(lb_rd_data)
    );

    lv_ram_tp #(
        .WIDTH(TOP_W),
        .DEPTH(MAX_WIDTH_MBS)
    ) u_info_line (
        .clk    (clk),
        .wr_en  (info_wr_en),
        .wr_addr(mb_x_reg[LINE_ADDR_W-1:0]),
        .wr_data(info_wr_data),
        .rd_en  (lb_rd_en),
        .rd_addr(lb_rd_addr_reg),
        .rd_data(info_rd_data)
    );

    // ------------------------------------------------------------------------
    // Parameters of the current MB and of the MB to its left
    // ------------------------------------------------------------------------
    reg [`LV_MBY_W-1:0] mb_y_reg;
    reg cur_intra_reg;
    reg cur_t8x8_reg;
    reg [15:0] cur_nz_reg;
    reg [5:0] cur_qp_reg;
    reg [5:0] cur_qpc_reg[0:1];
    reg [15:0] cur_slice_reg;
    reg [1:0] cur_idc_reg;
    reg [3:0] cur_alpha_reg;
    reg [3:0] cur_beta_reg;
    reg [5:0] cur_qpi_reg[0:1];
    reg [`LV_MVI_W-1:0] cur_mvi_reg[0:3];

    reg left_intra_reg;
    reg [15:0] left_nz_reg;
    reg [5:0] left_qp_reg;
    reg [5:0] left_qpc_reg[0:1];
    reg [15:0] left_slice_reg;
    reg [`LV_MVI_W-1:0] left_mvi_reg[0:3];

    wire [15:0] top_slice = info_top_reg[15:0];

    wire in_pcm = (in_kind == `LV_KIND_I_PCM);
    wire in_intra = (in_kind == `LV_KIND_I_NXN) || (in_kind == `LV_KIND_I_16X16) || in_pcm;
    wire [15:0] in_nz = in_mbi_reg[`LV_MBI_NZ_LUMA];
    wire in_t8x8 = in_mbi_reg[`LV_MBI_T8X8];

    // Coded flags for 8x8 transform MBs cover the whole 8x8 block
    wire [15:0] in_nz_eff = in_t8x8 ? {{4{|in_nz[15:12]}}, {4{|in_nz[11:8]}},
        {4{|in_nz[7:4]}}, {4{|in_nz[3:0]}}} : in_nz;

    wire [`LV_MBX_W-1:0] last_x = pic_width_mbs - 1'b1;
    wire [`LV_MBY_W-1:0] last_y = pic_height_mbs - 1'b1;

    // Edge controls of the current MB
    wire left_present = (mb_x_reg != {`LV_MBX_W{1'b0}});
    wire internal_on = (cur_idc_reg != 2'd1);
    wire left_on = left_present && internal_on &&
        !((cur_idc_reg == 2'd2) && (left_slice_reg != cur_slice_reg));
    wire top_on = (mb_y_reg != {`LV_MBY_W{1'b0}}) && internal_on &&
        !((cur_idc_reg == 2'd2) && (top_slice != cur_slice_reg));

    // ------------------------------------------------------------------------
    // Edge strengths and thresholds
    // ------------------------------------------------------------------------
    reg [5:0] op_reg;
    wire op_issue = (state_reg == F_OPS);

    wire [11:0] filt_strength;
    wire [19:0] filt_tc0;
    wire [7:0] filt_alpha;
    wire [4:0] filt_beta;
    wire filt_chroma;
    wire filt_edge_on;

    lv_deblock_edge #(
        .TOP_W(TOP_W)
    ) u_edge (
        .clk          (clk),
        .op           (op_reg),
        .internal_on  (internal_on),
        .left_on      (left_on),
        .top_on       (top_on),
        .cur_intra    (cur_intra_reg),
        .cur_t8x8     (cur_t8x8_reg),
        .cur_nz       (cur_nz_reg),
        .cur_qp       (cur_qp_reg),
        .cur_qpc      ({cur_qpc_reg[1], cur_qpc_reg[0]}),
        .cur_alpha    (cur_alpha_reg),
        .cur_beta     (cur_beta_reg),
        .cur_mvi      ({cur_mvi_reg[3], cur_mvi_reg[2], cur_mvi_reg[1], cur_mvi_reg[0]}),
        .left_intra   (left_intra_reg),
        .left_nz      (left_nz_reg),
        .left_qp      (left_qp_reg),
        .left_qpc     ({left_qpc_reg[1], left_qpc_reg[0]}),
        .left_mvi     ({left_mvi_reg[3], left_mvi_reg[2], left_mvi_reg[1], left_mvi_reg[0]}),
        .top_info     (info_top_reg),
        .filt_strength(filt_strength),
        .filt_tc0     (filt_tc0),
        .filt_alpha   (filt_alpha),
        .filt_beta    (filt_beta),
        .filt_chroma  (filt_chroma),
        .filt_edge_on (filt_edge_on)
    );

    // ------------------------------------------------------------------------
    // Block reads, filters and write-backs
    // ------------------------------------------------------------------------
    wire [255:0] filt_lines;
    wire [255:0] filtered;
    wire         lines_busy;
    wire [  1:0] lines_we;
    wire [  3:0] lines_wr_slot;
    wire [  7:0] lines_wr_addr;
    wire [255:0] lines_wr_data;
    wire [  1:0] work_rd_en;
    wire [  3:0] work_rd_slot;
    wire [  7:0] work_rd_addr;
    wire [255:0] work_rd_data;

    lv_deblock_lines u_lines (
        .clk         (clk),
        .rst_n       (rst_n),
        .op_valid    (op_issue),
        .op          (op_reg),
        .cur_slot    (cur_slot_reg),
        .left_slot   (left_slot),
        .left_present(left_present),
        .filt_lines  (filt_lines),
        .filt_edge_on(filt_edge_on),
        .filtered    (filtered),
        .busy        (lines_busy),
        .work_we     (lines_we),
        .work_wr_slot(lines_wr_slot),
        .work_wr_addr(lines_wr_addr),
        .work_wr_data(lines_wr_data),
        .work_rd_en  (work_rd_en),
        .work_rd_slot(work_rd_slot),
        .work_rd_addr(work_rd_addr),
        .work_rd_data(work_rd_data)
    );

    generate
        for (g = 0; g < 4; g = g + 1) begin : g_filter
            lv_deblock_filter u_filter (
                .clk        (clk),
                .in_samples (filt_lines[64*g+:64]),
                .strength   (filt_strength[3*g+:3]),
                .chroma     (filt_chroma),
                .alpha      (filt_alpha),
                .beta       (filt_beta),
                .tc0        (filt_tc0[5*g+:5]),
                .out_samples(filtered[64*g+:64])
            );
        end
    endgenerate

    // The top row comes from the line buffer, two blocks a cycle, in the first
    // four operation cycles: luma 0-1, luma 2-3, Cb 0-1, Cr 0-1. The first
    // write-back of the operations comes a cycle after the last of these, and
    // the first operation to read the top row is number 24.
    wire top_fill = op_issue && (op_reg < 6'd4);
    wire [  3:0] top_addr = (op_reg[1:0] == 2'd0) ? 4'd0 : (op_reg[1:0] == 2'd1) ? 4'd1 :
        (op_reg[1:0] == 2'd2) ? 4'd10 : 4'd13;
    wire [1:0] work_we = top_fill ? 2'b11 : lines_we;
    wire [3:0] work_wr_slot = top_fill ? {cur_slot_reg, cur_slot_reg} : lines_wr_slot;
    wire [7:0] work_wr_addr = top_fill ? {top_addr, top_addr} : lines_wr_addr;
    wire [255:0] work_wr_data = top_fill ? lb_rd_data[256*op_reg[1:0]+:256] : lines_wr_data;

    // ------------------------------------------------------------------------
    // Block store
    // ------------------------------------------------------------------------
    wire out_rd_en;
    wire [1:0] out_slot;
    wire [3:0] out_addr;
    wire [255:0] out_rd_data;

    lv_deblock_store u_store (
        .clk         (clk),
        .in_we       (rec_we),
        .in_slot     (in_slot),
        .in_parity   (rec_bx[0] ^ rec_row[0]),
        .in_addr     (rec_addr),
        .in_data     (s_rec_data),
        .work_we     (work_we),
        .work_wr_slot(work_wr_slot),
        .work_wr_addr(work_wr_addr),
        .work_wr_data(work_wr_data),
        .work_rd_en  (work_rd_en),
        .work_rd_slot(work_rd_slot),
        .work_rd_addr(work_rd_addr),
        .work_rd_data(work_rd_data),
        .out_rd_en   (out_rd_en),
        .out_slot    (out_slot),
        .out_addr    (out_addr),
        .out_rd_data (out_rd_data)
    );

    // ------------------------------------------------------------------------
    // Output unit
    // ------------------------------------------------------------------------
    wire                 out_busy;
    wire [          1:0] out_busy_slot;
    wire [`LV_MBX_W-1:0] out_busy_x;
    wire                 job_start;
    wire                 bottom_start;
    wire                 out_line_rd_en;


    lv_deblock_out #(
        .LINE_ADDR_W(LINE_ADDR_W)
    ) u_out (
        .clk           (clk),
        .rst_n         (rst_n),
        .pic_width_mbs (pic_width_mbs),
        .pic_height_mbs(pic_height_mbs),
        .job_start     (job_start),
        .job_slot      ((state_reg == F_FLUSH) ? cur_slot_reg : left_slot),
        .job_x         ((state_reg == F_FLUSH) ? mb_x_reg : mb_x_reg - 1'b1),
        .job_y         (mb_y_reg),
        .bottom_start  (bottom_start),
        .busy          (out_busy),
        .busy_slot     (out_busy_slot),
        .busy_x        (out_busy_x),
        .store_rd_en   (out_rd_en),
        .store_slot    (out_slot),
        .store_addr    (out_addr),
        .store_rd_data (out_rd_data),
        .line_wr_en    (lb_wr_en),
        .line_wr_addr  (lb_wr_addr),
        .line_wr_data  (lb_wr_data),
        .line_rd_en    (out_line_rd_en),

        .line_rd_data(lb_rd_data),
        .m_tile_valid(m_tile_valid),
        .m_tile_ready(m_tile_ready),
        .m_tile_data (m_tile_data),
        .m_tile_plane(m_tile_plane),
        .m_tile_x    (m_tile_x),
        .m_tile_row  (m_tile_row),
        .m_tile_half (m_tile_half),
        .m_tile_last (m_tile_last)
    );

    assign lb_rd_en = (state_reg == F_READ) || out_line_rd_en;

    // Both line buffers are read at one address, which comes straight from a
    // register because it reaches every macro. The bottom job sets its column
    // a cycle before each read.
    always @(posedge clk) begin
        if (state_reg == F_IDLE) begin
            lb_rd_addr_reg <= in_x[LINE_ADDR_W-1:0];
        end else if (state_reg == F_BOTTOM_WAIT) begin
            lb_rd_addr_reg <= out_busy_x[LINE_ADDR_W-1:0];
        end
    end

    // ------------------------------------------------------------------------
    // Filter sequencing
    // ------------------------------------------------------------------------
    // An MB waits while its column's line is still to be written by an
    // output job, which happens only in pictures one or two MBs wide.
    wire line_pending = out_busy && (out_busy_x == in_x);
    wire shift_go = (state_reg == F_SHIFT) && (!left_present || !out_busy);
    wire flush_go = (state_reg == F_FLUSH) && !out_busy;
    wire last_mb = (mb_x_reg == last_x) && (mb_y_reg == last_y);

    assign job_start    = (shift_go && left_present) || flush_go;
    assign bottom_start = (state_reg == F_BOTTOM) && !out_busy;

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg    <= F_IDLE;
            op_reg       <= 6'd0;
            cur_slot_reg <= 2'd0;
        end else begin
            case (state_reg)
                F_IDLE: begin
                    if (in_full && !line_pending) begin
                        state_reg <= F_READ;
                    end
                end
                F_READ:  state_reg <= F_XFER;
                F_XFER: begin
                    state_reg    <= F_OPS;
                    op_reg       <= 6'd0;
                    cur_slot_reg <= in_slot;
                end
                F_OPS: begin
                    op_reg <= op_reg + 6'd1;
                    if (op_reg == OPS - 1) begin
                        state_reg <= F_DRAIN;
                    end
                end
                F_DRAIN: begin
                    if (!lines_busy) begin
                        state_reg <= F_SHIFT;
                    end
                end
                F_SHIFT: begin
                    if (shift_go) begin
                        state_reg <= (mb_x_reg == last_x) ? F_FLUSH : F_IDLE;
                    end
                end
                F_FLUSH: begin
                    if (flush_go) begin
                        state_reg <= last_mb ? F_BOTTOM : F_IDLE;
                    end
                end
                F_BOTTOM: begin
                    if (bottom_start) begin
                        state_reg <= F_BOTTOM_WAIT;
                    end
                end
                F_BOTTOM_WAIT: begin
                    if (!out_busy) begin
                        state_reg <= F_IDLE;
                    end
                end
                default: state_reg <= F_IDLE;
            endcase
        end
    end

    // Bottom-row information of the finished MB
    assign info_wr_en = shift_go;
    assign info_wr_data = {
        cur_mvi_reg[3][10+64*3+:64],
        cur_mvi_reg[3][10+64*2+:64],
        cur_mvi_reg[2][10+64*3+:64],
        cur_mvi_reg[2][10+64*2+:64],
        cur_mvi_reg[3][9:0],
        cur_mvi_reg[2][9:0],
        cur_intra_reg,
        cur_nz_reg[15],
        cur_nz_reg[14],
        cur_nz_reg[11],
        cur_nz_reg[10],
        cur_qpc_reg[1],
        cur_qpc_reg[0],
        cur_qp_reg,
        cur_slice_reg
    };

    // MB parameters
    always @(posedge clk) begin
        if (state_reg == F_XFER) begin
            mb_x_reg <= in_mbi_reg[`LV_MBI_X];
            mb_y_reg <= in_mbi_reg[`LV_MBI_Y];
            cur_intra_reg <= in_intra;
            cur_t8x8_reg <= in_t8x8 && !in_pcm;
            cur_nz_reg <= in_nz_eff;
            cur_qp_reg <= in_pcm ? 6'd0 : in_mbi_reg[`LV_MBI_QP];
            cur_slice_reg <= in_mbi_reg[`LV_MBI_SLICE];
            cur_idc_reg <= in_mbi_reg[`LV_MBI_DBK_IDC];
            cur_alpha_reg <= in_mbi_reg[`LV_MBI_ALPHA];
            cur_beta_reg <= in_mbi_reg[`LV_MBI_BETA];
            cur_qpi_reg[0] <= clip_qp(
                $signed(
                    {2'b00, in_pcm ? 6'd0 : in_mbi_reg[`LV_MBI_QP]}
                ) + $signed(
                    {{3{in_mbi_reg[152]}}, in_mbi_reg[`LV_MBI_CQP_OFFSET]})
            );
            cur_qpi_reg[1] <= clip_qp(
                $signed(
                    {2'b00, in_pcm ? 6'd0 : in_mbi_reg[`LV_MBI_QP]}
                ) + $signed(
                    {{3{in_mbi_reg[157]}}, in_mbi_reg[`LV_MBI_CQP_OFFSET2]})
            );
            for (k = 0; k < 4; k = k + 1) begin
                cur_mvi_reg[k] <= in_mvi_reg[k];
            end
            info_top_reg <= info_rd_data;
        end
        if (op_issue && op_reg == 6'd0) begin
            cur_qpc_reg[0] <= QPC[6*cur_qpi_reg[0]+:6];
            cur_qpc_reg[1] <= QPC[6*cur_qpi_reg[1]+:6];
        end
        if (shift_go) begin
            left_intra_reg  <= cur_intra_reg;
            left_nz_reg     <= cur_nz_reg;
            left_qp_reg     <= cur_qp_reg;
            left_qpc_reg[0] <= cur_qpc_reg[0];
            left_qpc_reg[1] <= cur_qpc_reg[1];
            left_slice_reg  <= cur_slice_reg;
            for (k = 0; k < 4; k = k + 1) begin
                left_mvi_reg[k] <= cur_mvi_reg[k];
            end
        end
    end

    function [5:0] clip_qp;
        input signed [7:0] value;
        begin
            clip_qp = (value < 8'sd0) ? 6'd0 : (value > 8'sd51) ? 6'd51 : value[5:0];
        end
    endfunction

    // verilator lint_off UNUSEDSIGNAL
    wire unused = &{1'b0, s_rec_mbi[`LV_MBI_W-1:0], in_mbi_reg, out_busy_slot};
    // verilator lint_on UNUSEDSIGNAL
endmodule
