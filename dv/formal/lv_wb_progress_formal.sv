// ============================================================================
// lv_wb_progress_formal.sv : write-back progress against its counted units
// ============================================================================
`include "lv_defs.vh"

module lv_wb_progress_formal (
    input wire                  clk,
    input wire [ `LV_MBX_W-1:0] width_in,
    input wire [ `LV_MBY_W-1:0] height_in,
    input wire                  active,
    input wire                  count_valid,
    input wire [           1:0] count_kind,
    input wire [`LV_TROW_W-1:0] count_row,
    input wire [           2:0] count_units,
    input wire [`LV_TROW_W-1:0] luma_read_row,
    input wire [`LV_TROW_W-1:0] chroma_read_row
);
    localparam MAX_WIDTH_MBS = 4;
    localparam MAX_HEIGHT_MBS = 3;
    localparam LUMA_ROWS = 4 * MAX_HEIGHT_MBS;
    localparam CHROMA_ROWS = 2 * MAX_HEIGHT_MBS;
    localparam KIND_LUMA = 2'd0;
    localparam KIND_CHROMA = 2'd1;
    localparam KIND_MOTION = 2'd2;

    // ------------------------------------------------------------------------
    // Reset in the first cycle, start in the second, one picture
    // ------------------------------------------------------------------------
    reg [1:0] age_reg = 2'd0;

    always @(posedge clk) begin
        if (age_reg != 2'd3) begin
            age_reg <= age_reg + 2'd1;
        end
    end

    wire rst_n = (age_reg != 2'd0);
    wire start = (age_reg == 2'd1);

    reg [`LV_MBX_W-1:0] width_reg;
    reg [`LV_MBY_W-1:0] height_reg;

    always @(posedge clk) begin
        if (age_reg == 2'd0) begin
            width_reg  <= width_in;
            height_reg <= height_in;
        end
    end

    always @(*) begin
        assume (width_reg >= 1 && width_reg <= MAX_WIDTH_MBS);
        assume (height_reg >= 1 && height_reg <= MAX_HEIGHT_MBS);
    end

    // ------------------------------------------------------------------------
    // Unit under proof, compressed copy off and no abort fill
    // ------------------------------------------------------------------------
    wire [`LV_TROW_W-1:0] luma_done;
    wire [`LV_TROW_W-1:0] chroma_done;
    wire [ `LV_MBX_W-1:0] luma_read_raw;
    wire [ `LV_MBX_W-1:0] luma_read_comp;
    wire [ `LV_MBX_W-1:0] chroma_read_raw;
    wire [ `LV_MBX_W-1:0] chroma_read_comp;
    wire [`LV_TROW_W-1:0] progress;
    wire                  mb_done;
    wire                  all_done;

    lv_wb_progress u_dut (
        .clk             (clk),
        .rst_n           (rst_n),
        .start           (start),
        .active          (active),
        .comp_needed     (1'b0),
        .width_mbs       (width_reg),
        .height_mbs      (height_reg),
        .count_valid     (count_valid && age_reg >= 2'd2),
        .count_kind      (count_kind),
        .count_row       (count_row),
        .count_units     (count_units),
        .comp_done_valid (1'b0),
        .comp_done_plane (1'b0),
        .comp_done_row   ({`LV_TROW_W{1'b0}}),
        .comp_done_tiles (3'd0),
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
    // Units counted per row, as the burst unit reports them: each unit of a
    // row once, so never more than the row holds, and motion records in MB
    // order
    // ------------------------------------------------------------------------
    reg [3:0] luma_units_reg[0:LUMA_ROWS-1];
    reg [3:0] chroma_units_reg[0:CHROMA_ROWS-1];
    reg [4:0] motion_units_reg;
    wire counted = count_valid && age_reg >= 2'd2;
    integer r;

    always @(posedge clk) begin
        if (!rst_n) begin
            for (r = 0; r < LUMA_ROWS; r = r + 1) luma_units_reg[r] <= 4'd0;
            for (r = 0; r < CHROMA_ROWS; r = r + 1) chroma_units_reg[r] <= 4'd0;
            motion_units_reg <= 5'd0;
        end else if (counted) begin
            if (count_kind == KIND_LUMA) begin
                luma_units_reg[count_row] <= luma_units_reg[count_row] + {1'b0, count_units};
            end
            if (count_kind == KIND_CHROMA) begin
                chroma_units_reg[count_row] <= chroma_units_reg[count_row] + {1'b0, count_units};
            end
            if (count_kind == KIND_MOTION) begin
                motion_units_reg <= motion_units_reg + {2'd0, count_units};
            end
        end
    end

    // ------------------------------------------------------------------------
    // Leading rows whose units have all been counted
    // ------------------------------------------------------------------------
    reg [4:0] luma_lead;
    reg [4:0] chroma_lead;
    reg [4:0] motion_lead;
    reg       luma_gap;
    reg       chroma_gap;

    always @(*) begin
        luma_lead = 5'd0;
        chroma_lead = 5'd0;
        motion_lead = 5'd0;
        luma_gap = 1'b0;
        chroma_gap = 1'b0;
        for (r = 0; r < LUMA_ROWS; r = r + 1) begin
            if (luma_units_reg[r] < width_reg) luma_gap = 1'b1;
            if (!luma_gap) luma_lead = luma_lead + 5'd1;
        end
        for (r = 0; r < CHROMA_ROWS; r = r + 1) begin
            if (chroma_units_reg[r] < width_reg) chroma_gap = 1'b1;
            if (!chroma_gap) chroma_lead = chroma_lead + 5'd1;
        end
        for (r = 1; r <= MAX_HEIGHT_MBS; r = r + 1) begin
            if (motion_units_reg >= width_reg * r) motion_lead = motion_lead + 5'd1;
        end
    end

    always @(*) begin
        if (counted) begin
            assume (count_units != 3'd0 && count_kind != 2'd3);
            if (count_kind == KIND_LUMA) begin
                assume (count_row < {height_reg, 2'b00});
                assume (luma_units_reg[count_row] + {1'b0, count_units} <= width_reg);
            end
            if (count_kind == KIND_CHROMA) begin
                assume (count_row < {height_reg, 1'b0});
                assume (chroma_units_reg[count_row] + {1'b0, count_units} <= width_reg);
            end
            if (count_kind == KIND_MOTION) begin
                // A burst of 256 bytes holds two 128-byte records at most.
                // Both may close an MB row when the picture is one MB wide.
                assume (count_units <= 3'd2);
                assume (motion_units_reg + {2'd0, count_units} <= width_reg * height_reg);
            end
        end
    end

    // ------------------------------------------------------------------------
    // F1: progress only over rows whose units are all counted
    // ------------------------------------------------------------------------
    always @(*) begin
        if (rst_n && age_reg >= 2'd2) begin
            f1_unit_luma: assert ({2'd0, progress} <= {8'd0, luma_lead});
            f1_unit_chroma: assert ({2'd0, progress} <= {7'd0, chroma_lead, 1'b1});
            f1_unit_motion: assert ({2'd0, progress} <= {6'd0, motion_lead, 2'b11});
        end
    end

    // ------------------------------------------------------------------------
    // F1: the fill's read of a row gives the units counted for it
    // ------------------------------------------------------------------------
    always @(*) begin
        if (rst_n && age_reg >= 2'd2) begin
            if (luma_read_row < {height_reg, 2'b00}) begin
                f1_read_luma: assert (luma_read_raw == {5'd0, luma_units_reg[luma_read_row]});
            end
            if (chroma_read_row < {1'b0, height_reg, 1'b0}) begin
                f1_read_chroma: assert (chroma_read_raw ==
                                        {5'd0, chroma_units_reg[chroma_read_row]});
            end
        end
    end

`ifdef LV_FORMAL_PROGRESS_REACH
    always @(*) begin
        if (rst_n && age_reg >= 2'd2) begin
            c_two_rows: cover (progress == 11'd2);
            c_two_motion_rows: cover (counted && count_kind == KIND_MOTION && count_units == 3'd2 &&
                                      width_reg == 9'd1 && motion_units_reg == 5'd0);
        end
    end
`endif

    // ------------------------------------------------------------------------
    // Strengthening invariants: the unit's counters against the harness
    // ------------------------------------------------------------------------
    wire [`LV_TROW_W+1:0] chroma_bound = {1'b0, chroma_done, 1'b1};
    wire [`LV_TROW_W+1:0] motion_bound = {2'b00, u_dut.motion_rows_reg, 2'b11};

    genvar slot;
    generate
        for (slot = 0; slot < 16; slot = slot + 1) begin : g_slot
            always @(*) begin
                if (rst_n && age_reg >= 2'd2) begin
                    if (slot < LUMA_ROWS && slot >= luma_done) begin
                        i_luma_count: assert (u_dut.luma_count_reg[slot] ==
                                              {5'd0, luma_units_reg[slot]});
                    end else begin
                        i_luma_clear: assert (u_dut.luma_count_reg[slot] == 9'd0);
                    end
                    if (slot < CHROMA_ROWS && slot >= chroma_done) begin
                        i_chroma_count: assert (u_dut.chroma_count_reg[slot] ==
                                                {5'd0, chroma_units_reg[slot]});
                    end else begin
                        i_chroma_clear: assert (u_dut.chroma_count_reg[slot] == 9'd0);
                    end
                    if (slot < LUMA_ROWS) begin
                        i_luma_units: assert (luma_units_reg[slot] <= width_reg);
                    end
                    if (slot < CHROMA_ROWS) begin
                        i_chroma_units: assert (chroma_units_reg[slot] <= width_reg);
                    end
                    if (slot < LUMA_ROWS && slot < luma_done) begin
                        i_luma_full: assert (luma_units_reg[slot] >= width_reg);
                    end
                    if (slot < CHROMA_ROWS && slot < chroma_done) begin
                        i_chroma_full: assert (chroma_units_reg[slot] >= width_reg);
                    end
                end
            end
        end
    endgenerate

    always @(*) begin
        if (rst_n && age_reg >= 2'd2) begin
            i_luma_done: assert (luma_done <= {height_reg, 2'b00});
            i_chroma_done: assert (chroma_done <= {1'b0, height_reg, 1'b0});
            i_motion: assert ({2'd0, u_dut.motion_rows_reg} * {2'd0, width_reg} +
                              {4'd0, u_dut.motion_col_reg} == {6'd0, motion_units_reg} &&
                              u_dut.motion_col_reg < width_reg);
            i_progress: assert ({2'd0, progress} <= {2'd0, luma_done} &&
                                {2'd0, progress} <= chroma_bound &&
                                {2'd0, progress} <= motion_bound);
        end
    end

    // verilator lint_off UNUSEDSIGNAL
    wire unused = &{1'b0, luma_read_comp, chroma_read_comp, mb_done, all_done};
    // verilator lint_on UNUSEDSIGNAL
endmodule
