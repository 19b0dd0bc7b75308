// ============================================================================
// lv_mvd_out.v : partition datapath of the MV unit
// ============================================================================
`include "lv_defs.vh"

// Waivers: the concealment entry's top bit only marks none.
/* verilator lint_off UNUSEDSIGNAL */
module lv_mvd_out #(
    parameter PW_DEPTH = 8
) (
    input wire clk,
    input wire rst_n,

    // Current MB
    input wire                     mb_start,
    input wire                     is_p,
    input wire                     is_skip,
    input wire                     is_copy,
    input wire [`LV_DPB_CNT_W-1:0] conceal_ref,
    input wire [    `LV_MBX_W-1:0] mb_x,
    input wire [    `LV_MBY_W-1:0] mb_y,

    // Walk steps
    input wire fetch_go,
    input wire compute_go,
    input wire scomp,

    // Partition to fetch and its neighbours A to D: available, then a block
    input wire [  2*(6+2*`LV_MV_W):0] fetch_a,
    input wire [  2*(6+2*`LV_MV_W):0] fetch_b,
    input wire [  2*(6+2*`LV_MV_W):0] fetch_c,
    input wire [  2*(6+2*`LV_MV_W):0] fetch_d,
    input wire [                 1:0] part_x,
    input wire [                 1:0] part_y,
    input wire [                 1:0] part_w,
    input wire [                 1:0] part_h,
    input wire [                 3:0] part_ref0,
    input wire [                 3:0] part_ref1,
    input wire [                 1:0] part_pred,
    input wire                        part_direct,
    input wire [                 2:0] part_shape,
    input wire                        last_part,
    input wire [      2*`LV_MV_W-1:0] mvd0_next,
    input wire [      2*`LV_MV_W-1:0] mvd1_next,
    input wire [2*(6+2*`LV_MV_W)-1:0] dir_block,

    // Slice tables
    input wire [                    127:0] list0,
    input wire [                    127:0] list1,
    input wire [                      1:0] wmode,
    input wire [                      2:0] luma_denom,
    input wire [                      2:0] chroma_denom,
    input wire [                16*51-1:0] weights0,
    input wire [                16*51-1:0] weights1,
    input wire [`LV_MAX_DPB*`LV_POC_W-1:0] dpb_poc,
    input wire [          `LV_MAX_DPB-1:0] dpb_long,
    input wire [            `LV_POC_W-1:0] cur_poc,

    // Blocks of the current MB and the last partition flag
    output reg [16*2*(6+2*`LV_MV_W)-1:0] cur_flat,
    output reg [                   15:0] decoded_reg,
    output reg                           fetch_last_reg,

    // Spatial direct predictors, taken in the predictor state
    output reg [           5:0] sref0_reg,
    output reg [           5:0] sref1_reg,
    output reg [2*`LV_MV_W-1:0] smv0_reg,
    output reg [2*`LV_MV_W-1:0] smv1_reg,

    // Room for the next partition
    output wire       job_in_ready,
    output wire [3:0] pw_count,
    output wire [2:0] pw_pending,

    // Partition motion to the reference fetch
    output wire                 m_job_valid,
    input  wire                 m_job_ready,
    output wire [          1:0] m_job_pred,
    output wire [`LV_DPB_W-1:0] m_job_entry,
    output wire [ `LV_MV_W-1:0] m_job_mv_x,
    output wire [ `LV_MV_W-1:0] m_job_mv_y,
    output wire [`LV_DPB_W-1:0] m_job_entry1,
    output wire [ `LV_MV_W-1:0] m_job_mv1_x,
    output wire [ `LV_MV_W-1:0] m_job_mv1_y,
    output wire [`LV_MBX_W-1:0] m_job_mb_x,
    output wire [`LV_MBY_W-1:0] m_job_mb_y,
    output wire [          1:0] m_job_blk_x,
    output wire [          1:0] m_job_blk_y,
    output wire [          1:0] m_job_width,
    output wire [          1:0] m_job_height,
    output wire                 m_job_mb_last,

    // Partition weights to the inter prediction
    output wire                m_pw_valid,
    input  wire                m_pw_ready,
    output wire [`LV_PW_W-1:0] m_pw_data
);
    /* verilator lint_on UNUSEDSIGNAL */

    // ------------------------------------------------------------------------
    // Constants
    // ------------------------------------------------------------------------
    localparam MV_W = `LV_MV_W;
    localparam VEC_W = 2 * MV_W;
    localparam REF_NONE = 6'h3F;
    // A block holds {list 1 {ref, vector}, list 0 {ref, vector}}.
    localparam LB = 6 + VEC_W;
    localparam BLOCK_W = 2 * LB;
    localparam JOB_W = 2 + 4 + VEC_W + 4 + VEC_W + 9 + 9 + 2 + 2 + 2 + 2 + 1;
    localparam SHAPE_MEDIAN = 3'd0;

    reg     [BLOCK_W-1:0] cur_block_reg[0:15];
    integer               block;

    always @(*) begin
        for (block = 0; block < 16; block = block + 1) begin
            cur_flat[BLOCK_W*block+:BLOCK_W] = cur_block_reg[block];
        end
    end

    // ------------------------------------------------------------------------
    // Neighbours of the partition
    // ------------------------------------------------------------------------
    // Partition n+1 is fetched while partition n is computed, and n's result
    // is forwarded to any neighbour of n+1 that it covers.
    wire signed [3:0] x_left = $signed({2'b00, part_x}) - 4'sd1;
    wire signed [3:0] x_here = $signed({2'b00, part_x});
    wire signed [3:0] x_right = $signed({2'b00, part_x}) + $signed({2'b00, part_w}) + 4'sd1;
    wire signed [3:0] y_above = $signed({2'b00, part_y}) - 4'sd1;
    wire signed [3:0] y_here = $signed({2'b00, part_y});

    reg [BLOCK_W:0] nb_a_reg;
    reg [BLOCK_W:0] nb_b_reg;
    reg [BLOCK_W:0] nb_c_reg;
    reg [BLOCK_W:0] nb_d_reg;
    reg [VEC_W-1:0] mvd0_reg;
    reg [VEC_W-1:0] mvd1_reg;
    reg [1:0] fetch_x_reg;
    reg [1:0] fetch_y_reg;
    reg [1:0] fetch_w_reg;
    reg [1:0] fetch_h_reg;
    reg [3:0] fetch_ref0_reg;
    reg [3:0] fetch_ref1_reg;
    reg [1:0] fetch_pred_reg;
    reg fetch_direct_reg;
    reg [BLOCK_W-1:0] fetch_dir_reg;
    reg [2:0] fetch_shape_reg;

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
            nb_a_reg         <= forward_a ? forward_block : fetch_a;
            nb_b_reg         <= forward_b ? forward_block : fetch_b;
            nb_c_reg         <= forward_c ? forward_block : fetch_c;
            nb_d_reg         <= forward_d ? forward_block : fetch_d;
            mvd0_reg         <= mvd0_next;
            mvd1_reg         <= mvd1_next;
            fetch_x_reg      <= part_x;
            fetch_y_reg      <= part_y;
            fetch_w_reg      <= part_w;
            fetch_h_reg      <= part_h;
            fetch_ref0_reg   <= part_ref0;
            fetch_ref1_reg   <= part_ref1;
            fetch_pred_reg   <= part_pred;
            fetch_direct_reg <= part_direct;
            fetch_dir_reg    <= dir_block;
            fetch_shape_reg  <= part_shape;
            fetch_last_reg   <= last_part;
        end
    end

    // ------------------------------------------------------------------------
    // Prediction and final vectors, one predictor per list
    // ------------------------------------------------------------------------
    wire [VEC_W-1:0] mvp0;
    wire [VEC_W-1:0] mvp1;
    wire [VEC_W-1:0] mv0;
    wire [VEC_W-1:0] mv1;

    // Spatial direct: the minimum non-negative reference of A, B and C (C
    // replaced by D when not available); REF_NONE is above every index.
    wire [5:0] c_ref0 = nb_c_reg[BLOCK_W] ? nb_c_reg[LB-1-:6] : nb_d_reg[LB-1-:6];
    wire [5:0] c_ref1 = nb_c_reg[BLOCK_W] ? nb_c_reg[BLOCK_W-1-:6] : nb_d_reg[BLOCK_W-1-:6];
    function [5:0] min3;
        input [5:0] a;
        input [5:0] b;
        input [5:0] c;
        reg [5:0] ab;
        begin
            ab   = (a < b) ? a : b;
            min3 = (ab < c) ? ab : c;
        end
    endfunction
    wire [5:0] sref0 = min3(nb_a_reg[LB-1-:6], nb_b_reg[LB-1-:6], c_ref0);
    wire [5:0] sref1 = min3(nb_a_reg[BLOCK_W-1-:6], nb_b_reg[BLOCK_W-1-:6], c_ref1);

    lv_mvd_pred u_pred0 (
        .a_avail(nb_a_reg[BLOCK_W]),
        .a_ref  (nb_a_reg[LB-1-:6]),
        .a_mv   (nb_a_reg[VEC_W-1:0]),
        .b_avail(nb_b_reg[BLOCK_W]),
        .b_ref  (nb_b_reg[LB-1-:6]),
        .b_mv   (nb_b_reg[VEC_W-1:0]),
        .c_avail(nb_c_reg[BLOCK_W]),
        .c_ref  (nb_c_reg[LB-1-:6]),
        .c_mv   (nb_c_reg[VEC_W-1:0]),
        .d_avail(nb_d_reg[BLOCK_W]),
        .d_ref  (nb_d_reg[LB-1-:6]),
        .d_mv   (nb_d_reg[VEC_W-1:0]),
        .ref_idx(scomp ? sref0 : {2'b00, fetch_ref0_reg}),
        .shape  (scomp ? SHAPE_MEDIAN : fetch_shape_reg),
        .skip   (is_skip && !scomp),
        .mvd    (mvd0_reg),
        .mvp    (mvp0),
        .mv     (mv0)
    );

    lv_mvd_pred u_pred1 (
        .a_avail(nb_a_reg[BLOCK_W]),
        .a_ref  (nb_a_reg[BLOCK_W-1-:6]),
        .a_mv   (nb_a_reg[LB+:VEC_W]),
        .b_avail(nb_b_reg[BLOCK_W]),
        .b_ref  (nb_b_reg[BLOCK_W-1-:6]),
        .b_mv   (nb_b_reg[LB+:VEC_W]),
        .c_avail(nb_c_reg[BLOCK_W]),
        .c_ref  (nb_c_reg[BLOCK_W-1-:6]),
        .c_mv   (nb_c_reg[LB+:VEC_W]),
        .d_avail(nb_d_reg[BLOCK_W]),
        .d_ref  (nb_d_reg[BLOCK_W-1-:6]),
        .d_mv   (nb_d_reg[LB+:VEC_W]),
        .ref_idx(scomp ? sref1 : {2'b00, fetch_ref1_reg}),
        .shape  (scomp ? SHAPE_MEDIAN : fetch_shape_reg),
        .skip   (1'b0),
        .mvd    (mvd1_reg),
        .mvp    (mvp1),
        .mv     (mv1)
    );

    always @(posedge clk) begin
        if (scomp) begin
            sref0_reg <= sref0;
            sref1_reg <= sref1;
            smv0_reg  <= mvp0;
            smv1_reg  <= mvp1;
        end
    end

    // Vectors wrap at 16 bits as the standard computes them. The reference
    // fetch clamps the sample coordinates, so no vector can leave the buffer.
    wire [1:0] out_pred = fetch_direct_reg ?
        {fetch_dir_reg[BLOCK_W-1-:6] != REF_NONE, fetch_dir_reg[LB-1-:6] != REF_NONE} :
        (is_copy || is_skip || is_p) ? 2'b01 : fetch_pred_reg;
    wire [3:0] out_ref0 = fetch_direct_reg ? fetch_dir_reg[LB-3-:4] : fetch_ref0_reg;
    wire [3:0] out_ref1 = fetch_direct_reg ? fetch_dir_reg[BLOCK_W-3-:4] : fetch_ref1_reg;
    wire [VEC_W-1:0] out_mv0 = !out_pred[0] || is_copy ? {VEC_W{1'b0}} :
        (fetch_direct_reg ? fetch_dir_reg[VEC_W-1:0] : mv0);
    wire [VEC_W-1:0] out_mv1 = !out_pred[1] ? {VEC_W{1'b0}} :
        (fetch_direct_reg ? fetch_dir_reg[LB+:VEC_W] : mv1);

    // ------------------------------------------------------------------------
    // Job output
    // ------------------------------------------------------------------------
    wire [3:0] job_entry0 = is_copy ? conceal_ref[3:0] :
        (out_pred[0] ? list0[4*out_ref0+:4] : 4'd0);
    wire [3:0] job_entry1 = out_pred[1] ? list1[4*out_ref1+:4] : 4'd0;
    wire [JOB_W-1:0] job_in = {
        out_pred,
        job_entry0,
        out_mv0,
        job_entry1,
        out_mv1,
        mb_x,
        mb_y,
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

    assign m_job_pred    = job_out[JOB_W-1-:2];
    assign m_job_entry   = job_out[JOB_W-3-:4];
    assign m_job_mv_x    = job_out[63+:MV_W];
    assign m_job_mv_y    = job_out[79+:MV_W];
    assign m_job_entry1  = job_out[59+:4];
    assign m_job_mv1_x   = job_out[27+:MV_W];
    assign m_job_mv1_y   = job_out[43+:MV_W];
    assign m_job_mb_x    = job_out[18+:9];
    assign m_job_mb_y    = job_out[9+:9];
    assign m_job_blk_x   = job_out[7+:2];
    assign m_job_blk_y   = job_out[5+:2];
    assign m_job_width   = size_code(job_out[3+:2]);
    assign m_job_height  = size_code(job_out[1+:2]);
    assign m_job_mb_last = job_out[0];

    // ------------------------------------------------------------------------
    // Partition weights
    // ------------------------------------------------------------------------
    wire pw_in_valid;
    wire [`LV_PW_W-1:0] pw_in_data;
    // The weight FIFO has room for every push: compute_go waits for it.
    /* verilator lint_off UNUSEDSIGNAL */
    wire pw_in_ready;
    /* verilator lint_on UNUSEDSIGNAL */

    lv_mvd_weight u_weight (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid    (compute_go),
        .in_pred     (out_pred),
        .in_copy     (is_copy),
        .in_ref0     (out_ref0),
        .in_ref1     (out_ref1),
        .in_entry0   (job_entry0),
        .in_entry1   (job_entry1),
        .wmode       (wmode),
        .luma_denom  (luma_denom),
        .chroma_denom(chroma_denom),
        .weights0    (weights0),
        .weights1    (weights1),
        .dpb_poc     (dpb_poc),
        .dpb_long    (dpb_long),
        .cur_poc     (cur_poc),
        .pending     (pw_pending),
        .out_valid   (pw_in_valid),
        .out_data    (pw_in_data)
    );

    lv_fifo #(
        .WIDTH(`LV_PW_W),
        .DEPTH(PW_DEPTH)
    ) u_pw_fifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(pw_in_valid),
        .s_ready(pw_in_ready),
        .s_data (pw_in_data),
        .m_valid(m_pw_valid),
        .m_ready(m_pw_ready),
        .m_data (m_pw_data),
        .count  (pw_count)
    );

    // ------------------------------------------------------------------------
    // Blocks of the current MB in raster order
    // ------------------------------------------------------------------------
    wire [BLOCK_W-1:0] written_block = {
        out_pred[1] ? {2'b00, out_ref1} : REF_NONE,
        out_mv1,
        out_pred[0] ? {2'b00, out_ref0} : REF_NONE,
        out_mv0
    };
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
                cur_block_reg[block] <= {REF_NONE, {VEC_W{1'b0}}, REF_NONE, {VEC_W{1'b0}}};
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

endmodule
