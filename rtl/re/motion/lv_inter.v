// ============================================================================
// lv_inter.v : inter prediction from reference windows
// ============================================================================
`include "lv_defs.vh"

module lv_inter (
    input wire clk,
    input wire rst_n,

    // Reference window rows, both lists side by side
    input  wire         rw_valid,
    output wire         rw_ready,
    input  wire [  1:0] rw_pred,
    input  wire [255:0] rw_data0,
    input  wire [255:0] rw_data1,
    input  wire         rw_plane,
    input  wire [  1:0] rw_rows,
    input  wire         rw_first,
    input  wire         rw_last,
    input  wire         rw_mb_last,
    input  wire [  2:0] rw_frac0_x,
    input  wire [  2:0] rw_frac0_y,
    input  wire [  2:0] rw_frac1_x,
    input  wire [  2:0] rw_frac1_y,
    input  wire [  1:0] rw_blk_x,
    input  wire [  1:0] rw_blk_y,
    input  wire [  1:0] rw_width,

    // Partition weights, one per partition in order
    input  wire                s_pw_valid,
    output wire                s_pw_ready,
    input  wire [`LV_PW_W-1:0] s_pw_data,

    // Prediction stream
    output wire                       pred_valid,
    input  wire                       pred_ready,
    output wire [`LV_PRED_BEAT_W-1:0] pred_data,
    output wire [ `LV_PRED_BLK_W-1:0] pred_blk,
    output wire                       pred_mb_last
);
    // ------------------------------------------------------------------------
    // Constants
    // ------------------------------------------------------------------------
    localparam LUMA_LEAD = 5;
    localparam CHROMA_LEAD = 1;
    localparam MB_ROWS = 24;
    localparam CHROMA_ROW0 = 16;
    localparam BLOCKS = 24;
    localparam PW_DEPTH = 64;
    localparam STAGES = 3;

    localparam PITCH_NARROW = 2'd0;
    localparam PITCH_MID = 2'd1;
    localparam PITCH_WIDE = 2'd2;

    localparam WIDTH_4 = 2'd0;
    localparam WIDTH_8 = 2'd1;
    localparam WIDTH_16 = 2'd2;

    // ------------------------------------------------------------------------
    // Pipeline control
    // ------------------------------------------------------------------------
    reg wr_sel_reg;
    reg rd_sel_reg;
    reg [1:0] full_reg;
    reg split_reg;

    reg s2_write_reg;
    reg s2_part_last_reg;
    reg s2_mb_last_reg;
    reg [4:0] s2_row_reg;
    reg [3:0] s2_x_reg;
    reg [1:0] s2_width_reg;
    reg [2:0] s2_mask_reg;

    // Weighting stages, the rows written from the last
    reg [STAGES-1:0] weight_write_reg;
    reg [STAGES-1:0] weight_mb_last_reg;
    reg [4:0] weight_row_reg[0:STAGES-1];
    reg [3:0] weight_x_reg[0:STAGES-1];
    reg [1:0] weight_width_reg[0:STAGES-1];
    reg [2:0] weight_mask_reg[0:STAGES-1];

    wire pw_valid;
    wire [`LV_PW_W-1:0] pw_data;
    wire write_blocked = weight_write_reg[STAGES-1] && full_reg[wr_sel_reg];
    wire weight_blocked = s2_write_reg && !pw_valid;
    wire advance = !write_blocked && !weight_blocked;
    wire take_in = advance && !split_reg;
    wire pw_pop = advance && s2_write_reg && s2_part_last_reg;

    assign rw_ready = take_in;

    // ------------------------------------------------------------------------
    // Partition weights
    // ------------------------------------------------------------------------
    // The weights of a partition are taken when its rows reach the
    // weighting stage. The queue covers every partition that the reference
    // fetch can hold between the job port and this unit.
    lv_deep_fifo #(
        .WIDTH(`LV_PW_W),
        .DEPTH(PW_DEPTH)
    ) u_pw_fifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(s_pw_valid),
        .s_ready(s_pw_ready),
        .s_data (s_pw_data),
        .m_valid(pw_valid),
        .m_ready(pw_pop),
        .m_data (pw_data)
    );

    // ------------------------------------------------------------------------
    // Input register
    // ------------------------------------------------------------------------
    reg         in_valid_reg;
    reg [255:0] in_data0_reg;
    reg [255:0] in_data1_reg;
    reg [  1:0] in_rows_reg;
    reg [  1:0] in_pred_reg;
    reg         in_plane_reg;
    reg         in_first_reg;
    reg         in_last_reg;
    reg         in_mb_last_reg;
    reg [  2:0] in_frac0_x_reg;
    reg [  2:0] in_frac0_y_reg;
    reg [  2:0] in_frac1_x_reg;
    reg [  2:0] in_frac1_y_reg;
    reg [  1:0] in_blk_x_reg;
    reg [  1:0] in_blk_y_reg;
    reg [  1:0] in_width_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            in_valid_reg <= 1'b0;
        end else if (take_in) begin
            in_valid_reg <= rw_valid;
        end
    end

    always @(posedge clk) begin
        if (take_in && rw_valid) begin
            in_data0_reg   <= rw_data0;
            in_data1_reg   <= rw_data1;
            in_rows_reg    <= rw_rows;
            in_pred_reg    <= rw_pred;
            in_plane_reg   <= rw_plane;
            in_first_reg   <= rw_first;
            in_last_reg    <= rw_last;
            in_mb_last_reg <= rw_mb_last;
            in_frac0_x_reg <= rw_frac0_x;
            in_frac0_y_reg <= rw_frac0_y;
            in_frac1_x_reg <= rw_frac1_x;
            in_frac1_y_reg <= rw_frac1_y;
            in_blk_x_reg   <= rw_blk_x;
            in_blk_y_reg   <= rw_blk_y;
            in_width_reg   <= rw_width;
        end
    end

    // ------------------------------------------------------------------------
    // Operations
    // ------------------------------------------------------------------------
    // A beat gives one output row per window row whose six (luma) or two
    // (CbCr) rows are complete, in lane groups of the partition width. Three
    // CbCr rows of an 8-wide partition need 24 lanes, so such a beat is
    // filtered in two operations, rows 0 and 1 and then row 2, and the
    // input waits a cycle.
    wire consume = advance && in_valid_reg && !split_reg;
    reg [4:0] row_count_reg;

    wire [4:0] row_base = in_first_reg ? 5'd0 : row_count_reg;
    wire [4:0] rows_in = {3'd0, in_rows_reg};
    wire [4:0] lead = in_plane_reg ? CHROMA_LEAD[4:0] : LUMA_LEAD[4:0];
    wire [1:0] in_pitch = (in_width_reg == WIDTH_16) ? PITCH_WIDE :
        (!in_plane_reg && in_width_reg == WIDTH_8) ? PITCH_MID : PITCH_NARROW;
    wire       in_split = in_plane_reg && (in_width_reg == WIDTH_8) && (in_rows_reg == 2'd3) &&
        (row_base >= CHROMA_LEAD[4:0]);

    // Output row o of the beat (0 to 2) ends at window row row_base + o +
    // rows - 3, and lane group g holds output row group_base + g.
    wire [1:0] group_base = (in_width_reg == WIDTH_4) ? 2'd0 :
        (in_width_reg == WIDTH_8) ? {1'b0, !in_split} : 2'd2;
    wire [1:0] groups = (in_width_reg == WIDTH_4) ? 2'd3 : (in_width_reg == WIDTH_8) ? 2'd2 : 2'd1;

    reg [2:0] group_mask;
    reg [4:0] group_end;
    integer group;
    always @(*) begin
        for (group = 0; group < 3; group = group + 1) begin
            group_end = group[4:0] + {3'd0, group_base} + rows_in;
            group_mask[group] = (group < {30'd0, groups}) && (group_end >= 5'd3) &&
                (group_end <= rows_in + 5'd2) && (row_base + group_end >= 5'd3 + lead);
        end
    end

    wire [4:0] first_out = row_base + {3'd0, group_base} + rows_in - 5'd3 - lead;
    wire [4:0] last_out = row_base + rows_in - 5'd1 - lead;
    wire [4:0] luma_row0 = {1'b0, in_blk_y_reg, 2'b00};
    wire [4:0] chroma_row0 = CHROMA_ROW0[4:0] + {2'b00, in_blk_y_reg, 1'b0};
    wire [4:0] mb_row0 = (in_plane_reg ? chroma_row0 : luma_row0) + first_out;

    reg        split_part_last_reg;
    reg        split_mb_last_reg;
    reg  [4:0] split_row_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            split_reg     <= 1'b0;
            row_count_reg <= 5'd0;
        end else if (advance) begin
            split_reg <= consume && in_split;
            if (consume) begin
                row_count_reg <= row_base + rows_in;
            end
        end
    end

    always @(posedge clk) begin
        if (consume) begin
            split_part_last_reg <= in_plane_reg && in_last_reg;
            split_mb_last_reg   <= in_mb_last_reg && in_last_reg;
            split_row_reg       <= chroma_row0 + last_out;
        end
    end

    // ------------------------------------------------------------------------
    // Stage 0: operation fields and the row histories
    // ------------------------------------------------------------------------
    reg s0_write_reg;
    reg s0_part_last_reg;
    reg s0_mb_last_reg;
    reg [4:0] s0_row_reg;
    reg [2:0] s0_mask_reg;
    reg s0_plane_reg;
    reg [1:0] s0_pred_reg;
    reg [2:0] s0_frac0_x_reg;
    reg [2:0] s0_frac0_y_reg;
    reg [2:0] s0_frac1_x_reg;
    reg [2:0] s0_frac1_y_reg;
    reg [3:0] s0_x_reg;
    reg [1:0] s0_width_reg;
    reg s0_select4_reg;
    reg s0_select16_reg;
    reg [2:0] s0_select8_low_reg;
    reg [2:0] s0_select8_high_reg;

    // CbCr lane groups of the next operation, decoded for the row histories
    wire [1:0] next_width = consume ? in_width_reg : s0_width_reg;
    wire [1:0] next_base = split_reg ? 2'd2 : group_base;
    wire next_select8 = (next_width == WIDTH_8);

    // Luma lane groups, one copy per list: 4, 8 or 16 wide
    reg [2:0] s0_luma_select0_reg;
    reg [2:0] s0_luma_select1_reg;
    wire [2:0] next_luma_select = (next_width == WIDTH_4) ? 3'b001 : next_select8 ? 3'b010 : 3'b100;

    always @(posedge clk) begin
        if (advance) begin
            s0_luma_select0_reg <= next_luma_select;
            s0_luma_select1_reg <= next_luma_select;
            s0_select4_reg <= (next_width == WIDTH_4);
            s0_select16_reg <= (next_width != WIDTH_4) && !next_select8;
            s0_select8_low_reg  <= {3{next_select8}} & ((next_base == 2'd0) ? 3'b001 :
                (next_base == 2'd1) ? 3'b010 : 3'b100);
            s0_select8_high_reg <= {3{next_select8}} & ((next_base == 2'd0) ? 3'b010 : 3'b100);
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            s0_write_reg <= 1'b0;
        end else if (advance) begin
            s0_write_reg <= split_reg || (consume && (group_mask != 3'b000));
        end
    end

    always @(posedge clk) begin
        if (advance) begin
            if (split_reg) begin
                s0_part_last_reg <= split_part_last_reg;
                s0_mb_last_reg   <= split_mb_last_reg;
                s0_row_reg       <= split_row_reg;
                s0_mask_reg      <= 3'b001;
            end else begin
                s0_part_last_reg <= in_plane_reg && in_last_reg && !in_split;
                s0_mb_last_reg   <= in_mb_last_reg && in_last_reg && !in_split;
                s0_row_reg       <= mb_row0;
                s0_mask_reg      <= group_mask;
            end
        end
        if (consume) begin
            s0_plane_reg   <= in_plane_reg;
            s0_pred_reg    <= in_pred_reg;
            s0_frac0_x_reg <= in_frac0_x_reg;
            s0_frac0_y_reg <= in_frac0_y_reg;
            s0_frac1_x_reg <= in_frac1_x_reg;
            s0_frac1_y_reg <= in_frac1_y_reg;
            s0_x_reg       <= {in_blk_x_reg, 2'b00};
            s0_width_reg   <= in_width_reg;
        end
    end

    wire [ 863:0] luma0_taps;
    wire [1529:0] luma0_halves;
    wire [ 127:0] chroma0_top_a;
    wire [ 127:0] chroma0_top_b;
    wire [ 127:0] chroma0_bottom_a;
    wire [ 127:0] chroma0_bottom_b;
    wire [ 863:0] luma1_taps;
    wire [1529:0] luma1_halves;
    wire [ 127:0] chroma1_top_a;
    wire [ 127:0] chroma1_top_b;
    wire [ 127:0] chroma1_bottom_a;
    wire [ 127:0] chroma1_bottom_b;

    lv_inter_rows u_rows0 (
        .clk                (clk),
        .shift              (consume),
        .rows               (in_rows_reg),
        .pitch              (in_pitch),
        .data               (in_data0_reg),
        .luma_select        (s0_luma_select0_reg),
        .chroma_select4     (s0_select4_reg),
        .chroma_select16    (s0_select16_reg),
        .chroma_select8_low (s0_select8_low_reg),
        .chroma_select8_high(s0_select8_high_reg),
        .luma_taps          (luma0_taps),
        .luma_halves        (luma0_halves),
        .chroma_top_a       (chroma0_top_a),
        .chroma_top_b       (chroma0_top_b),
        .chroma_bottom_a    (chroma0_bottom_a),
        .chroma_bottom_b    (chroma0_bottom_b)
    );

    lv_inter_rows u_rows1 (
        .clk                (clk),
        .shift              (consume),
        .rows               (in_rows_reg),
        .pitch              (in_pitch),
        .data               (in_data1_reg),
        .luma_select        (s0_luma_select1_reg),
        .chroma_select4     (s0_select4_reg),
        .chroma_select16    (s0_select16_reg),
        .chroma_select8_low (s0_select8_low_reg),
        .chroma_select8_high(s0_select8_high_reg),
        .luma_taps          (luma1_taps),
        .luma_halves        (luma1_halves),
        .chroma_top_a       (chroma1_top_a),
        .chroma_top_b       (chroma1_top_b),
        .chroma_bottom_a    (chroma1_bottom_a),
        .chroma_bottom_b    (chroma1_bottom_b)
    );

    // ------------------------------------------------------------------------
    // Stages 1 and 2 beside the filters
    // ------------------------------------------------------------------------
    reg           s1_write_reg;
    reg           s1_part_last_reg;
    reg           s1_mb_last_reg;
    reg           s1_plane_reg;
    reg     [1:0] s1_pred_reg;
    reg     [4:0] s1_row_reg;
    reg     [3:0] s1_x_reg;
    reg     [1:0] s1_width_reg;
    reg     [2:0] s1_mask_reg;
    reg           s2_plane_reg;
    reg     [1:0] s2_pred_reg;

    integer       stage;

    always @(posedge clk) begin
        if (!rst_n) begin
            s1_write_reg     <= 1'b0;
            s2_write_reg     <= 1'b0;
            weight_write_reg <= {STAGES{1'b0}};
            s2_plane_reg     <= 1'b0;
            s2_pred_reg      <= 2'b01;
        end else if (advance) begin
            s1_write_reg     <= s0_write_reg;
            s2_write_reg     <= s1_write_reg;
            weight_write_reg <= {weight_write_reg[STAGES-2:0], s2_write_reg};
            s2_plane_reg     <= s1_plane_reg;
            s2_pred_reg      <= s1_pred_reg;
        end
    end

    always @(posedge clk) begin
        if (advance) begin
            s1_part_last_reg    <= s0_part_last_reg;
            s1_mb_last_reg      <= s0_mb_last_reg;
            s1_plane_reg        <= s0_plane_reg;
            s1_pred_reg         <= s0_pred_reg;
            s1_row_reg          <= s0_row_reg;
            s1_x_reg            <= s0_x_reg;
            s1_width_reg        <= s0_width_reg;
            s1_mask_reg         <= s0_mask_reg;

            s2_part_last_reg    <= s1_part_last_reg;
            s2_mb_last_reg      <= s1_mb_last_reg;
            s2_row_reg          <= s1_row_reg;
            s2_x_reg            <= s1_x_reg;
            s2_width_reg        <= s1_width_reg;
            s2_mask_reg         <= s1_mask_reg;

            weight_mb_last_reg  <= {weight_mb_last_reg[STAGES-2:0], s2_mb_last_reg};
            weight_row_reg[0]   <= s2_row_reg;
            weight_x_reg[0]     <= s2_x_reg;
            weight_width_reg[0] <= s2_width_reg;
            weight_mask_reg[0]  <= s2_mask_reg;
            for (stage = 1; stage < STAGES; stage = stage + 1) begin
                weight_row_reg[stage]   <= weight_row_reg[stage-1];
                weight_x_reg[stage]     <= weight_x_reg[stage-1];
                weight_width_reg[stage] <= weight_width_reg[stage-1];
                weight_mask_reg[stage]  <= weight_mask_reg[stage-1];
            end
        end
    end

    // ------------------------------------------------------------------------
    // Filters, two stages each, one set per list
    // ------------------------------------------------------------------------
    wire [127:0] luma0_pred;
    wire [127:0] chroma0_pred;
    wire [127:0] luma1_pred;
    wire [127:0] chroma1_pred;

    lv_inter_luma u_luma0 (
        .clk       (clk),
        .advance   (advance),
        .taps      (luma0_taps),
        .halves    (luma0_halves),
        .frac_x    (s0_frac0_x_reg[1:0]),
        .frac_y    (s0_frac0_y_reg[1:0]),
        .width_code(s0_width_reg),
        .pred      (luma0_pred)
    );

    lv_inter_chroma u_chroma0 (
        .clk     (clk),
        .advance (advance),
        .top_a   (chroma0_top_a),
        .top_b   (chroma0_top_b),
        .bottom_a(chroma0_bottom_a),
        .bottom_b(chroma0_bottom_b),
        .frac_x  (s0_frac0_x_reg),
        .frac_y  (s0_frac0_y_reg),
        .pred    (chroma0_pred)
    );

    lv_inter_luma u_luma1 (
        .clk       (clk),
        .advance   (advance),
        .taps      (luma1_taps),
        .halves    (luma1_halves),
        .frac_x    (s0_frac1_x_reg[1:0]),
        .frac_y    (s0_frac1_y_reg[1:0]),
        .width_code(s0_width_reg),
        .pred      (luma1_pred)
    );

    lv_inter_chroma u_chroma1 (
        .clk     (clk),
        .advance (advance),
        .top_a   (chroma1_top_a),
        .top_b   (chroma1_top_b),
        .bottom_a(chroma1_bottom_a),
        .bottom_b(chroma1_bottom_b),
        .frac_x  (s0_frac1_x_reg),
        .frac_y  (s0_frac1_y_reg),
        .pred    (chroma1_pred)
    );

    // ------------------------------------------------------------------------
    // Weighted sample prediction, three stages
    // ------------------------------------------------------------------------
    wire [127:0] row_pred;

    lv_inter_weight u_weight (
        .clk    (clk),
        .advance(advance),
        .plane  (s2_plane_reg),
        .pred   (s2_pred_reg),
        .weights(pw_data),
        .sample0(s2_plane_reg ? chroma0_pred : luma0_pred),
        .sample1(s2_plane_reg ? chroma1_pred : luma1_pred),
        .result (row_pred)
    );

    // ------------------------------------------------------------------------
    // MB buffers, raster rows: 16 luma rows then 8 CbCr rows
    // ------------------------------------------------------------------------
    // Lane group g of the weighted row goes to buffer row write_row + g.
    reg [127:0] buffer0_reg[0:MB_ROWS-1];
    reg [127:0] buffer1_reg[0:MB_ROWS-1];

    wire [1:0] write_width = weight_width_reg[STAGES-1];
    wire [3:0] write_x = weight_x_reg[STAGES-1];
    wire [2:0] write_mask = weight_mask_reg[STAGES-1];
    wire [4:0] write_row = weight_row_reg[STAGES-1];
    wire    [ 15:0] lane_mask = (write_width == WIDTH_4) ? 16'h000F :
        (write_width == WIDTH_8) ? 16'h00FF : 16'hFFFF;
    wire [15:0] byte_mask = lane_mask << write_x;
    wire write_now = weight_write_reg[STAGES-1] && !full_reg[wr_sel_reg];

    reg [127:0] group_data[0:2];
    always @(*) begin
        group_data[0] = row_pred << {write_x, 3'b000};
        group_data[1] = ((write_width == WIDTH_4) ? {32'd0, row_pred[127:32]} :
            {64'd0, row_pred[127:64]}) << {write_x, 3'b000};
        group_data[2] = {64'd0, row_pred[127:64]} << {write_x, 3'b000};
    end

    // Rows wrap at 32, so a group before the first output row of the window
    // may carry a row below zero.
    wire [4:0] group_row[0:2];
    assign group_row[0] = write_row;
    assign group_row[1] = write_row + 5'd1;
    assign group_row[2] = write_row + 5'd2;

    integer write_group;
    integer byte_index;
    always @(posedge clk) begin
        if (write_now) begin
            for (write_group = 0; write_group < 3; write_group = write_group + 1) begin
                if (write_mask[write_group]) begin
                    for (byte_index = 0; byte_index < 16; byte_index = byte_index + 1) begin
                        if (byte_mask[byte_index]) begin
                            if (wr_sel_reg) begin
                                buffer1_reg[group_row[write_group]][8*byte_index+:8] <=
                                    group_data[write_group][8*byte_index+:8];
                            end else begin
                                buffer0_reg[group_row[write_group]][8*byte_index+:8] <=
                                    group_data[write_group][8*byte_index+:8];
                            end
                        end
                    end
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Block read-out in decoding order
    // ------------------------------------------------------------------------
    reg          out_valid_reg;
    reg  [  4:0] out_blk_reg;
    reg  [127:0] out_data_reg;
    reg  [  4:0] read_blk_reg;

    wire         load_out = full_reg[rd_sel_reg] && (!out_valid_reg || pred_ready);
    wire         read_last = (read_blk_reg == BLOCKS[4:0] - 1'b1);

    // Block origin: luma 4x4 blocks walk the 8x8 quadrants, chroma blocks
    // index pairs, so a chroma sample sits two bytes from its neighbour.
    wire [  1:0] luma_x4 = {read_blk_reg[2], read_blk_reg[0]};
    wire [  1:0] luma_y4 = {read_blk_reg[3], read_blk_reg[1]};
    wire [  1:0] chroma_index = read_blk_reg[1:0];
    wire         chroma_cr = (read_blk_reg >= 5'd20);
    wire [  4:0] chroma_y = CHROMA_ROW0[4:0] + {2'b00, chroma_index[1], 2'b00};
    wire         chroma_x = chroma_index[0];

    reg  [127:0] read_data;
    reg  [127:0] read_row;
    reg  [  4:0] read_row_index;
    integer row, column;
    integer luma_x4_index, chroma_x_index, chroma_cr_index;
    always @(*) begin
        read_data       = 128'd0;
        luma_x4_index   = {30'd0, luma_x4};
        chroma_x_index  = {31'd0, chroma_x};
        chroma_cr_index = {31'd0, chroma_cr};
        for (row = 0; row < 4; row = row + 1) begin
            if (read_blk_reg < 5'd16) begin
                read_row_index = {1'b0, luma_y4, 2'b00} + row[4:0];
            end else begin
                read_row_index = chroma_y + row[4:0];
            end
            if (read_row_index >= MB_ROWS[4:0]) begin
                read_row = 128'd0;
            end else begin
                read_row = rd_sel_reg ? buffer1_reg[read_row_index] : buffer0_reg[read_row_index];
            end
            for (column = 0; column < 4; column = column + 1) begin
                if (read_blk_reg < 5'd16) begin
                    read_data[8*(4*row+column)+:8] = read_row[8*(4*luma_x4_index+column)+:8];
                end else begin
                    read_data[8*(4*row+column)+:8] = read_row[8*(8*chroma_x_index+2*column+chroma_cr_index)+:8];
                end
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            out_valid_reg <= 1'b0;
            read_blk_reg  <= 5'd0;
        end else begin
            if (load_out) begin
                out_valid_reg <= 1'b1;
                read_blk_reg  <= read_last ? 5'd0 : read_blk_reg + 1'b1;
            end else if (pred_ready) begin
                out_valid_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (load_out) begin
            out_data_reg <= read_data;
            out_blk_reg  <= read_blk_reg;
        end
    end

    assign pred_valid   = out_valid_reg;
    assign pred_data    = out_data_reg;
    assign pred_blk     = out_blk_reg;
    assign pred_mb_last = (out_blk_reg == BLOCKS[4:0] - 1'b1);

    // ------------------------------------------------------------------------
    // Buffer ownership
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n) begin
            wr_sel_reg <= 1'b0;
            rd_sel_reg <= 1'b0;
            full_reg   <= 2'b00;
        end else begin
            if (write_now && weight_mb_last_reg[2]) begin
                wr_sel_reg           <= !wr_sel_reg;
                full_reg[wr_sel_reg] <= 1'b1;
            end
            if (load_out && read_last) begin
                rd_sel_reg           <= !rd_sel_reg;
                full_reg[rd_sel_reg] <= 1'b0;
            end
        end
    end

endmodule
