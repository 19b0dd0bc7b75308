// ============================================================================
// lv_wb_progress.v : write-back row counts and progress
// ============================================================================
`include "lv_defs.vh"

module lv_wb_progress #(
    parameter HAS_RC = 1
) (
    input  wire                  clk,
    input  wire                  rst_n,
    // Picture
    input  wire                  start,
    input  wire                  active,
    input  wire                  comp_needed,
    input  wire [ `LV_MBX_W-1:0] width_mbs,
    input  wire [ `LV_MBY_W-1:0] height_mbs,
    // Units acknowledged or dropped, in write order
    input  wire                  count_valid,
    input  wire [           1:0] count_kind,
    input  wire [`LV_TROW_W-1:0] count_row,
    input  wire [           2:0] count_units,
    // Tiles of the compressed copy written
    input  wire                  comp_done_valid,
    input  wire                  comp_done_plane,
    input  wire [`LV_TROW_W-1:0] comp_done_row,
    input  wire [           2:0] comp_done_tiles,
    // Results
    output wire [`LV_TROW_W-1:0] luma_done,
    output wire [`LV_TROW_W-1:0] chroma_done,
    // Tiles of a row written from column 0, raw and compressed
    input  wire [`LV_TROW_W-1:0] luma_read_row,
    output wire [ `LV_MBX_W-1:0] luma_read_raw,
    output wire [ `LV_MBX_W-1:0] luma_read_comp,
    input  wire [`LV_TROW_W-1:0] chroma_read_row,
    output wire [ `LV_MBX_W-1:0] chroma_read_raw,
    output wire [ `LV_MBX_W-1:0] chroma_read_comp,
    output wire [`LV_TROW_W-1:0] progress,
    output wire                  mb_done,
    output wire                  all_done
);
    integer k;

    localparam KIND_LUMA = 2'd0;
    localparam KIND_CHROMA = 2'd1;
    localparam KIND_MOTION = 2'd2;

    // Tile rows counted at once per plane
    localparam WINDOW = 16;

    // ------------------------------------------------------------------------
    // Completion counters
    // ------------------------------------------------------------------------
    reg [`LV_MBX_W-1:0] luma_count_reg[0:WINDOW-1];
    reg [`LV_MBX_W-1:0] chroma_count_reg[0:WINDOW-1];
    reg [`LV_TROW_W-1:0] luma_done_reg;
    reg [`LV_TROW_W-1:0] chroma_done_reg;
    reg [`LV_MBY_W-1:0] motion_rows_reg;
    reg [`LV_MBX_W-1:0] motion_col_reg;
    reg [`LV_TROW_W-1:0] progress_reg;
    reg [2:0] mb_pending_reg;

    wire [`LV_TROW_W-1:0] luma_rows = {height_mbs, 2'b00};
    wire [`LV_TROW_W-1:0] chroma_rows = {1'b0, height_mbs, 1'b0};

    wire count_luma = count_valid && count_kind == KIND_LUMA;
    wire count_chroma = count_valid && count_kind == KIND_CHROMA;
    wire count_motion = count_valid && count_kind == KIND_MOTION;

    wire [3:0] luma_slot = luma_done_reg[3:0];
    wire [3:0] chroma_slot = chroma_done_reg[3:0];
    wire comp_luma = (HAS_RC != 0) && comp_done_valid && !comp_done_plane;
    wire comp_chroma = (HAS_RC != 0) && comp_done_valid && comp_done_plane;
    wire luma_comp_full;
    wire chroma_comp_full;
    wire [`LV_MBX_W-1:0] luma_read_slot_comp;
    wire [`LV_MBX_W-1:0] chroma_read_slot_comp;
    wire luma_row_full = (luma_count_reg[luma_slot] >= width_mbs) &&
        (luma_done_reg < luma_rows) && (!comp_needed || luma_comp_full);
    wire chroma_row_full = (chroma_count_reg[chroma_slot] >= width_mbs) &&
        (chroma_done_reg < chroma_rows) && (!comp_needed || chroma_comp_full);
    wire luma_advance = luma_row_full && !(count_luma && count_row[3:0] == luma_slot) &&
        !(comp_luma && comp_done_row[3:0] == luma_slot);
    wire chroma_advance = chroma_row_full && !(count_chroma && count_row[3:0] == chroma_slot) &&
        !(comp_chroma && comp_done_row[3:0] == chroma_slot);
    // A burst lies in one 256-byte block, so it ends two records at most.
    // Both can close an MB row when the picture is one MB wide.
    wire [`LV_MBX_W:0] motion_sum = {1'b0, motion_col_reg} + {7'd0, count_units[1:0]};
    wire [`LV_MBX_W:0] motion_twice = {width_mbs, 1'b0};
    wire [`LV_MBX_W:0] motion_less_one = motion_sum - {1'b0, width_mbs};
    wire [`LV_MBX_W:0] motion_less_two = motion_sum - motion_twice;

    always @(posedge clk) begin
        if (!rst_n || start) begin
            for (k = 0; k < WINDOW; k = k + 1) begin
                luma_count_reg[k]   <= {`LV_MBX_W{1'b0}};
                chroma_count_reg[k] <= {`LV_MBX_W{1'b0}};
            end
        end else begin
            for (k = 0; k < WINDOW; k = k + 1) begin
                if (count_luma && count_row[3:0] == k[3:0]) begin
                    luma_count_reg[k] <= luma_count_reg[k] + {6'd0, count_units};
                end else if (luma_advance && luma_slot == k[3:0]) begin
                    luma_count_reg[k] <= {`LV_MBX_W{1'b0}};
                end
                if (count_chroma && count_row[3:0] == k[3:0]) begin
                    chroma_count_reg[k] <= chroma_count_reg[k] + {6'd0, count_units};
                end else if (chroma_advance && chroma_slot == k[3:0]) begin
                    chroma_count_reg[k] <= {`LV_MBX_W{1'b0}};
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Compressed copy counters
    // ------------------------------------------------------------------------
    generate
        if (HAS_RC != 0) begin : g_comp_count
            integer j;

            reg  [`LV_MBX_W-1:0] luma_comp_count_reg  [0:WINDOW-1];
            reg  [`LV_MBX_W-1:0] chroma_comp_count_reg[0:WINDOW-1];

            // Header rows of 128 bytes share 256-byte blocks. A row therefore
            // also waits for the compressed copy of the next row, so no reader
            // that fills a whole block can cache those headers before they are
            // written.
            wire [          3:0] luma_next_slot = luma_slot + 4'd1;
            wire [          3:0] chroma_next_slot = chroma_slot + 4'd1;
            wire luma_next_ready = (luma_done_reg + 1'b1 == luma_rows) ||
                (luma_comp_count_reg[luma_next_slot] >= width_mbs);
            wire chroma_next_ready = (chroma_done_reg + 1'b1 == chroma_rows) ||
                (chroma_comp_count_reg[chroma_next_slot] >= width_mbs);

            assign luma_comp_full = (luma_comp_count_reg[luma_slot] >= width_mbs) &&
                luma_next_ready;
            assign chroma_comp_full = (chroma_comp_count_reg[chroma_slot] >= width_mbs) &&
                chroma_next_ready;
            assign luma_read_slot_comp = luma_comp_count_reg[luma_read_row[3:0]];
            assign chroma_read_slot_comp = chroma_comp_count_reg[chroma_read_row[3:0]];

            always @(posedge clk) begin
                if (!rst_n || start) begin
                    for (j = 0; j < WINDOW; j = j + 1) begin
                        luma_comp_count_reg[j]   <= {`LV_MBX_W{1'b0}};
                        chroma_comp_count_reg[j] <= {`LV_MBX_W{1'b0}};
                    end
                end else begin
                    for (j = 0; j < WINDOW; j = j + 1) begin
                        if (comp_luma && comp_done_row[3:0] == j[3:0]) begin
                            luma_comp_count_reg[j] <= luma_comp_count_reg[j] +
                                {6'd0, comp_done_tiles};
                        end else if (luma_advance && luma_slot == j[3:0]) begin
                            luma_comp_count_reg[j] <= {`LV_MBX_W{1'b0}};
                        end
                        if (comp_chroma && comp_done_row[3:0] == j[3:0]) begin
                            chroma_comp_count_reg[j] <= chroma_comp_count_reg[j] +
                                {6'd0, comp_done_tiles};
                        end else if (chroma_advance && chroma_slot == j[3:0]) begin
                            chroma_comp_count_reg[j] <= {`LV_MBX_W{1'b0}};
                        end
                    end
                end
            end
        end else begin : g_no_comp_count
            assign luma_comp_full        = 1'b1;
            assign chroma_comp_full      = 1'b1;
            assign luma_read_slot_comp   = {`LV_MBX_W{1'b0}};
            assign chroma_read_slot_comp = {`LV_MBX_W{1'b0}};

            // verilator lint_off UNUSEDSIGNAL
            wire unused_comp = &{1'b0, comp_done_tiles, comp_done_row[3:0]};
            // verilator lint_on UNUSEDSIGNAL
        end
    endgenerate

    // A row completes one cycle after its last count, so a count for the
    // same slot never meets the clear.
    always @(posedge clk) begin
        if (!rst_n || start) begin
            luma_done_reg   <= {`LV_TROW_W{1'b0}};
            chroma_done_reg <= {`LV_TROW_W{1'b0}};
            motion_rows_reg <= {`LV_MBY_W{1'b0}};
            motion_col_reg  <= {`LV_MBX_W{1'b0}};
            mb_pending_reg  <= 3'd0;
        end else begin
            if (luma_advance) begin
                luma_done_reg <= luma_done_reg + 1'b1;
            end
            if (chroma_advance) begin
                chroma_done_reg <= chroma_done_reg + 1'b1;
            end
            if (count_motion) begin
                if (motion_sum >= motion_twice) begin
                    motion_col_reg  <= motion_less_two[`LV_MBX_W-1:0];
                    motion_rows_reg <= motion_rows_reg + {{(`LV_MBY_W - 2) {1'b0}}, 2'd2};
                end else if (motion_sum >= {1'b0, width_mbs}) begin
                    motion_col_reg  <= motion_less_one[`LV_MBX_W-1:0];
                    motion_rows_reg <= motion_rows_reg + 1'b1;
                end else begin
                    motion_col_reg <= motion_sum[`LV_MBX_W-1:0];
                end
            end
            mb_pending_reg <= mb_pending_reg + (count_motion ? count_units : 3'd0) -
                {2'b00, mb_pending_reg != 3'd0};
        end
    end

    assign luma_done = luma_done_reg;
    assign chroma_done = chroma_done_reg;
    assign mb_done = (mb_pending_reg != 3'd0);

    // ------------------------------------------------------------------------
    // Row reads
    // ------------------------------------------------------------------------
    // A row below the done count was written whole, and no tile of a row 16
    // or more past it was taken, so only the rows between read their slots.
    wire [`LV_TROW_W:0] luma_read_ahead = {1'b0, luma_read_row} - {1'b0, luma_done_reg};
    wire [`LV_TROW_W:0] chroma_read_ahead = {1'b0, chroma_read_row} - {1'b0, chroma_done_reg};
    wire luma_read_before = luma_read_ahead[`LV_TROW_W];
    wire chroma_read_before = chroma_read_ahead[`LV_TROW_W];
    wire luma_read_open = (luma_read_ahead[`LV_TROW_W:4] == {(`LV_TROW_W - 3) {1'b0}});
    wire chroma_read_open = (chroma_read_ahead[`LV_TROW_W:4] == {(`LV_TROW_W - 3) {1'b0}});

    assign luma_read_raw = luma_read_before ? width_mbs :
        luma_read_open ? luma_count_reg[luma_read_row[3:0]] : {`LV_MBX_W{1'b0}};
    assign luma_read_comp = luma_read_before ? width_mbs :
        luma_read_open ? luma_read_slot_comp : {`LV_MBX_W{1'b0}};
    assign chroma_read_raw = chroma_read_before ? width_mbs :
        chroma_read_open ? chroma_count_reg[chroma_read_row[3:0]] : {`LV_MBX_W{1'b0}};
    assign chroma_read_comp = chroma_read_before ? width_mbs :
        chroma_read_open ? chroma_read_slot_comp : {`LV_MBX_W{1'b0}};

    // ------------------------------------------------------------------------
    // Progress
    // ------------------------------------------------------------------------
    wire [`LV_TROW_W+1:0] chroma_bound = {1'b0, chroma_done_reg, 1'b1};
    wire [`LV_TROW_W+1:0] motion_bound = {2'b00, motion_rows_reg, 2'b11};
    reg  [`LV_TROW_W+1:0] progress_next;

    always @(*) begin
        progress_next = {2'b00, luma_done_reg};
        if (chroma_bound < progress_next) begin
            progress_next = chroma_bound;
        end
        if (motion_bound < progress_next) begin
            progress_next = motion_bound;
        end
    end

    assign all_done = (luma_done_reg == luma_rows) && (chroma_done_reg == chroma_rows) &&
        (motion_rows_reg == height_mbs);

    always @(posedge clk) begin
        if (!rst_n || start) begin
            progress_reg <= {`LV_TROW_W{1'b0}};
        end else if (active) begin
            progress_reg <= progress_next[`LV_TROW_W-1:0];
        end
    end

    assign progress = progress_reg;

    // verilator lint_off UNUSEDSIGNAL
    wire unused = &{1'b0, comp_done_row[`LV_TROW_W-1:4], motion_sum[`LV_MBX_W],
        motion_less_one[`LV_MBX_W], motion_less_two[`LV_MBX_W],
        progress_next[`LV_TROW_W+:2], count_row[`LV_TROW_W-1:4], luma_read_ahead[3:0],
        chroma_read_ahead[3:0]};
    // verilator lint_on UNUSEDSIGNAL
endmodule
