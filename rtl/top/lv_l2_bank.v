// ============================================================================
// lv_l2_bank.v : one L2 bank, tag pipeline, misses and data
// ============================================================================
`include "lv_defs.vh"

module lv_l2_bank #(
    parameter BANK   = 0,
    parameter NP     = 2,
    parameter PINS   = `LV_L2_OQ_DEPTH + 1,
    parameter SLOT_W = 5
) (
    input wire clk,
    input wire rst_n,

    // Lookups from the ports, one per port
    input  wire [               NP-1:0] req_valid,
    output wire [               NP-1:0] req_grant,
    input  wire [  NP*`LV_L2_TAG_W-1:0] req_tag,
    input  wire [  NP*`LV_L2_ROW_W-1:0] req_row,
    input  wire [NP*`LV_L2_SECTORS-1:0] req_mask,
    input  wire [NP*`LV_L2_SECTORS-1:0] req_fill,
    input  wire [        NP*SLOT_W-1:0] req_slot,
    input  wire                         prio_port,

    // Lines held by queued reads of every port
    input wire [              NP*PINS-1:0] pin_valid,
    input wire [NP*PINS*`LV_L2_BANK_W-1:0] pin_bank,
    input wire [ NP*PINS*`LV_L2_ROW_W-1:0] pin_row,
    input wire [            NP*PINS*2-1:0] pin_half,
    input wire [ NP*PINS*`LV_L2_WAY_W-1:0] pin_way0,
    input wire [ NP*PINS*`LV_L2_WAY_W-1:0] pin_way1,

    // Lookup results
    output reg                     res_valid,
    output reg                     res_port,
    output reg [       SLOT_W-1:0] res_slot,
    output reg [              1:0] res_kind,
    output reg [ `LV_L2_WAY_W-1:0] res_way0,
    output reg [ `LV_L2_WAY_W-1:0] res_way1,
    output reg [`LV_L2_MSHR_W-1:0] res_mshr,

    // Fill completion broadcast
    output reg                     done_valid,
    output reg [`LV_L2_MSHR_W-1:0] done_mshr,
    output reg                     done_err,

    // Fill read address
    output wire                     ar_valid,
    input  wire                     ar_take,
    output wire [   `LV_ADDR_W-1:0] ar_addr,
    output wire [`LV_MEM_LEN_W-1:0] ar_len,
    output wire [`LV_L2_MSHR_W-1:0] ar_mshr,

    // Fill data, in burst order
    input wire                     fill_valid,
    input wire [`LV_L2_MSHR_W-1:0] fill_mshr,
    input wire [`LV_MEM_LEN_W-1:0] fill_beat,
    input wire [   `LV_MEM_DW-1:0] fill_data,
    input wire                     fill_err,
    input wire                     fill_last,

    // Data reads of the ports
    input  wire [        NP-1:0] rd_req,
    input  wire [     NP*10-1:0] rd_addr,
    output wire [        NP-1:0] rd_grant,
    output reg  [        NP-1:0] rd_done,
    output wire [`LV_MEM_DW-1:0] rd_data,

    // Invalidation pass over every row
    input  wire        walk_start,
    input  wire [27:0] walk_page,
    input  wire [15:0] walk_pages,
    output wire        walk_done,

    // State and events
    output wire [`LV_L2_MSHRS-1:0] mshr_busy,
    output wire                    ev_hit,
    output wire                    ev_miss,
    output wire                    ev_alloc
);

    // ------------------------------------------------------------------------
    // Widths and codes
    // ------------------------------------------------------------------------
    localparam TAG_W = `LV_L2_TAG_W;
    localparam ROW_W = `LV_L2_ROW_W;
    localparam WAY_W = `LV_L2_WAY_W;
    localparam WAYS = `LV_L2_WAYS;
    localparam SECS = `LV_L2_SECTORS;
    localparam NM = `LV_L2_MSHRS;
    localparam MW = `LV_L2_MSHR_W;
    localparam ROWS = `LV_L2_ROWS;
    localparam NE = NP * PINS;

    // One tag entry: {valid, tag, sector valid bits}
    localparam ENT_W = 1 + TAG_W + 4;
    localparam ROW_BITS = 2 * WAYS * ENT_W;

    localparam [1:0] OP_REQ = 2'd0;
    localparam [1:0] OP_FILL = 2'd1;
    localparam [1:0] OP_INVAL = 2'd2;

    localparam [1:0] RES_READY = 2'd0;
    localparam [1:0] RES_WAIT = 2'd1;
    localparam [1:0] RES_UNCACHED = 2'd2;

    localparam [2:0] M_FREE = 3'd0;
    localparam [2:0] M_AR = 3'd1;
    localparam [2:0] M_OUT = 3'd2;
    localparam [2:0] M_FILLED = 3'd3;
    localparam [2:0] M_PIPE = 3'd4;

    localparam [2:0] BANK_ID = BANK;

    integer             i;
    integer             j;

    // ------------------------------------------------------------------------
    // Miss entries
    // ------------------------------------------------------------------------
    reg     [      2:0] m_state_reg[0:NM-1];
    reg     [TAG_W-1:0] m_tag_reg  [0:NM-1];
    reg     [ROW_W-1:0] m_row_reg  [0:NM-1];
    reg     [      2:0] m_first_reg[0:NM-1];
    reg     [      2:0] m_last_reg [0:NM-1];
    reg     [ SECS-1:0] m_wmask_reg[0:NM-1];
    reg     [      1:0] m_has_reg  [0:NM-1];
    reg     [WAY_W-1:0] m_way0_reg [0:NM-1];
    reg     [WAY_W-1:0] m_way1_reg [0:NM-1];
    reg     [   NM-1:0] m_err_reg;
    // Older fills of the same block that were outstanding at allocation
    reg     [   NM-1:0] m_older_reg[0:NM-1];

    // Miss entry codes past the table read zero rather than an undefined
    // entry. The encoders and the fill ID never give such a code.
    localparam [MW:0] NM_END = NM[MW:0];

    // ------------------------------------------------------------------------
    // Pipeline registers
    // ------------------------------------------------------------------------
    reg                 c_valid_reg;
    reg  [         1:0] c_op_reg;
    reg                 c_port_reg;
    reg  [  SLOT_W-1:0] c_slot_reg;
    reg  [   TAG_W-1:0] c_tag_reg;
    reg  [   ROW_W-1:0] c_row_reg;
    reg  [    SECS-1:0] c_mask_reg;
    reg  [    SECS-1:0] c_fill_reg;
    reg  [      MW-1:0] c_mshr_reg;

    reg                 w_valid_reg;
    reg  [   ROW_W-1:0] w_row_reg;
    reg  [ROW_BITS-1:0] w_data_reg;

    reg  [   WAY_W-1:0] victim_reg;
    reg  [   ROW_W-1:0] res_row_reg;
    reg  [         1:0] res_half_reg;

    reg                 walk_active_reg;
    reg                 walk_all_reg;
    reg                 walk_done_reg;
    reg  [   ROW_W-1:0] walk_row_reg;
    reg  [        27:0] walk_page_reg;
    reg  [        15:0] walk_pages_reg;

    // ------------------------------------------------------------------------
    // Tag-port arbitration
    // ------------------------------------------------------------------------
    // The W stage owns the one-port tag RAM in its cycle. Otherwise the walk
    // goes first, then a returned fill, then a lookup.
    // An invalidation row spends a cycle in X after C, so T also waits in
    // the cycle after it issues one.
    wire                c_inval;
    wire                tag_port_free = !w_valid_reg && !c_inval;

    reg  [      NM-1:0] m_filled;
    reg  [      NM-1:0] m_free;
    reg  [      MW-1:0] filled_index;
    reg  [      MW-1:0] free_index;
    reg  [         3:0] busy_count;
    wire [      MW-1:0] ar_index;
    wire [         3:0] ar_count;
    wire                ar_room;

    always @(*) begin
        filled_index = {MW{1'b0}};
        free_index   = {MW{1'b0}};
        busy_count   = 4'd0;
        for (i = NM - 1; i >= 0; i = i - 1) begin
            m_filled[i] = (m_state_reg[i] == M_FILLED);
            m_free[i]   = (m_state_reg[i] == M_FREE);
            if (m_filled[i]) begin
                filled_index = i[MW-1:0];
            end
            if (m_free[i]) begin
                free_index = i[MW-1:0];
            end
        end
        for (i = 0; i < NM; i = i + 1) begin
            busy_count = busy_count + {3'd0, !m_free[i]};
        end
    end

    // A lookup enters only when a miss entry is sure to be free for it
    wire [3:0] reserved = busy_count + {3'd0, c_valid_reg && (c_op_reg == OP_REQ)};
    wire       lookup_room = (reserved < NM);

    wire       walk_issue = tag_port_free && walk_active_reg;
    wire       fill_issue = tag_port_free && !walk_active_reg && (|m_filled);
    wire       req_open = tag_port_free && !walk_active_reg && !(|m_filled) && lookup_room;

    // Requests of a build with one port are padded to a pair, and the port
    // select is held at zero so that no index passes the last port.
    wire [1:0] req_pair;
    wire [1:0] rd_pair;

    generate
        if (NP > 1) begin : g_pair
            assign req_pair = req_valid[1:0];
            assign rd_pair  = rd_req[1:0];
        end else begin : g_single
            assign req_pair = {1'b0, req_valid[0]};
            assign rd_pair  = {1'b0, rd_req[0]};
        end
    endgenerate

    wire first_port = prio_port;
    wire take_first = req_open && req_pair[first_port];
    wire take_second = req_open && !req_pair[first_port] && req_pair[!first_port];
    wire req_port = (NP > 1) && (take_first ? first_port : !first_port);
    wire req_issue = take_first || take_second;

    assign req_grant[0] = req_issue && (req_port == 1'b0);

    generate
        if (NP > 1) begin : g_req_grant1
            assign req_grant[1] = req_issue && (req_port == 1'b1);
        end
    endgenerate

    // ------------------------------------------------------------------------
    // Tag RAM
    // ------------------------------------------------------------------------
    wire [   ROW_W-1:0] t_row = walk_issue ? walk_row_reg :
        fill_issue ? (({1'b0, filled_index} < NM_END) ? m_row_reg[filled_index] : {ROW_W{1'b0}}) :
        req_row[req_port*ROW_W+:ROW_W];
    wire [ROW_BITS-1:0] ram_rdata;

    lv_ram_sp #(
        .WIDTH(ROW_BITS),
        .DEPTH(ROWS)
    ) u_tags (
        .clk  (clk),
        .en   (w_valid_reg || walk_issue || fill_issue || req_issue),
        .we   (w_valid_reg),
        .addr (w_valid_reg ? w_row_reg : t_row),
        .wdata(w_data_reg),
        .rdata(ram_rdata)
    );

    // ------------------------------------------------------------------------
    // C stage: compare against the row, with the W stage's write forwarded
    // ------------------------------------------------------------------------
    // The row match is found a cycle ahead, when T picks its row
    reg                 row_match_reg;
    wire                forward = w_valid_reg && row_match_reg;
    wire [ROW_BITS-1:0] row = forward ? w_data_reg : ram_rdata;

    reg  [         1:0] hit_any;
    reg  [   WAY_W-1:0] hit_way      [0:1];
    reg  [    SECS-1:0] sec_valid;
    reg  [      NM-1:0] pend_match;
    reg  [      NM-1:0] pend_match_reg;
    reg  [      MW-1:0] pend_index;
    reg  [    WAYS-1:0] pinned       [0:1];

    // Tags are compared in both the RAM row and the forwarded row, and the
    // forwarding select comes after the compare.
    reg  [         1:0] hit_any_src  [0:1];
    reg  [   WAY_W-1:0] hit_way_src  [0:3];
    reg  [    SECS-1:0] sec_valid_src[0:1];
    reg  [ROW_BITS-1:0] source;
    integer             m;

    always @(*) begin
        for (m = 0; m < 2; m = m + 1) begin
            source = (m == 0) ? ram_rdata : w_data_reg;
            hit_any_src[m] = 2'b00;
            hit_way_src[2*m] = {WAY_W{1'b0}};
            hit_way_src[2*m+1] = {WAY_W{1'b0}};
            sec_valid_src[m] = {SECS{1'b0}};
            for (i = 0; i < 2; i = i + 1) begin
                for (j = 0; j < WAYS; j = j + 1) begin
                    if (source[(i*WAYS+j)*ENT_W+ENT_W-1] &&
                        (source[(i*WAYS+j)*ENT_W+4+:TAG_W] == c_tag_reg)) begin
                        hit_any_src[m][i]        = 1'b1;
                        hit_way_src[2*m+i]       = j[WAY_W-1:0];
                        sec_valid_src[m][i*4+:4] = source[(i*WAYS+j)*ENT_W+:4];
                    end
                end
            end
        end
        hit_any    = forward ? hit_any_src[1] : hit_any_src[0];
        hit_way[0] = forward ? hit_way_src[2] : hit_way_src[0];
        hit_way[1] = forward ? hit_way_src[3] : hit_way_src[1];
        sec_valid  = forward ? sec_valid_src[1] : sec_valid_src[0];
    end

    // Outstanding fills of the block, the sectors they write, and the
    // youngest of them. Fills of a bank return in allocation order, so the
    // youngest completes after every other fill of its block.
    reg [SECS-1:0] pend_cover;
    reg [  NM-1:0] pend_younger;

    always @(*) begin
        pend_match = pend_match_reg;
        pend_index = {MW{1'b0}};
        pend_cover = {SECS{1'b0}};
        for (i = 0; i < NM; i = i + 1) begin
            pend_younger[i] = 1'b0;
            for (j = 0; j < NM; j = j + 1) begin
                if (pend_match[j] && m_older_reg[j][i]) begin
                    pend_younger[i] = 1'b1;
                end
            end
            if (pend_match[i]) begin
                pend_cover = pend_cover | m_wmask_reg[i];
                if (!pend_younger[i]) begin
                    pend_index = i[MW-1:0];
                end
            end
        end
    end

    // Ways that a queued read or an outstanding fill still needs
    always @(*) begin
        pinned[0] = {WAYS{1'b0}};
        pinned[1] = {WAYS{1'b0}};
        for (i = 0; i < NE; i = i + 1) begin
            if (pin_valid[i] && (pin_bank[i*3+:3] == BANK_ID) &&
                (pin_row[i*ROW_W+:ROW_W] == c_row_reg)) begin
                if (pin_half[i*2]) begin
                    pinned[0][pin_way0[i*WAY_W+:WAY_W]] = 1'b1;
                end
                if (pin_half[i*2+1]) begin
                    pinned[1][pin_way1[i*WAY_W+:WAY_W]] = 1'b1;
                end
            end
        end
        // The result of the previous compare reaches its queue a cycle late
        if (res_valid && (res_kind != RES_UNCACHED) && (res_row_reg == c_row_reg)) begin
            if (res_half_reg[0]) begin
                pinned[0][res_way0] = 1'b1;
            end
            if (res_half_reg[1]) begin
                pinned[1][res_way1] = 1'b1;
            end
        end
        for (i = 0; i < NM; i = i + 1) begin
            if (!m_free[i] && (m_row_reg[i] == c_row_reg)) begin
                if (m_has_reg[i][0]) begin
                    pinned[0][m_way0_reg[i]] = 1'b1;
                end
                if (m_has_reg[i][1]) begin
                    pinned[1][m_way1_reg[i]] = 1'b1;
                end
            end
        end
    end

    // Victim of each half: the first free way from the rotating pointer
    reg [WAY_W-1:0] victim       [0:1];
    reg [      1:0] victim_found;
    reg [WAY_W-1:0] probe;

    always @(*) begin
        for (i = 0; i < 2; i = i + 1) begin
            victim[i]       = {WAY_W{1'b0}};
            victim_found[i] = 1'b0;
            for (j = WAYS - 1; j >= 0; j = j - 1) begin
                probe = victim_reg + j[WAY_W-1:0];
                if (!pinned[i][probe]) begin
                    victim[i]       = probe;
                    victim_found[i] = 1'b1;
                end
            end
        end
    end

    // Lookup decision
    // A read waits for the fills of its block when they cover every sector
    // it misses. Otherwise a fill reads its uncovered sectors and the
    // uncovered sectors of the read's fill mask.
    wire [ SECS-1:0] missing = ~sec_valid;
    wire [ SECS-1:0] needed = c_mask_reg & missing;
    wire [ SECS-1:0] uncovered = missing & ~pend_cover;
    wire [ SECS-1:0] fetch = uncovered & (c_mask_reg | c_fill_reg);
    wire             is_hit = (needed == {SECS{1'b0}});
    wire             is_pend = ((needed & ~pend_cover) == {SECS{1'b0}});
    reg  [ SECS-1:0] fetch_write;
    // The burst writes sectors in a half exactly when it fetches one there
    wire [      1:0] need_half = {|fetch[7:4], |fetch[3:0]};
    wire [      1:0] need_alloc = need_half & ~hit_any;
    wire             can_alloc = &(victim_found | ~need_alloc);
    wire             c_req = c_valid_reg && (c_op_reg == OP_REQ);
    wire             do_alloc = c_req && !is_hit && !is_pend && can_alloc;
    wire             do_uncached = c_req && !is_hit && !is_pend && !can_alloc;

    wire [WAY_W-1:0] way0 = need_alloc[0] ? victim[0] : hit_way[0];
    wire [WAY_W-1:0] way1 = need_alloc[1] ? victim[1] : hit_way[1];

    reg  [      2:0] miss_first;
    reg  [      2:0] miss_last;

    // The burst runs from the first to the last sector to fetch. It writes
    // the sectors in that range that are missing and not being fetched by
    // an older fill.
    always @(*) begin
        miss_first = 3'd0;
        miss_last  = 3'd0;
        for (i = SECS - 1; i >= 0; i = i - 1) begin
            if (fetch[i]) begin
                miss_first = i[2:0];
            end
        end
        for (i = 0; i < SECS; i = i + 1) begin
            if (fetch[i]) begin
                miss_last = i[2:0];
            end
        end
        for (i = 0; i < SECS; i = i + 1) begin
            fetch_write[i] = uncovered[i] && (i[2:0] >= miss_first) && (i[2:0] <= miss_last);
        end
    end

    // ------------------------------------------------------------------------
    // Row written back by the W stage
    // ------------------------------------------------------------------------
    wire c_fill = c_valid_reg && (c_op_reg == OP_FILL);
    assign c_inval = c_valid_reg && (c_op_reg == OP_INVAL);
    wire [    SECS-1:0] fill_wmask = ({1'b0, c_mshr_reg} < NM_END) ? m_wmask_reg[c_mshr_reg] :
        {SECS{1'b0}};
    wire [1:0] fill_has = (({1'b0, c_mshr_reg} < NM_END) ? m_has_reg[c_mshr_reg] : {2{1'b0}});
    wire [   WAY_W-1:0] fill_way0 = ({1'b0, c_mshr_reg} < NM_END) ? m_way0_reg[c_mshr_reg] :
        {WAY_W{1'b0}};
    wire [   WAY_W-1:0] fill_way1 = ({1'b0, c_mshr_reg} < NM_END) ? m_way1_reg[c_mshr_reg] :
        {WAY_W{1'b0}};
    wire fill_ok = !(({1'b0, c_mshr_reg} < NM_END) ? m_err_reg[c_mshr_reg] : 1'b0);

    // ------------------------------------------------------------------------
    // X stage: an invalidation row is held for a cycle and compared against
    // the page range from flops, so the page compare is off the C path
    // ------------------------------------------------------------------------
    reg                 x_valid_reg;
    reg [    ROW_W-1:0] x_row_reg;
    reg [ ROW_BITS-1:0] x_data_reg;
    reg [ ROW_BITS-1:0] x_row_cleared;
    reg [         27:0] entry_page;

    always @(*) begin
        x_row_cleared = x_data_reg;
        entry_page    = 28'd0;
        for (i = 0; i < 2 * WAYS; i = i + 1) begin
            entry_page = {x_data_reg[i*ENT_W+4+:TAG_W], x_row_reg[ROW_W-1:1]};
            if (walk_all_reg || ((entry_page - walk_page_reg) < {12'd0, walk_pages_reg})) begin
                x_row_cleared[i*ENT_W+ENT_W-1] = 1'b0;
            end
        end
    end

    reg [ROW_BITS-1:0] new_row;
    reg new_write;

    always @(*) begin
        new_row   = row;
        new_write = 1'b0;
        if (do_alloc) begin
            new_write = 1'b1;
            if (need_alloc[0]) begin
                new_row[victim[0]*ENT_W+:ENT_W] = {1'b1, c_tag_reg, 4'b0000};
            end
            if (need_alloc[1]) begin
                new_row[(WAYS+{30'd0, victim[1]})*ENT_W+:ENT_W] = {1'b1, c_tag_reg, 4'b0000};
            end
        end
        if (c_fill && fill_ok) begin
            new_write = 1'b1;
            if (fill_has[0]) begin
                new_row[fill_way0*ENT_W+:4] = row[fill_way0*ENT_W+:4] | fill_wmask[3:0];
            end
            if (fill_has[1]) begin
                new_row[(WAYS+{30'd0, fill_way1})*ENT_W+:4] = row[(WAYS+{30'd0, fill_way1})*ENT_W+:4] |
                    fill_wmask[7:4];
            end
        end
    end

    // The outstanding fills of the block a lookup enters C with are found in
    // T, from the miss entries as C leaves them at the end of this cycle.
    wire [TAG_W-1:0] t_tag = req_tag[req_port*TAG_W+:TAG_W];
    reg  [   NM-1:0] pend_match_next;

    always @(*) begin
        for (i = 0; i < NM; i = i + 1) begin
            pend_match_next[i] = !m_free[i] && (m_row_reg[i] == t_row) &&
                (m_tag_reg[i] == t_tag);
            if (c_fill && (c_mshr_reg == i[MW-1:0])) begin
                pend_match_next[i] = 1'b0;
            end
            if (do_alloc && (free_index == i[MW-1:0])) begin
                pend_match_next[i] = (c_row_reg == t_row) && (c_tag_reg == t_tag);
            end
        end
    end

    // ------------------------------------------------------------------------
    // Pipeline and miss entry updates
    // ------------------------------------------------------------------------
    wire [MW-1:0] fill_write_mshr = fill_mshr;
    wire [   2:0] fill_first = ({1'b0, fill_write_mshr} < NM_END) ? m_first_reg[fill_write_mshr] :
        3'd0;
    wire [2:0] fill_sector = fill_first + fill_beat;

    always @(posedge clk) begin
        if (!rst_n) begin
            c_valid_reg     <= 1'b0;
            x_valid_reg     <= 1'b0;
            w_valid_reg     <= 1'b0;
            victim_reg      <= {WAY_W{1'b0}};
            // The tag RAM holds any value after reset, so the first pass
            // clears every entry before a lookup enters.
            walk_active_reg <= 1'b1;
            walk_all_reg    <= 1'b1;
            walk_done_reg   <= 1'b0;
            walk_row_reg    <= {ROW_W{1'b0}};
            m_err_reg       <= {NM{1'b0}};
            for (i = 0; i < NM; i = i + 1) begin
                m_state_reg[i] <= M_FREE;
            end
        end else begin
            // T to C
            c_valid_reg <= walk_issue || fill_issue || req_issue;
            if (walk_issue) begin
                c_op_reg <= OP_INVAL;
            end else if (fill_issue) begin
                c_op_reg <= OP_FILL;
            end else begin
                c_op_reg <= OP_REQ;
            end
            c_row_reg <= t_row;
            row_match_reg <= ((x_valid_reg ? x_row_reg : c_row_reg) == t_row);
            c_mshr_reg <= filled_index;
            c_port_reg <= req_port;
            c_slot_reg <= req_slot[req_port*SLOT_W+:SLOT_W];
            c_tag_reg  <= fill_issue ?
                (({1'b0, filled_index} < NM_END) ? m_tag_reg[filled_index] : {TAG_W{1'b0}}) :
                req_tag[req_port*TAG_W+:TAG_W];
            c_mask_reg <= req_mask[req_port*SECS+:SECS];
            c_fill_reg <= req_fill[req_port*SECS+:SECS];
            pend_match_reg <= pend_match_next;
            if (fill_issue) begin
                m_state_reg[filled_index] <= M_PIPE;
            end

            // C to X, and C or X to W. C is empty while X holds a row.
            x_valid_reg <= c_inval;
            x_row_reg   <= c_row_reg;
            x_data_reg  <= row;
            w_valid_reg <= new_write || x_valid_reg;
            w_row_reg   <= x_valid_reg ? x_row_reg : c_row_reg;
            w_data_reg  <= x_valid_reg ? x_row_cleared : new_row;

            if (do_alloc) begin
                m_state_reg[free_index] <= M_AR;
                m_tag_reg[free_index]   <= c_tag_reg;
                m_row_reg[free_index]   <= c_row_reg;
                m_first_reg[free_index] <= miss_first;
                m_last_reg[free_index]  <= miss_last;
                m_wmask_reg[free_index] <= fetch_write;
                m_has_reg[free_index]   <= need_half;
                m_way0_reg[free_index]  <= way0;
                m_way1_reg[free_index]  <= way1;
                m_older_reg[free_index] <= pend_match;
                for (i = 0; i < NM; i = i + 1) begin
                    m_older_reg[i][free_index] <= 1'b0;
                end
                // An error on an older fill of the block is this fill's too,
                // since its reads may need the older fill's sectors.
                m_err_reg[free_index] <= |(pend_match & m_err_reg) ||
                    (fill_valid && fill_err &&
                     (({1'b0, fill_write_mshr} < NM_END) ? pend_match[fill_write_mshr] : 1'b0));
                if (|need_alloc) begin
                    victim_reg <= victim_reg + 1'b1;
                end
            end
            if (c_fill) begin
                m_state_reg[c_mshr_reg] <= M_FREE;
            end

            // Fill address taken, and fill data
            if (ar_take) begin
                m_state_reg[ar_index] <= M_OUT;
            end
            if (fill_valid) begin
                if (fill_err) begin
                    m_err_reg[fill_write_mshr] <= 1'b1;
                    for (i = 0; i < NM; i = i + 1) begin
                        if (!m_free[i] && (({1'b0, fill_write_mshr} < NM_END) ?
                                m_older_reg[i][fill_write_mshr] : 1'b0)) begin
                            m_err_reg[i] <= 1'b1;
                        end
                    end
                end
                if (fill_last) begin
                    m_state_reg[fill_write_mshr] <= M_FILLED;
                end
            end

            // Invalidation pass
            walk_done_reg <= 1'b0;
            if (walk_start) begin
                walk_active_reg <= 1'b1;
                walk_row_reg    <= {ROW_W{1'b0}};
                walk_page_reg   <= walk_page;
                walk_pages_reg  <= walk_pages;
            end else if (walk_issue) begin
                walk_row_reg <= walk_row_reg + 1'b1;
                if (walk_row_reg == ROWS[ROW_W-1:0] - 1'b1) begin
                    walk_active_reg <= 1'b0;
                end
            end
            if (x_valid_reg && (x_row_reg == ROWS[ROW_W-1:0] - 1'b1)) begin
                walk_done_reg <= 1'b1;
                walk_all_reg  <= 1'b0;
            end
        end
    end

    // C stage outputs, registered
    always @(posedge clk) begin
        if (!rst_n) begin
            res_valid  <= 1'b0;
            done_valid <= 1'b0;
        end else begin
            res_valid <= c_req;
            res_port <= c_port_reg;
            res_slot <= c_slot_reg;
            res_kind <= is_hit ? RES_READY : (do_uncached ? RES_UNCACHED : RES_WAIT);
            res_way0 <= way0;
            res_way1 <= way1;
            res_mshr <= is_pend ? pend_index : free_index;
            res_row_reg <= c_row_reg;
            res_half_reg <= {|c_mask_reg[7:4], |c_mask_reg[3:0]};
            done_valid <= c_fill;
            done_mshr <= c_mshr_reg;
            done_err <= !fill_ok;
        end
    end

    assign walk_done = walk_done_reg;
    assign ev_hit = c_req && is_hit;
    assign ev_miss = c_req && !is_hit;
    assign ev_alloc = do_alloc;

    assign mshr_busy = ~m_free;

    // ------------------------------------------------------------------------
    // Fill read address, in allocation order
    // sector of the block
    // ------------------------------------------------------------------------
    lv_fifo #(
        .WIDTH(MW),
        .DEPTH(NM)
    ) u_ar_order (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(do_alloc),
        .s_ready(ar_room),
        .s_data (free_index),
        .m_valid(ar_valid),
        .m_ready(ar_take),
        .m_data (ar_index),
        .count  (ar_count)
    );

    wire [2:0] ar_last = ({1'b0, ar_index} < NM_END) ? m_last_reg[ar_index] : 3'd0;
    wire [2:0] ar_first = ({1'b0, ar_index} < NM_END) ? m_first_reg[ar_index] : 3'd0;
    // The bank is address bits 10:8 with bits 13:11 of the row folded in
    wire [ROW_W-1:0] ar_row = ({1'b0, ar_index} < NM_END) ? m_row_reg[ar_index] : {ROW_W{1'b0}};

    assign ar_addr = {
        (({1'b0, ar_index} < NM_END) ? m_tag_reg[ar_index] : {TAG_W{1'b0}}),
        ar_row,
        BANK_ID ^ ar_row[2:0],
        ar_first,
        5'd0
    };
    assign ar_len = ar_last - ar_first;
    assign ar_mshr = ar_index;

    // ------------------------------------------------------------------------
    // Data RAM: fill writes go first, then one port read
    // ------------------------------------------------------------------------
    wire fill_half = fill_sector[2];
    wire [WAY_W-1:0] beat_way1 = ({1'b0, fill_write_mshr} < NM_END) ?
        m_way1_reg[fill_write_mshr] : {WAY_W{1'b0}};
    wire [WAY_W-1:0] beat_way0 = ({1'b0, fill_write_mshr} < NM_END) ?
        m_way0_reg[fill_write_mshr] : {WAY_W{1'b0}};
    wire [SECS-1:0] fill_sec_mask = ({1'b0, fill_write_mshr} < NM_END) ?
        m_wmask_reg[fill_write_mshr] : {SECS{1'b0}};
    wire [1:0] fill_half_has = ({1'b0, fill_write_mshr} < NM_END) ?
        m_has_reg[fill_write_mshr] : 2'b00;
    wire [WAY_W-1:0] fill_way = fill_half ? beat_way1 : beat_way0;
    wire fill_write = fill_valid && !fill_err && fill_sec_mask[fill_sector] &&
        fill_half_has[fill_half];

    // Port reads, after the fill writes
    wire rd_first = prio_port;
    wire rd_take_first = !fill_write && rd_pair[rd_first];
    wire rd_take_second = !fill_write && !rd_pair[rd_first] && rd_pair[!rd_first];
    wire rd_port = (NP > 1) && (rd_take_first ? rd_first : !rd_first);
    wire rd_issue = rd_take_first || rd_take_second;

    assign rd_grant[0] = rd_issue && (rd_port == 1'b0);

    generate
        if (NP > 1) begin : g_rd_grant1
            assign rd_grant[1] = rd_issue && (rd_port == 1'b1);
        end
    endgenerate

    // The RAM command is registered, so the 32 macros of the array see flops
    // only. A granted read therefore returns its sector two cycles later.
    reg                  cmd_en_reg;
    reg                  cmd_we_reg;
    reg  [          9:0] cmd_addr_reg;
    reg  [`LV_MEM_DW-1:0] cmd_wdata_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            cmd_en_reg <= 1'b0;
            cmd_we_reg <= 1'b0;
        end else begin
            cmd_en_reg <= fill_write || rd_issue;
            cmd_we_reg <= fill_write;
        end
        if (fill_write) begin
            cmd_addr_reg <= {
                (({1'b0, fill_write_mshr} < NM_END) ? m_row_reg[fill_write_mshr] : {ROW_W{1'b0}}),
                fill_half,
                fill_way,
                fill_sector[1:0]
            };
            cmd_wdata_reg <= fill_data;
        end else if (rd_issue) begin
            cmd_addr_reg <= rd_addr[rd_port*10+:10];
        end
    end

    lv_ram_sp #(
        .WIDTH(`LV_MEM_DW),
        .DEPTH(ROWS * 2 * WAYS * 4)
    ) u_data (
        .clk  (clk),
        .en   (cmd_en_reg),
        .we   (cmd_we_reg),
        .addr (cmd_addr_reg),
        .wdata(cmd_wdata_reg),
        .rdata(rd_data)
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            rd_done <= {NP{1'b0}};
        end else begin
            rd_done <= rd_grant;
        end
    end

    // The order FIFO holds every miss entry, so it always has room
    wire unused_bank = &{1'b0, ar_count, ar_room};

endmodule
