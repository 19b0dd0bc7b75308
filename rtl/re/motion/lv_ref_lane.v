// ============================================================================
// lv_ref_lane.v : tile walk, L1 half and window rows of one list
// ============================================================================
`include "lv_defs.vh"

module lv_ref_lane #(
    parameter WIN_W = 112
) (
    input wire clk,
    input wire rst_n,

    // Picture
    input wire                              pic_start,
    input wire [             `LV_MBX_W-1:0] pic_width_mbs,
    input wire [             `LV_MBY_W-1:0] pic_height_mbs,
    input wire [                       6:0] pitch_units,
    // Entry bases, read by the bound proof checker only
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`LV_MAX_DPB*`LV_ADDR_W-1:0] ref_base,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [           `LV_MAX_DPB-1:0] ref_fenced,
    input wire                              fence_active,
    input wire [            `LV_TROW_W-1:0] partner_progress,

    // Window descriptors with the entry base and first row offset
    input  wire                    s_win_valid,
    output wire                    s_win_ready,
    input  wire [       WIN_W-1:0] s_win_data,
    input  wire [   `LV_DPB_W-1:0] s_win_entry,
    input  wire [  `LV_ADDR_W-1:0] s_win_base,
    input  wire [            27:0] s_win_offset,
    input  wire [`LV_MBADDR_W-1:0] s_win_mb_addr,

    // Tile misses
    output wire                  m_ar_valid,
    input  wire                  m_ar_ready,
    output wire [`LV_ADDR_W-1:0] m_ar_addr,
    output wire [           6:0] m_ar_slot,
    output wire [  `LV_RT_W-1:0] m_ar_tile,

    // Fill beats of this lane's misses
    input wire         fill_write,
    input wire         fill_high,
    input wire [  6:0] fill_slot,
    input wire [255:0] fill_data,

    // Window rows
    output wire         rw_valid,
    input  wire         rw_ready,
    output wire [255:0] rw_data,
    output wire         rw_plane,
    output wire         rw_first,
    output wire         rw_last,
    output wire         rw_mb_last,
    output wire [  2:0] rw_frac_x,
    output wire [  2:0] rw_frac_y,
    output wire [  1:0] rw_blk_x,
    output wire [  1:0] rw_blk_y,
    output wire [  1:0] rw_width,

    // Status
    output wire                    req_take,
    output reg  [`LV_MBADDR_W-1:0] iter_mb_addr_reg,
    output wire                    stall_fence,
    output wire                    stall_read
);
    // ------------------------------------------------------------------------
    // Constants
    // ------------------------------------------------------------------------
    localparam SLOTS = 128;
    localparam SLOT_W = 7;
    localparam TAG_W = 18;
    localparam MAX_MISSES = 64;
    localparam QUEUE_DEPTH = 128;
    localparam WIN_DEPTH = 64;
    localparam INPUT_DEPTH = 4;
    localparam TILE_FIFO_DEPTH = 4;
    localparam HELD_FILLS = 32;
    localparam HELD_W = 5;

    // Window descriptor fields
    localparam WIN_PLANE = 111;
    localparam WIN_X0 = 94;
    localparam WIN_Y0 = 77;
    localparam WIN_MAX_X = 64;
    localparam WIN_MAX_Y = 51;
    localparam WIN_TILE_X = 42;
    localparam WIN_TILE_COLS = 40;
    localparam WIN_TILE_ROW0 = 29;
    localparam WIN_TILE_ROW1 = 18;
    localparam WIN_ROWS = 13;
    localparam WIN_FRAC_X = 10;
    localparam WIN_FRAC_Y = 7;
    localparam WIN_BLK_X = 5;
    localparam WIN_BLK_Y = 3;
    localparam WIN_WIDTH = 1;
    localparam WIN_MB_LAST = 0;

    // ------------------------------------------------------------------------
    // Picture size, read by the bound proof checker only
    // ------------------------------------------------------------------------
    /* verilator lint_off UNUSEDSIGNAL */
    reg [`LV_MBX_W-1:0] width_reg;
    reg [`LV_MBY_W-1:0] height_reg;
    /* verilator lint_on UNUSEDSIGNAL */

    always @(posedge clk) begin
        if (pic_start) begin
            width_reg  <= pic_width_mbs;
            height_reg <= pic_height_mbs;
        end
    end

    // ------------------------------------------------------------------------
    // Window input queue
    // ------------------------------------------------------------------------
    // The queue lets this lane take the windows of later partitions while the
    // other lane's tag check waits, so neither list's misses wait for the
    // other's.
    localparam INPUT_W = WIN_W + `LV_DPB_W + `LV_ADDR_W + `LV_MBADDR_W;

    wire                    input_valid;
    wire                    input_take;
    wire [     INPUT_W-1:0] input_head;
    wire [       WIN_W-1:0] input_win;
    wire [   `LV_DPB_W-1:0] input_entry;
    wire [  `LV_ADDR_W-1:0] input_row_addr;
    wire [`LV_MBADDR_W-1:0] input_mb_addr;
    wire [             2:0] input_count_unused;

    lv_fifo #(
        .WIDTH(INPUT_W),
        .DEPTH(INPUT_DEPTH)
    ) u_input_fifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(s_win_valid),
        .s_ready(s_win_ready),
        .s_data ({s_win_data, s_win_entry, s_win_base + {12'd0, s_win_offset}, s_win_mb_addr}),
        .m_valid(input_valid),
        .m_ready(input_take),
        .m_data (input_head),
        .count  (input_count_unused)
    );

    assign {input_win, input_entry, input_row_addr, input_mb_addr} = input_head;

    // ------------------------------------------------------------------------
    // Tile walk
    // ------------------------------------------------------------------------
    reg                   iter_valid_reg;
    reg  [     WIN_W-1:0] iter_win_reg;
    reg  [           3:0] iter_entry_reg;
    reg  [`LV_ADDR_W-1:0] iter_row_addr_reg;
    reg  [           8:0] iter_tile_x_reg;
    reg  [          10:0] iter_tile_row_reg;
    reg  [           1:0] iter_column_reg;

    wire                  win_in_ready;
    wire                  iter_plane = iter_win_reg[WIN_PLANE];
    wire [           1:0] iter_cols = iter_win_reg[WIN_TILE_COLS+:2];
    wire [          10:0] iter_row1 = iter_win_reg[WIN_TILE_ROW1+:11];
    wire                  iter_row_end = (iter_column_reg == iter_cols - 1'b1);
    wire                  iter_end = iter_row_end && (iter_tile_row_reg == iter_row1);
    wire                  iter_free = win_in_ready && (!iter_valid_reg || (req_take && iter_end));
    wire                  iter_take = input_valid && iter_free;
    wire [`LV_ADDR_W-1:0] pitch_bytes = {25'd0, pitch_units, 8'd0};

    assign input_take = iter_take;

    always @(posedge clk) begin
        if (!rst_n) begin
            iter_valid_reg <= 1'b0;
        end else if (iter_take) begin
            iter_valid_reg <= 1'b1;
        end else if (req_take && iter_end) begin
            iter_valid_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (iter_take) begin
            iter_win_reg      <= input_win;
            iter_entry_reg    <= input_entry;
            iter_row_addr_reg <= input_row_addr;
            iter_tile_x_reg   <= input_win[WIN_TILE_X+:9];
            iter_tile_row_reg <= input_win[WIN_TILE_ROW0+:11];
            iter_column_reg   <= 2'd0;
            iter_mb_addr_reg  <= input_mb_addr;
        end else if (req_take) begin
            if (iter_row_end) begin
                iter_column_reg   <= 2'd0;
                iter_tile_x_reg   <= iter_tile_x_reg - {7'd0, iter_column_reg};
                iter_tile_row_reg <= iter_tile_row_reg + 1'b1;
                iter_row_addr_reg <= iter_row_addr_reg + pitch_bytes;
            end else begin
                iter_column_reg <= iter_column_reg + 1'b1;
                iter_tile_x_reg <= iter_tile_x_reg + 1'b1;
            end
        end
    end

    wire [`LV_ADDR_W-1:0] iter_addr = iter_row_addr_reg + {25'd0, iter_tile_x_reg, 6'd0};

    // ------------------------------------------------------------------------
    // Window descriptors to the assembler
    // ------------------------------------------------------------------------
    wire [     WIN_W-1:0] win_out;
    wire                  win_out_valid;
    wire                  win_out_ready;

    lv_deep_fifo #(
        .WIDTH(WIN_W),
        .DEPTH(WIN_DEPTH)
    ) u_win_fifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(iter_take),
        .s_ready(win_in_ready),
        .s_data (input_win),
        .m_valid(win_out_valid),
        .m_ready(win_out_ready),
        .m_data (win_out)
    );

    // ------------------------------------------------------------------------
    // Fence check
    // ------------------------------------------------------------------------
    // A luma tile row r needs partner progress above r, a CbCr tile row c
    // progress above 2c+1, hits included.
    wire [11:0] fence_need = iter_plane ? {iter_tile_row_reg, 1'b1} : {1'b0, iter_tile_row_reg};
    wire        fence_hold = fence_active && ref_fenced[iter_entry_reg]
        && !({1'b0, partner_progress} > fence_need);
    wire req_valid = iter_valid_reg && !fence_hold;

    assign stall_fence = iter_valid_reg && fence_hold;

    // ------------------------------------------------------------------------
    // Tag check
    // ------------------------------------------------------------------------
    // The entry moves the slot by four tile rows and four tile columns, so the
    // same area of two references does not collide. Tile rows eight apart
    // land four columns apart, because a miss into a slot that a queued read
    // still holds waits for that read, and the windows of one MB can span
    // more than eight tile rows.
    wire [SLOT_W-1:0] req_slot = {
        iter_plane,
        iter_tile_row_reg[2] ^ iter_entry_reg[1],
        iter_tile_row_reg[1:0],
        iter_tile_x_reg[2] ^ iter_entry_reg[0] ^ iter_tile_row_reg[3],
        iter_tile_x_reg[1:0]
    };
    wire [TAG_W-1:0] req_tag = {iter_entry_reg, iter_tile_x_reg[8:3], iter_tile_row_reg[10:3]};

    reg check_valid_reg;
    reg [SLOT_W-1:0] check_slot_reg;
    reg [TAG_W-1:0] check_tag_reg;
    reg [`LV_ADDR_W-1:0] check_addr_reg;
    reg [`LV_RT_W-1:0] check_tile_reg;
    reg bypass_valid_reg;
    reg [TAG_W-1:0] bypass_tag_reg;

    reg [SLOTS-1:0] slot_valid_reg;
    reg [SLOTS-1:0] slot_pending_reg;
    reg [SLOTS-1:0] slot_deferred_reg;
    reg [6:0] slot_refs_reg[0:SLOTS-1];
    reg [6:0] slot_older_reg[0:SLOTS-1];
    reg [6:0] misses_reg;
    reg [HELD_W:0] deferrals_reg;

    wire [TAG_W-1:0] tag_rd_data;
    wire tag_wr_en;

    wire [TAG_W-1:0] stored_tag = bypass_valid_reg ? bypass_tag_reg : tag_rd_data;
    wire check_hit = slot_valid_reg[check_slot_reg] && (stored_tag == check_tag_reg);
    wire queue_in_ready;
    wire ar_in_ready;
    // A miss into a slot whose tile still has queued reads is issued at once
    // unless the slot already has such a miss. Its fill is held beside the
    // L1 until those reads are done, so the tag check does not wait a fill
    // latency for a conflict.
    wire slot_free = (slot_refs_reg[check_slot_reg] == 7'd0);
    wire slot_deferrable = !slot_deferred_reg[check_slot_reg]
        && (deferrals_reg != HELD_FILLS[HELD_W:0]);
    wire miss_room = (slot_free || slot_deferrable)
        && (misses_reg != MAX_MISSES[6:0]) && ar_in_ready;
    wire check_go = check_valid_reg && queue_in_ready && (check_hit || miss_room);
    wire check_miss = check_go && !check_hit;
    wire check_defer = check_miss && !slot_free;
    wire fill_done = fill_write && fill_high;

    assign req_take  = req_valid && (!check_valid_reg || check_go);
    assign tag_wr_en = check_miss;

    lv_ram_tp #(
        .WIDTH(TAG_W),
        .DEPTH(SLOTS)
    ) u_tags (
        .clk    (clk),
        .wr_en  (tag_wr_en),
        .wr_addr(check_slot_reg),
        .wr_data(check_tag_reg),
        .rd_en  (req_take),
        .rd_addr(req_slot),
        .rd_data(tag_rd_data)
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            check_valid_reg  <= 1'b0;
            bypass_valid_reg <= 1'b0;
        end else begin
            if (req_take) begin
                check_valid_reg <= 1'b1;
            end else if (check_go) begin
                check_valid_reg <= 1'b0;
            end
            // A tag written in the cycle the next request reads it is
            // forwarded, because the RAM returns the old word.
            bypass_valid_reg <= req_take && tag_wr_en && (req_slot == check_slot_reg);
        end
    end

    always @(posedge clk) begin
        if (req_take) begin
            check_slot_reg <= req_slot;
            check_tag_reg  <= req_tag;
            check_addr_reg <= iter_addr;
            check_tile_reg <= {iter_entry_reg, iter_plane, iter_tile_x_reg, iter_tile_row_reg};
        end
        bypass_tag_reg <= check_tag_reg;
    end

    // ------------------------------------------------------------------------
    // Miss issue
    // ------------------------------------------------------------------------
    wire [2:0] ar_count_unused;

    lv_fifo #(
        .WIDTH(`LV_RT_W + SLOT_W + `LV_ADDR_W),
        .DEPTH(4)
    ) u_ar_fifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(check_miss),
        .s_ready(ar_in_ready),
        .s_data ({check_tile_reg, check_slot_reg, check_addr_reg}),
        .m_valid(m_ar_valid),
        .m_ready(m_ar_ready),
        .m_data ({m_ar_tile, m_ar_slot, m_ar_addr}),
        .count  (ar_count_unused)
    );

    wire read_en;
    wire [SLOT_W-1:0] read_slot;
    wire [255:0] data_low;
    wire [255:0] data_high;

    // ------------------------------------------------------------------------
    // Held fills
    // ------------------------------------------------------------------------
    // Fills return in miss order, so a fill into a pending slot is the
    // older tile's. A deferred fill goes to a holding entry when reads of the
    // older tile are still queued at its first beat. The entry is marked
    // ready by the last of those reads, read out of the holding RAMs, and
    // written to the L1 in a cycle without a fill beat.
    reg [HELD_FILLS-1:0] held_used_reg;
    reg [HELD_FILLS-1:0] held_ready_reg;
    reg [HELD_FILLS-1:0] held_full_reg;
    reg [SLOT_W-1:0] held_slot_reg[0:HELD_FILLS-1];
    reg fill_held_reg;
    reg fill_current_reg;
    reg [HELD_W-1:0] fill_entry_reg;
    reg drain_valid_reg;
    reg [HELD_W-1:0] drain_entry_reg;
    reg [SLOT_W-1:0] drain_slot_reg;

    wire fill_first = fill_write && !fill_high;
    wire                  fill_to_held = fill_first ? (!slot_pending_reg[fill_slot]
        && (slot_older_reg[fill_slot] != 7'd0)) : fill_held_reg;
    wire fill_direct = fill_write && !fill_to_held;
    wire older_done = read_en && (slot_older_reg[read_slot] == 7'd1);

    reg [HELD_W-1:0] free_entry;
    reg drain_found;
    reg [HELD_W-1:0] drain_entry;
    integer entry;
    always @(*) begin
        free_entry  = {HELD_W{1'b0}};
        drain_found = 1'b0;
        drain_entry = {HELD_W{1'b0}};
        for (entry = HELD_FILLS - 1; entry >= 0; entry = entry - 1) begin
            if (!held_used_reg[entry]) begin
                free_entry = entry[HELD_W-1:0];
            end
            if (held_full_reg[entry] && held_ready_reg[entry]) begin
                drain_found = 1'b1;
                drain_entry = entry[HELD_W-1:0];
            end
        end
    end

    wire [HELD_W-1:0] fill_entry = fill_first ? free_entry : fill_entry_reg;
    wire              drain_write = drain_valid_reg && !fill_write;
    wire              drain_read = drain_found && (!drain_valid_reg || drain_write);

    always @(posedge clk) begin
        if (!rst_n) begin
            held_used_reg    <= {HELD_FILLS{1'b0}};
            held_ready_reg   <= {HELD_FILLS{1'b0}};
            held_full_reg    <= {HELD_FILLS{1'b0}};
            fill_held_reg    <= 1'b0;
            fill_current_reg <= 1'b0;
            fill_entry_reg   <= {HELD_W{1'b0}};
            drain_valid_reg  <= 1'b0;
        end else begin
            if (fill_first) begin
                fill_held_reg    <= fill_to_held;
                fill_current_reg <= slot_pending_reg[fill_slot];
                fill_entry_reg   <= free_entry;
            end
            for (entry = 0; entry < HELD_FILLS; entry = entry + 1) begin
                if (older_done && held_used_reg[entry] && (held_slot_reg[entry] == read_slot)) begin
                    held_ready_reg[entry] <= 1'b1;
                end
            end
            if (fill_first && fill_to_held) begin
                held_used_reg[free_entry]  <= 1'b1;
                held_ready_reg[free_entry] <= older_done && (read_slot == fill_slot);
            end
            if (fill_done && fill_to_held) begin
                held_full_reg[fill_entry] <= 1'b1;
            end
            if (drain_read) begin
                held_full_reg[drain_entry] <= 1'b0;
            end
            if (drain_write) begin
                held_used_reg[drain_entry_reg]  <= 1'b0;
                held_ready_reg[drain_entry_reg] <= 1'b0;
            end
            if (drain_read) begin
                drain_valid_reg <= 1'b1;
            end else if (drain_write) begin
                drain_valid_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (fill_first && fill_to_held) begin
            held_slot_reg[free_entry] <= fill_slot;
        end
        if (drain_read) begin
            drain_entry_reg <= drain_entry;
            drain_slot_reg  <= held_slot_reg[drain_entry];
        end
    end

    wire [255:0] held_low;
    wire [255:0] held_high;

    lv_ram_tp #(
        .WIDTH(256),
        .DEPTH(HELD_FILLS)
    ) u_held_low (
        .clk    (clk),
        .wr_en  (fill_write && fill_to_held && !fill_high),
        .wr_addr(fill_entry),
        .wr_data(fill_data),
        .rd_en  (drain_read),
        .rd_addr(drain_entry),
        .rd_data(held_low)
    );

    lv_ram_tp #(
        .WIDTH(256),
        .DEPTH(HELD_FILLS)
    ) u_held_high (
        .clk    (clk),
        .wr_en  (fill_write && fill_to_held && fill_high),
        .wr_addr(fill_entry),
        .wr_data(fill_data),
        .rd_en  (drain_read),
        .rd_addr(drain_entry),
        .rd_data(held_high)
    );

    // ------------------------------------------------------------------------
    // L1 data, rows 0 and 1 of each tile in one RAM, rows 2 and 3 in the other
    // ------------------------------------------------------------------------
    wire              low_write = (fill_direct && !fill_high) || drain_write;
    wire              high_write = (fill_direct && fill_high) || drain_write;
    wire [SLOT_W-1:0] write_slot = drain_write ? drain_slot_reg : fill_slot;

    lv_ram_tp #(
        .WIDTH(256),
        .DEPTH(SLOTS)
    ) u_data_low (
        .clk    (clk),
        .wr_en  (low_write),
        .wr_addr(write_slot),
        .wr_data(drain_write ? held_low : fill_data),
        .rd_en  (read_en),
        .rd_addr(read_slot),
        .rd_data(data_low)
    );

    lv_ram_tp #(
        .WIDTH(256),
        .DEPTH(SLOTS)
    ) u_data_high (
        .clk    (clk),
        .wr_en  (high_write),
        .wr_addr(write_slot),
        .wr_data(drain_write ? held_high : fill_data),
        .rd_en  (read_en),
        .rd_addr(read_slot),
        .rd_data(data_high)
    );

    // ------------------------------------------------------------------------
    // Read queue: slots in request order
    // ------------------------------------------------------------------------
    // The queue head comes from the RAM output register, so the pending
    // lookup and the read enable start at a flop.
    wire queue_valid;

    lv_deep_fifo #(
        .WIDTH(SLOT_W),
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(check_go),
        .s_ready(queue_in_ready),
        .s_data (check_slot_reg),
        .m_valid(queue_valid),
        .m_ready(read_en),
        .m_data (read_slot)
    );

    // ------------------------------------------------------------------------
    // Tile reads, one per cycle
    // ------------------------------------------------------------------------
    reg read_pending_reg;
    wire [2:0] tile_count;
    wire tile_in_ready_unused;
    wire tile_valid;
    wire tile_ready;
    wire [511:0] tile_data;

    // The reads of a slot's older tile come first in the queue. While any
    // is left the head waits only for the older fill, and after them for the
    // deferred one too.
    wire [2:0] tile_used = tile_count + {2'd0, read_pending_reg};
    wire         read_blocked = slot_pending_reg[read_slot]
        || ((slot_older_reg[read_slot] == 7'd0) && slot_deferred_reg[read_slot]);
    assign read_en    = queue_valid && !read_blocked && (tile_used < TILE_FIFO_DEPTH[2:0]);
    assign stall_read = queue_valid && read_blocked;

    always @(posedge clk) begin
        if (!rst_n) begin
            read_pending_reg <= 1'b0;
        end else begin
            read_pending_reg <= read_en;
        end
    end

    lv_fifo #(
        .WIDTH(512),
        .DEPTH(TILE_FIFO_DEPTH)
    ) u_tile_fifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(read_pending_reg),
        .s_ready(tile_in_ready_unused),
        .s_data ({data_high, data_low}),
        .m_valid(tile_valid),
        .m_ready(tile_ready),
        .m_data (tile_data),
        .count  (tile_count)
    );

    // ------------------------------------------------------------------------
    // Slot state
    // ------------------------------------------------------------------------
    integer slot;
    always @(posedge clk) begin
        if (!rst_n) begin
            slot_valid_reg    <= {SLOTS{1'b0}};
            slot_pending_reg  <= {SLOTS{1'b0}};
            slot_deferred_reg <= {SLOTS{1'b0}};
            misses_reg        <= 7'd0;
            deferrals_reg     <= {(HELD_W + 1) {1'b0}};
            for (slot = 0; slot < SLOTS; slot = slot + 1) begin
                slot_refs_reg[slot]  <= 7'd0;
                slot_older_reg[slot] <= 7'd0;
            end
        end else begin
            if (pic_start) begin
                slot_valid_reg <= {SLOTS{1'b0}};
            end else if (check_miss) begin
                slot_valid_reg[check_slot_reg] <= 1'b1;
            end
            if (check_miss && !check_defer) begin
                slot_pending_reg[check_slot_reg] <= 1'b1;
            end
            if (fill_done && fill_current_reg) begin
                slot_pending_reg[fill_slot] <= 1'b0;
            end
            if (check_defer) begin
                slot_deferred_reg[check_slot_reg] <= 1'b1;
            end
            if (fill_done && !fill_current_reg && !fill_to_held) begin
                slot_deferred_reg[fill_slot] <= 1'b0;
            end
            if (drain_write) begin
                slot_deferred_reg[drain_slot_reg] <= 1'b0;
            end
            misses_reg <= misses_reg + {6'd0, check_miss} - {6'd0, fill_done};
            deferrals_reg <= deferrals_reg + {{HELD_W{1'b0}}, check_defer}
                - {{HELD_W{1'b0}}, fill_done && !fill_current_reg && !fill_to_held}
                - {{HELD_W{1'b0}}, drain_write};
            for (slot = 0; slot < SLOTS; slot = slot + 1) begin
                slot_refs_reg[slot] <= slot_refs_reg[slot]
                    + {6'd0, check_go && (check_slot_reg == slot[SLOT_W-1:0])}
                    - {6'd0, read_en && (read_slot == slot[SLOT_W-1:0])};
                if (check_defer && (check_slot_reg == slot[SLOT_W-1:0])) begin
                    slot_older_reg[slot] <= slot_refs_reg[slot]
                        - {6'd0, read_en && (read_slot == slot[SLOT_W-1:0])};
                end else if (read_en && (read_slot == slot[SLOT_W-1:0])
                             && (slot_older_reg[slot] != 7'd0)) begin
                    slot_older_reg[slot] <= slot_older_reg[slot] - 7'd1;
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Window assembly
    // ------------------------------------------------------------------------
    lv_ref_asm u_asm (
        .clk            (clk),
        .rst_n          (rst_n),
        .s_win_valid    (win_out_valid),
        .s_win_ready    (win_out_ready),
        .s_win_plane    (win_out[WIN_PLANE]),
        .s_win_x0       (win_out[WIN_X0+:17]),
        .s_win_y0       (win_out[WIN_Y0+:17]),
        .s_win_max_x    (win_out[WIN_MAX_X+:13]),
        .s_win_max_y    (win_out[WIN_MAX_Y+:13]),
        .s_win_tile_x   (win_out[WIN_TILE_X+:9]),
        .s_win_tile_cols(win_out[WIN_TILE_COLS+:2]),
        .s_win_tile_row0(win_out[WIN_TILE_ROW0+:11]),
        .s_win_tile_row1(win_out[WIN_TILE_ROW1+:11]),
        .s_win_rows     (win_out[WIN_ROWS+:5]),
        .s_win_frac_x   (win_out[WIN_FRAC_X+:3]),
        .s_win_frac_y   (win_out[WIN_FRAC_Y+:3]),
        .s_win_blk_x    (win_out[WIN_BLK_X+:2]),
        .s_win_blk_y    (win_out[WIN_BLK_Y+:2]),
        .s_win_width    (win_out[WIN_WIDTH+:2]),
        .s_win_mb_last  (win_out[WIN_MB_LAST]),
        .s_tile_valid   (tile_valid),
        .s_tile_ready   (tile_ready),
        .s_tile_data    (tile_data),
        .rw_valid       (rw_valid),
        .rw_ready       (rw_ready),
        .rw_data        (rw_data),
        .rw_plane       (rw_plane),
        .rw_first       (rw_first),
        .rw_last        (rw_last),
        .rw_mb_last     (rw_mb_last),
        .rw_frac_x      (rw_frac_x),
        .rw_frac_y      (rw_frac_y),
        .rw_blk_x       (rw_blk_x),
        .rw_blk_y       (rw_blk_y),
        .rw_width       (rw_width)
    );

endmodule
