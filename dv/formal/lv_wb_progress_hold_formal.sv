// ============================================================================
// lv_wb_progress_hold_formal.sv : progress falls only at a picture start
// ============================================================================
`include "lv_defs.vh"

module lv_wb_progress_hold_formal (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  start,
    input wire                  active,
    input wire                  comp_needed,
    input wire [ `LV_MBX_W-1:0] width_in,
    input wire [ `LV_MBY_W-1:0] height_in,
    input wire                  count_valid,
    input wire [           1:0] count_kind,
    input wire [`LV_TROW_W-1:0] count_row,
    input wire [           2:0] count_units,
    input wire                  comp_done_valid,
    input wire                  comp_done_plane,
    input wire [`LV_TROW_W-1:0] comp_done_row,
    input wire [           2:0] comp_done_tiles
);
    localparam KIND_MOTION = 2'd2;

    // ------------------------------------------------------------------------
    // Reset in the first cycle, then any resets and starts
    // ------------------------------------------------------------------------
    reg init_reg = 1'b0;

    always @(posedge clk) init_reg <= 1'b1;

    always @(*) begin
        if (!init_reg) begin
            assume (!rst_n);
        end
    end

    // Picture size registered at the start, as the write-back does
    reg [`LV_MBX_W-1:0] width_reg;
    reg [`LV_MBY_W-1:0] height_reg;
    reg                 picture_reg = 1'b0;

    always @(posedge clk) begin
        if (start) begin
            width_reg  <= width_in;
            height_reg <= height_in;
        end
        if (!rst_n) begin
            picture_reg <= 1'b0;
        end else if (start) begin
            picture_reg <= 1'b1;
        end
    end

    // Counts come only from the bursts of a started picture
    always @(*) begin
        if (start) begin
            assume (width_in != {`LV_MBX_W{1'b0}} && height_in != {`LV_MBY_W{1'b0}});
        end
        if (!picture_reg || start) begin
            assume (!count_valid && !comp_done_valid);
        end
    end

    // ------------------------------------------------------------------------
    // Unit under proof
    // ------------------------------------------------------------------------
    wire [`LV_TROW_W-1:0] luma_done;
    wire [`LV_TROW_W-1:0] chroma_done;
    wire [`LV_TROW_W-1:0] progress;
    wire                  mb_done;
    wire                  all_done;

    lv_wb_progress u_dut (
        .clk             (clk),
        .rst_n           (rst_n),
        .start           (start),
        .active          (active),
        .comp_needed     (comp_needed),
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
        .luma_read_row   ({`LV_TROW_W{1'b0}}),
        .luma_read_raw   (),
        .luma_read_comp  (),
        .chroma_read_row ({`LV_TROW_W{1'b0}}),
        .chroma_read_raw (),
        .chroma_read_comp(),
        .progress        (progress),
        .mb_done         (mb_done),
        .all_done        (all_done)
    );

    // ------------------------------------------------------------------------
    // Motion records of a picture in MB order, a count never past the end of
    // its MB row or of the picture
    // ------------------------------------------------------------------------
    // Only this keeps the motion row count from wrapping. Luma and CbCr
    // counts are any. A motion burst holds two records at most (F1-acct),
    // which close two MB rows at once in a picture one MB wide.
    reg  [ `LV_MBX_W-1:0] mb_col_reg;
    reg  [ `LV_MBY_W-1:0] mb_row_reg;
    wire [   `LV_MBX_W:0] mb_col_next = {1'b0, mb_col_reg} + {7'd0, count_units};
    wire                  count_motion = count_valid && count_kind == KIND_MOTION;
    wire                  two_rows = (mb_col_next == {width_reg, 1'b0});
    wire                  one_row = (mb_col_next >= {1'b0, width_reg}) && !two_rows;

    always @(posedge clk) begin
        if (!rst_n || start) begin
            mb_col_reg <= {`LV_MBX_W{1'b0}};
            mb_row_reg <= {`LV_MBY_W{1'b0}};
        end else if (count_motion) begin
            if (two_rows) begin
                mb_col_reg <= {`LV_MBX_W{1'b0}};
                mb_row_reg <= mb_row_reg + 2'd2;
            end else if (one_row) begin
                mb_col_reg <= mb_col_next[`LV_MBX_W-1:0] - width_reg;
                mb_row_reg <= mb_row_reg + 1'b1;
            end else begin
                mb_col_reg <= mb_col_next[`LV_MBX_W-1:0];
            end
        end
    end

    always @(*) begin
        if (count_motion) begin
            assume (count_units <= 3'd2 && mb_row_reg < height_reg);
            if (two_rows) begin
                assume ({1'b0, mb_row_reg} + 10'd2 <= {1'b0, height_reg});
            end
            if (one_row && mb_col_next != {1'b0, width_reg}) begin
                assume ({1'b0, mb_row_reg} + 10'd1 < {1'b0, height_reg});
            end
        end
    end

    // ------------------------------------------------------------------------
    // F7: progress never falls but at a reset or a start
    // ------------------------------------------------------------------------
    reg [`LV_TROW_W-1:0] progress_seen_reg;
    reg                  held_reg = 1'b0;

    always @(posedge clk) begin
        progress_seen_reg <= progress;
        held_reg          <= rst_n && !start;
    end

    always @(*) begin
        if (init_reg && rst_n && held_reg) begin
            f7_progress_hold: assert (progress >= progress_seen_reg);
        end
    end

    // ------------------------------------------------------------------------
    // Strengthening invariants
    // ------------------------------------------------------------------------
    wire [12:0] luma_bound = {2'b00, luma_done};
    wire [12:0] chroma_bound = {1'b0, chroma_done, 1'b1};
    wire [12:0] motion_bound = {2'b00, u_dut.motion_rows_reg, 2'b11};

    always @(*) begin
        if (init_reg) begin
            i_picture: assert (!picture_reg || width_reg != {`LV_MBX_W{1'b0}});
            i_luma_rows: assert (luma_done <= {height_reg, 2'b00});
            i_chroma_rows: assert (chroma_done <= {1'b0, height_reg, 1'b0});
            i_motion_rows: assert (u_dut.motion_rows_reg == mb_row_reg &&
                                   u_dut.motion_col_reg == mb_col_reg &&
                                   mb_row_reg <= height_reg &&
                                   (!picture_reg || mb_col_reg < width_reg));
            i_progress: assert ({2'b00, progress} <= luma_bound &&
                                {2'b00, progress} <= chroma_bound &&
                                {2'b00, progress} <= motion_bound);
        end
    end

`ifdef LV_FORMAL_HOLD_REACH
    always @(*) begin
        if (init_reg && held_reg) begin
            c_progress: cover (progress == 11'd3 && u_dut.motion_rows_reg == 9'd1);
        end
    end
`endif

    // verilator lint_off UNUSEDSIGNAL
    wire unused = &{1'b0, mb_done, all_done};
    // verilator lint_on UNUSEDSIGNAL
endmodule
