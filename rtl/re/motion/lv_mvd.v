// ============================================================================
// lv_mvd.v : motion vector derivation
// ============================================================================
`include "lv_defs.vh"

// Waivers: only the fields that motion derivation needs are read from the MB
// information and the concealment entry, whose top bit only marks none.
/* verilator lint_off UNUSEDSIGNAL */
module lv_mvd #(
    parameter MAX_WIDTH_MBS = `LV_MAX_WIDTH_MBS
) (
    input wire clk,
    input wire rst_n,

    // Picture parameters
    input wire [    `LV_MBX_W-1:0] pic_width_mbs,
    input wire [`LV_DPB_CNT_W-1:0] conceal_ref,

    // MB information
    input  wire                 s_mbi_valid,
    output wire                 s_mbi_ready,
    input  wire [`LV_MBI_W-1:0] s_mbi_data,

    // Motion syntax
    input  wire                      s_mvs_valid,
    output wire                      s_mvs_ready,
    input  wire [`LV_REC_WORD_W-1:0] s_mvs_data,
    input  wire [               1:0] s_mvs_kind,
    input  wire                      s_mvs_last,

    // Partition motion to the reference fetch
    output wire                 m_job_valid,
    input  wire                 m_job_ready,
    output wire [`LV_DPB_W-1:0] m_job_entry,
    output wire [ `LV_MV_W-1:0] m_job_mv_x,
    output wire [ `LV_MV_W-1:0] m_job_mv_y,
    output wire [`LV_MBX_W-1:0] m_job_mb_x,
    output wire [`LV_MBY_W-1:0] m_job_mb_y,
    output wire [          1:0] m_job_blk_x,
    output wire [          1:0] m_job_blk_y,
    output wire [          1:0] m_job_width,
    output wire [          1:0] m_job_height,
    output wire                 m_job_mb_last,

    // Motion information to deblocking
    output wire                 m_mvi_valid,
    input  wire                 m_mvi_ready,
    output wire [`LV_MVI_W-1:0] m_mvi_data,
    output wire [          1:0] m_mvi_quad,
    output wire                 m_mvi_mb_last,

    // Motion records to the write-back
    output wire                    m_mrec_valid,
    input  wire                    m_mrec_ready,
    output wire [  `LV_MEM_DW-1:0] m_mrec_data,
    output wire [`LV_MBADDR_W-1:0] m_mrec_mb_addr,
    output wire [             1:0] m_mrec_beat,
    output wire                    m_mrec_last
);
    /* verilator lint_on UNUSEDSIGNAL */
    // ------------------------------------------------------------------------
    // Constants
    // ------------------------------------------------------------------------
    localparam MV_W = `LV_MV_W;
    localparam VEC_W = 2 * MV_W;
    localparam REF_NONE = 6'h3F;
    localparam SLICE_W = 16;
    // Line buffer entry: slice number, then four bottom blocks of {ref, vector}
    localparam BLOCK_W = 6 + VEC_W;
    localparam LINE_W = SLICE_W + 4 * BLOCK_W;
    localparam LINE_ADDR_W = (MAX_WIDTH_MBS <= 2) ? 1 : $clog2(MAX_WIDTH_MBS);

    localparam JOB_W = 4 + VEC_W + 9 + 9 + 2 + 2 + 2 + 2 + 1;

    localparam SHAPE_MEDIAN = 3'd0;
    localparam SHAPE_16X8_TOP = 3'd1;
    localparam SHAPE_16X8_BOTTOM = 3'd2;
    localparam SHAPE_8X16_LEFT = 3'd3;
    localparam SHAPE_8X16_RIGHT = 3'd4;

    // ------------------------------------------------------------------------
    // States
    // ------------------------------------------------------------------------
    localparam STATE_IDLE = 3'd0;
    localparam STATE_READ_FIRST = 3'd1;
    localparam STATE_LOADED = 3'd2;
    localparam STATE_WALK = 3'd3;
    localparam STATE_DRAIN = 3'd4;
    localparam STATE_FINISH = 3'd5;

    reg [2:0] state_reg;

    // ------------------------------------------------------------------------
    // Picture and slice tables
    // ------------------------------------------------------------------------
    reg [`LV_POC_W-1:0] dpb_poc_reg[0:`LV_MAX_DPB-1];
    reg [`LV_MAX_DPB-1:0] dpb_long_reg;
    reg [127:0] list0_reg;
    reg [4:0] table_word_reg;

    wire idle_table_word = (state_reg == STATE_IDLE) && s_mvs_valid
        && ((s_mvs_kind == `LV_MVS_SLICE) || (s_mvs_kind == `LV_MVS_DPB));

    always @(posedge clk) begin
        if (!rst_n) begin
            table_word_reg <= 5'd0;
        end else if (idle_table_word) begin
            table_word_reg <= s_mvs_last ? 5'd0 : table_word_reg + 1'b1;
        end
    end

    always @(posedge clk) begin
        if (idle_table_word) begin
            if (s_mvs_kind == `LV_MVS_DPB) begin
                dpb_poc_reg[table_word_reg[3:0]]  <= s_mvs_data[`LV_PIC_DPB_POC];
                dpb_long_reg[table_word_reg[3:0]] <= s_mvs_data[`LV_PIC_DPB_LONG];
            end else if (table_word_reg == 5'd0) begin
                list0_reg[63:0] <= s_mvs_data;
            end else if (table_word_reg == 5'd1) begin
                list0_reg[127:64] <= s_mvs_data;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Current MB
    // ------------------------------------------------------------------------
    reg [`LV_MBADDR_W-1:0] mb_addr_reg;
    reg [`LV_MBX_W-1:0] mb_x_reg;
    reg [`LV_MBY_W-1:0] mb_y_reg;
    reg [`LV_KIND_W-1:0] mb_kind_reg;
    reg [1:0] mb_part_reg;
    reg mb_conceal_reg;
    reg [SLICE_W-1:0] mb_slice_reg;
    reg [15:0] mb_subs_reg;
    reg [19:0] mb_refs_reg;
    reg group_done_reg;

    wire                    mb_start = (state_reg == STATE_IDLE) && s_mvs_valid
        && (s_mvs_kind == `LV_MVS_MB) && s_mbi_valid;

    wire is_inter = (mb_kind_reg == `LV_KIND_P) && !mb_conceal_reg;
    wire is_skip = (mb_kind_reg == `LV_KIND_P_SKIP) && !mb_conceal_reg;
    wire is_copy = (mb_kind_reg == `LV_KIND_P_SKIP) && mb_conceal_reg;

    always @(posedge clk) begin
        if (mb_start) begin
            mb_addr_reg    <= s_mbi_data[`LV_MBI_ADDR];
            mb_x_reg       <= s_mbi_data[`LV_MBI_X];
            mb_y_reg       <= s_mbi_data[`LV_MBI_Y];
            mb_kind_reg    <= s_mbi_data[`LV_MBI_KIND];
            mb_part_reg    <= s_mbi_data[`LV_MBI_PART];
            mb_conceal_reg <= s_mbi_data[`LV_MBI_CONCEAL];
            mb_slice_reg   <= s_mbi_data[`LV_MBI_SLICE];
            mb_subs_reg    <= s_mvs_data[63:48];
            mb_refs_reg    <= s_mvs_data[19:0];
        end
    end

    // ------------------------------------------------------------------------
    // Line buffer of bottom-row motion, one entry per MB column
    // ------------------------------------------------------------------------
    wire                   line_rd_en;
    wire [LINE_ADDR_W-1:0] line_rd_addr;
    wire [     LINE_W-1:0] line_rd_data;
    wire                   line_wr_en;
    wire [LINE_ADDR_W-1:0] line_wr_addr;
    wire [     LINE_W-1:0] line_wr_data;

    lv_ram_tp #(
        .WIDTH(LINE_W),
        .DEPTH(MAX_WIDTH_MBS)
    ) u_line (
        .clk    (clk),
        .wr_en  (line_wr_en),
        .wr_addr(line_wr_addr),
        .wr_data(line_wr_data),
        .rd_en  (line_rd_en),
        .rd_addr(line_rd_addr),
        .rd_data(line_rd_data)
    );

    // Entries x-1, x and x+1 of the row above. Only the slice number and the
    // last block of entry x-1 are read.
    /* verilator lint_off UNUSEDSIGNAL */
    reg [LINE_W-1:0] window0_reg;
    reg [LINE_W-1:0] window1_reg;
    reg [LINE_W-1:0] window2_reg;
    /* verilator lint_on UNUSEDSIGNAL */

    wire [`LV_MBX_W-1:0] start_x = s_mbi_data[`LV_MBI_X];
    // Column bits above the line buffer's depth are unused in narrow builds.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [`LV_MBX_W-1:0] next_x = start_x + 1'b1;
    /* verilator lint_on UNUSEDSIGNAL */
    assign line_rd_en = mb_start || (state_reg == STATE_READ_FIRST);
    assign line_rd_addr = (mb_start && (start_x != {`LV_MBX_W{1'b0}})) ? next_x[LINE_ADDR_W-1:0] :
        (mb_start ? {LINE_ADDR_W{1'b0}} : {{(LINE_ADDR_W - 1) {1'b0}}, 1'b1});

    always @(posedge clk) begin
        if (mb_start && (start_x != {`LV_MBX_W{1'b0}})) begin
            window0_reg <= window1_reg;
            window1_reg <= window2_reg;
        end
        if (state_reg == STATE_READ_FIRST) begin
            window1_reg <= line_rd_data;
        end
        if (state_reg == STATE_LOADED) begin
            window2_reg <= line_rd_data;
        end
    end

    // Left MB: right column of the previous MB
    reg  [  BLOCK_W-1:0] left_block_reg                [0:3];
    reg  [  SLICE_W-1:0] left_slice_reg;

    // Neighbour MB availability inside the slice
    reg                  avail_left_reg;
    reg                  avail_above_reg;
    reg                  avail_above_left_reg;
    reg                  avail_above_right_reg;

    wire [`LV_MBX_W-1:0] last_x = pic_width_mbs - 1'b1;
    always @(posedge clk) begin
        if (state_reg == STATE_LOADED) begin
            avail_left_reg <= (mb_x_reg != {`LV_MBX_W{1'b0}}) && (left_slice_reg == mb_slice_reg);
            avail_above_reg <= (mb_y_reg != {`LV_MBY_W{1'b0}})
                && (window1_reg[SLICE_W-1:0] == mb_slice_reg);
            avail_above_left_reg <= (mb_x_reg != {`LV_MBX_W{1'b0}})
                && (mb_y_reg != {`LV_MBY_W{1'b0}}) && (window0_reg[SLICE_W-1:0] == mb_slice_reg);
            avail_above_right_reg <= (mb_x_reg != last_x) && (mb_y_reg != {`LV_MBY_W{1'b0}})
                && (line_rd_data[SLICE_W-1:0] == mb_slice_reg);
        end
    end

    // ------------------------------------------------------------------------
    // Blocks of the current MB in raster order
    // ------------------------------------------------------------------------
    reg  [BLOCK_W-1:0] cur_block_reg                         [0:15];
    reg  [       15:0] decoded_reg;

    // ------------------------------------------------------------------------
    // Partition walk
    // ------------------------------------------------------------------------
    reg  [        1:0] quad_reg;
    reg  [        1:0] sub_reg;
    // The prediction direction bits matter only for B sub-MBs
    /* verilator lint_off UNUSEDSIGNAL */

    wire [        3:0] sub_type = mb_subs_reg[4*quad_reg+:4];
    /* verilator lint_on UNUSEDSIGNAL */
    wire [        1:0] sub_shape = sub_type[`LV_SUB_SHAPE];

    // Geometry in 4x4 units: origin, width and height minus one
    reg  [        1:0] part_x;
    reg  [        1:0] part_y;
    reg  [        1:0] part_w;
    reg  [        1:0] part_h;
    reg  [        1:0] ref_slot;
    reg  [        2:0] part_shape;
    reg                last_sub;
    reg                last_part;

    always @(*) begin
        part_x     = 2'd0;
        part_y     = 2'd0;
        part_w     = 2'd3;
        part_h     = 2'd3;
        ref_slot   = quad_reg;
        part_shape = SHAPE_MEDIAN;
        last_sub   = 1'b1;
        last_part  = 1'b1;
        if (is_inter) begin
            case (mb_part_reg)
                `LV_PART_16X8: begin
                    part_y     = {quad_reg[0], 1'b0};
                    part_h     = 2'd1;
                    part_shape = quad_reg[0] ? SHAPE_16X8_BOTTOM : SHAPE_16X8_TOP;
                    last_part  = quad_reg[0];
                end
                `LV_PART_8X16: begin
                    part_x     = {quad_reg[0], 1'b0};
                    part_w     = 2'd1;
                    part_shape = quad_reg[0] ? SHAPE_8X16_RIGHT : SHAPE_8X16_LEFT;
                    last_part  = quad_reg[0];
                end
                `LV_PART_8X8: begin
                    part_x = {quad_reg[0], 1'b0};
                    part_y = {quad_reg[1], 1'b0};
                    part_w = 2'd1;
                    part_h = 2'd1;
                    case (sub_shape)
                        `LV_SHAPE_8X4: begin
                            part_y   = {quad_reg[1], sub_reg[0]};
                            part_h   = 2'd0;
                            last_sub = sub_reg[0];
                        end
                        `LV_SHAPE_4X8: begin
                            part_x   = {quad_reg[0], sub_reg[0]};
                            part_w   = 2'd0;
                            last_sub = sub_reg[0];
                        end
                        `LV_SHAPE_4X4: begin
                            part_x   = {quad_reg[0], sub_reg[0]};
                            part_y   = {quad_reg[1], sub_reg[1]};
                            part_w   = 2'd0;
                            part_h   = 2'd0;
                            last_sub = (sub_reg == 2'd3);
                        end
                        default: begin
                            last_sub = 1'b1;
                        end
                    endcase
                    last_part = last_sub && (quad_reg == 2'd3);
                end
                default: begin
                    ref_slot = 2'd0;
                end
            endcase
        end else begin
            ref_slot = 2'd0;
        end
    end

    wire [4:0] part_ref = is_inter ? mb_refs_reg[5*ref_slot+:5] : 5'd0;

    // ------------------------------------------------------------------------
    // Neighbour fetch
    // ------------------------------------------------------------------------
    // Coordinates are in 4x4 units relative to the MB, -1 to 4.
    function [BLOCK_W:0] neighbour;
        input signed [3:0] nx;
        input signed [3:0] ny;
        input [16*BLOCK_W-1:0] cur_flat;
        input [15:0] decoded;
        input [4*BLOCK_W-1:0] left_flat;
        input [4*BLOCK_W-1:0] above_flat;
        input [BLOCK_W-1:0] above_left;
        input [BLOCK_W-1:0] above_right;
        input [3:0] avail;
        reg [BLOCK_W:0] none;
        integer index;
        begin
            none = {1'b0, REF_NONE, {VEC_W{1'b0}}};
            neighbour = none;
            if (ny < 0) begin
                if (nx < 0) begin
                    neighbour = avail[2] ? {1'b1, above_left} : none;
                end else if (nx < 4) begin
                    index = {{28{nx[3]}}, nx};
                    neighbour = avail[1] ? {1'b1, above_flat[BLOCK_W*index+:BLOCK_W]} : none;
                end else begin
                    neighbour = avail[3] ? {1'b1, above_right} : none;
                end
            end else if (nx < 0) begin
                index = {{28{ny[3]}}, ny};
                neighbour = avail[0] ? {1'b1, left_flat[BLOCK_W*index+:BLOCK_W]} : none;
            end else if (nx < 4) begin
                index = 4 * {{28{ny[3]}}, ny} + {{28{nx[3]}}, nx};
                neighbour = decoded[index] ? {1'b1, cur_flat[BLOCK_W*index+:BLOCK_W]} : none;
            end
        end
    endfunction

    reg [16*BLOCK_W-1:0] cur_flat;
    reg [4*BLOCK_W-1:0] left_flat;
    reg [4*BLOCK_W-1:0] above_flat;
    integer block;
    always @(*) begin
        for (block = 0; block < 16; block = block + 1) begin
            cur_flat[BLOCK_W*block+:BLOCK_W] = cur_block_reg[block];
        end
        for (block = 0; block < 4; block = block + 1) begin
            left_flat[BLOCK_W*block+:BLOCK_W] = left_block_reg[block];
        end
        above_flat = window1_reg[LINE_W-1:SLICE_W];
    end

    wire [3:0] avail_mask = {
        avail_above_right_reg, avail_above_left_reg, avail_above_reg, avail_left_reg
    };
    wire [BLOCK_W-1:0] above_left_block = window0_reg[LINE_W-1-:BLOCK_W];
    wire [BLOCK_W-1:0] above_right_block = window2_reg[SLICE_W+:BLOCK_W];

    wire signed [3:0] x_left = $signed({2'b00, part_x}) - 4'sd1;
    wire signed [3:0] x_here = $signed({2'b00, part_x});
    wire signed [3:0] x_right = $signed({2'b00, part_x}) + $signed({2'b00, part_w}) + 4'sd1;
    wire signed [3:0] y_above = $signed({2'b00, part_y}) - 4'sd1;
    wire signed [3:0] y_here = $signed({2'b00, part_y});

    wire [BLOCK_W:0] fetch_a = neighbour(
        x_left,
        y_here,
        cur_flat,
        decoded_reg,
        left_flat,
        above_flat,
        above_left_block,
        above_right_block,
        avail_mask
    );
    wire [BLOCK_W:0] fetch_b = neighbour(
        x_here,
        y_above,
        cur_flat,
        decoded_reg,
        left_flat,
        above_flat,
        above_left_block,
        above_right_block,
        avail_mask
    );
    wire [BLOCK_W:0] fetch_c = neighbour(
        x_right,
        y_above,
        cur_flat,
        decoded_reg,
        left_flat,
        above_flat,
        above_left_block,
        above_right_block,
        avail_mask
    );
    wire [BLOCK_W:0] fetch_d = neighbour(
        x_left,
        y_above,
        cur_flat,
        decoded_reg,
        left_flat,
        above_flat,
        above_left_block,
        above_right_block,
        avail_mask
    );

    reg [BLOCK_W:0] nb_a_reg;
    reg [BLOCK_W:0] nb_b_reg;
    reg [BLOCK_W:0] nb_c_reg;
    reg [BLOCK_W:0] nb_d_reg;
    reg [VEC_W-1:0] mvd_reg;
    reg [1:0] fetch_x_reg;
    reg [1:0] fetch_y_reg;
    reg [1:0] fetch_w_reg;
    reg [1:0] fetch_h_reg;
    reg [4:0] fetch_ref_reg;
    reg [2:0] fetch_shape_reg;
    reg fetch_last_reg;

    // ------------------------------------------------------------------------
    // Vector differences, two per word
    // ------------------------------------------------------------------------
    reg [31:0] mvd_high_reg;
    reg mvd_high_valid_reg;

    // The walk fetches partition n+1 while partition n is computed, and n's
    // result is forwarded to any neighbour of n+1 that it covers.
    reg comp_valid_reg;
    reg fetched_all_reg;
    wire walk_state = (state_reg == STATE_WALK);
    wire job_in_ready;
    wire compute_go = walk_state && comp_valid_reg && job_in_ready;
    wire fetch_state = walk_state && !fetched_all_reg;
    wire need_word = is_inter && !mvd_high_valid_reg && !group_done_reg;
    wire fetch_go = fetch_state && (!need_word || s_mvs_valid) && (!comp_valid_reg || compute_go);
    wire fetch_pop = fetch_go && need_word;
    wire [VEC_W-1:0] fetch_mvd = !is_inter ? {VEC_W{1'b0}} :
        (mvd_high_valid_reg ? mvd_high_reg : (group_done_reg ? {VEC_W{1'b0}} : s_mvs_data[31:0]));

    function covered_by;
        input signed [3:0] nx;
        input signed [3:0] ny;
        input [1:0] x;
        input [1:0] y;
        input [1:0] w;
        input [1:0] h;
        begin
            covered_by = (nx >= 0) && (ny >= 0) && (nx < 4) && (ny < 4)
                && (nx[1:0] >= x) && ({1'b0, nx[1:0]} <= {1'b0, x} + {1'b0, w})
                && (ny[1:0] >= y) && ({1'b0, ny[1:0]} <= {1'b0, y} + {1'b0, h});
        end
    endfunction

    wire [BLOCK_W:0] forward_block;
    wire forward_a = compute_go && covered_by(
        x_left, y_here, fetch_x_reg, fetch_y_reg, fetch_w_reg, fetch_h_reg
    );
    wire forward_b = compute_go && covered_by(
        x_here, y_above, fetch_x_reg, fetch_y_reg, fetch_w_reg, fetch_h_reg
    );
    wire forward_c = compute_go && covered_by(
        x_right, y_above, fetch_x_reg, fetch_y_reg, fetch_w_reg, fetch_h_reg
    );
    wire forward_d = compute_go && covered_by(
        x_left, y_above, fetch_x_reg, fetch_y_reg, fetch_w_reg, fetch_h_reg
    );

    always @(posedge clk) begin
        if (fetch_go) begin
            nb_a_reg        <= forward_a ? forward_block : fetch_a;
            nb_b_reg        <= forward_b ? forward_block : fetch_b;
            nb_c_reg        <= forward_c ? forward_block : fetch_c;
            nb_d_reg        <= forward_d ? forward_block : fetch_d;
            mvd_reg         <= fetch_mvd;
            fetch_x_reg     <= part_x;
            fetch_y_reg     <= part_y;
            fetch_w_reg     <= part_w;
            fetch_h_reg     <= part_h;
            fetch_ref_reg   <= part_ref;
            fetch_shape_reg <= part_shape;
            fetch_last_reg  <= last_part;
        end
        if (fetch_pop) begin
            mvd_high_reg <= s_mvs_data[63:32];
        end
    end

    // ------------------------------------------------------------------------
    // Prediction and final vector
    // ------------------------------------------------------------------------
    wire [VEC_W-1:0] mvp;

    lv_mvd_pred u_pred (
        .a_avail(nb_a_reg[BLOCK_W]),
        .a_ref  (nb_a_reg[BLOCK_W-1-:6]),
        .a_mv   (nb_a_reg[VEC_W-1:0]),
        .b_avail(nb_b_reg[BLOCK_W]),
        .b_ref  (nb_b_reg[BLOCK_W-1-:6]),
        .b_mv   (nb_b_reg[VEC_W-1:0]),
        .c_avail(nb_c_reg[BLOCK_W]),
        .c_ref  (nb_c_reg[BLOCK_W-1-:6]),
        .c_mv   (nb_c_reg[VEC_W-1:0]),
        .d_avail(nb_d_reg[BLOCK_W]),
        .d_ref  (nb_d_reg[BLOCK_W-1-:6]),
        .d_mv   (nb_d_reg[VEC_W-1:0]),
        .ref_idx({1'b0, fetch_ref_reg}),
        .shape  (fetch_shape_reg),
        .skip   (is_skip),
        .mvp    (mvp)
    );

    // Vectors wrap at 16 bits as the standard computes them. The reference
    // fetch clamps the sample coordinates, so no vector can leave the buffer.
    wire [MV_W-1:0] final_x = is_copy ? {MV_W{1'b0}} : mvp[MV_W-1:0] + mvd_reg[MV_W-1:0];
    wire [MV_W-1:0] final_y = is_copy ? {MV_W{1'b0}} : mvp[VEC_W-1:MV_W] + mvd_reg[VEC_W-1:MV_W];
    wire [VEC_W-1:0] final_mv = {final_y, final_x};

    // ------------------------------------------------------------------------
    // Job output
    // ------------------------------------------------------------------------
    wire [3:0] job_entry = is_copy ? conceal_ref[3:0] : list0_reg[4*fetch_ref_reg+:4];
    wire [JOB_W-1:0] job_in = {
        job_entry,
        final_mv,
        mb_x_reg,
        mb_y_reg,
        fetch_x_reg,
        fetch_y_reg,
        fetch_w_reg,
        fetch_h_reg,
        fetch_last_reg
    };
    wire [JOB_W-1:0] job_out;
    wire [2:0] job_count_unused;

    lv_fifo #(
        .WIDTH(JOB_W),
        .DEPTH(4)
    ) u_job_fifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(compute_go),
        .s_ready(job_in_ready),
        .s_data (job_in),
        .m_valid(m_job_valid),
        .m_ready(m_job_ready),
        .m_data (job_out),
        .count  (job_count_unused)
    );

    // Width and height leave as codes 0 (4), 1 (8) and 2 (16)
    function [1:0] size_code;
        input [1:0] blocks_minus_one;
        begin
            case (blocks_minus_one)
                2'd0: size_code = 2'd0;
                2'd1: size_code = 2'd1;
                default: size_code = 2'd2;
            endcase
        end
    endfunction

    assign m_job_entry   = job_out[JOB_W-1-:4];
    assign m_job_mv_x    = job_out[27+:MV_W];
    assign m_job_mv_y    = job_out[43+:MV_W];
    assign m_job_mb_x    = job_out[18+:9];
    assign m_job_mb_y    = job_out[9+:9];
    assign m_job_blk_x   = job_out[7+:2];
    assign m_job_blk_y   = job_out[5+:2];
    assign m_job_width   = size_code(job_out[3+:2]);
    assign m_job_height  = size_code(job_out[1+:2]);
    assign m_job_mb_last = job_out[0];

    // ------------------------------------------------------------------------
    // Current block update
    // ------------------------------------------------------------------------
    wire [BLOCK_W-1:0] written_block = {1'b0, fetch_ref_reg, final_mv};
    assign forward_block = {1'b1, written_block};
    reg [15:0] covered;
    reg [ 1:0] block_x;
    reg [ 1:0] block_y;
    always @(*) begin
        for (block = 0; block < 16; block = block + 1) begin
            block_x = block[1:0];
            block_y = block[3:2];
            covered[block] = (block_x >= fetch_x_reg) && (block_x <= fetch_x_reg + fetch_w_reg)
                && (block_y >= fetch_y_reg) && (block_y <= fetch_y_reg + fetch_h_reg);
        end
    end

    always @(posedge clk) begin
        if (mb_start) begin
            decoded_reg <= 16'd0;
            for (block = 0; block < 16; block = block + 1) begin
                cur_block_reg[block] <= {REF_NONE, {VEC_W{1'b0}}};
            end
        end else if (compute_go && !is_copy) begin
            for (block = 0; block < 16; block = block + 1) begin
                if (covered[block]) begin
                    cur_block_reg[block] <= written_block;
                    decoded_reg[block]   <= 1'b1;
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Walk control
    // ------------------------------------------------------------------------
    wire emit_free;
    wire has_parts = is_inter || is_skip || is_copy;
    wire drain_pop = (state_reg == STATE_DRAIN) && !group_done_reg && s_mvs_valid;
    wire finish_go = (state_reg == STATE_FINISH) && emit_free;

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg          <= STATE_IDLE;
            quad_reg           <= 2'd0;
            sub_reg            <= 2'd0;
            group_done_reg     <= 1'b0;
            mvd_high_valid_reg <= 1'b0;
        end else begin
            case (state_reg)
                STATE_IDLE: begin
                    if (mb_start) begin
                        state_reg          <= (start_x == {`LV_MBX_W{1'b0}}) ?
                            STATE_READ_FIRST : STATE_LOADED;
                        quad_reg <= 2'd0;
                        sub_reg <= 2'd0;
                        group_done_reg <= s_mvs_last;
                        mvd_high_valid_reg <= 1'b0;
                    end
                end
                STATE_READ_FIRST: begin
                    state_reg <= STATE_LOADED;
                end
                STATE_LOADED: begin
                    state_reg <= has_parts ? STATE_WALK : STATE_DRAIN;
                end
                STATE_WALK: begin
                    if (compute_go && fetch_last_reg) begin
                        state_reg <= STATE_DRAIN;
                    end
                end
                STATE_DRAIN: begin
                    // Words past the MB's vector differences are dropped.
                    if (group_done_reg) begin
                        state_reg <= STATE_FINISH;
                    end else if (drain_pop && s_mvs_last) begin
                        group_done_reg <= 1'b1;
                    end
                end
                STATE_FINISH: begin
                    if (finish_go) begin
                        state_reg <= STATE_IDLE;
                    end
                end
                default: begin
                    state_reg <= STATE_IDLE;
                end
            endcase
            if (fetch_go) begin
                if (fetch_pop) begin
                    group_done_reg     <= s_mvs_last;
                    mvd_high_valid_reg <= 1'b1;
                end else begin
                    mvd_high_valid_reg <= 1'b0;
                end
                if (last_sub) begin
                    sub_reg  <= 2'd0;
                    quad_reg <= quad_reg + 1'b1;
                end else begin
                    sub_reg <= sub_reg + 1'b1;
                end
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            comp_valid_reg  <= 1'b0;
            fetched_all_reg <= 1'b0;
        end else if (mb_start) begin
            comp_valid_reg  <= 1'b0;
            fetched_all_reg <= 1'b0;
        end else begin
            if (fetch_go) begin
                comp_valid_reg  <= 1'b1;
                fetched_all_reg <= last_part;
            end else if (compute_go) begin
                comp_valid_reg <= 1'b0;
            end
        end
    end

    assign s_mbi_ready = mb_start;
    assign s_mvs_ready = idle_table_word || mb_start || fetch_pop || drain_pop;

    // ------------------------------------------------------------------------
    // Line buffer and left column update
    // ------------------------------------------------------------------------
    assign line_wr_en = finish_go;
    assign line_wr_addr = mb_x_reg[LINE_ADDR_W-1:0];
    assign line_wr_data = {
        cur_block_reg[15], cur_block_reg[14], cur_block_reg[13], cur_block_reg[12], mb_slice_reg
    };

    always @(posedge clk) begin
        if (finish_go) begin
            for (block = 0; block < 4; block = block + 1) begin
                left_block_reg[block] <= cur_block_reg[4*block+3];
            end
            left_slice_reg <= mb_slice_reg;
        end
    end

    // ------------------------------------------------------------------------
    // Motion information and record emission
    // ------------------------------------------------------------------------
    reg [`LV_MAX_DPB*`LV_POC_W-1:0] dpb_poc_flat;
    integer entry;
    always @(*) begin
        for (entry = 0; entry < `LV_MAX_DPB; entry = entry + 1) begin
            dpb_poc_flat[`LV_POC_W*entry+:`LV_POC_W] = dpb_poc_reg[entry];
        end
    end

    lv_mvd_emit u_emit (
        .clk           (clk),
        .rst_n         (rst_n),
        .load          (finish_go),
        .free          (emit_free),
        .mb_addr       (mb_addr_reg),
        .copy          (is_copy),
        .copy_entry    (conceal_ref[3:0]),
        .list0         (list0_reg),
        .blocks        (cur_flat),
        .dpb_poc       (dpb_poc_flat),
        .dpb_long      (dpb_long_reg),
        .m_mvi_valid   (m_mvi_valid),
        .m_mvi_ready   (m_mvi_ready),
        .m_mvi_data    (m_mvi_data),
        .m_mvi_quad    (m_mvi_quad),
        .m_mvi_mb_last (m_mvi_mb_last),
        .m_mrec_valid  (m_mrec_valid),
        .m_mrec_ready  (m_mrec_ready),
        .m_mrec_data   (m_mrec_data),
        .m_mrec_mb_addr(m_mrec_mb_addr),
        .m_mrec_beat   (m_mrec_beat),
        .m_mrec_last   (m_mrec_last)
    );

endmodule
