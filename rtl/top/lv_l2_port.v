// ============================================================================
// lv_l2_port.v : one engine's L2 port, ordered reads and data return
// ============================================================================
`include "lv_defs.vh"

module lv_l2_port #(
    parameter PORT     = 0,
    parameter OQ_DEPTH = `LV_L2_OQ_DEPTH,
    parameter SLOT_W   = 5
) (
    input wire clk,
    input wire rst_n,

    // Engine read port
    input  wire                     s_arvalid,
    output wire                     s_arready,
    input  wire [   `LV_ADDR_W-1:0] s_araddr,
    input  wire [`LV_MEM_LEN_W-1:0] s_arlen,
    input  wire [`LV_MEM_LID_W-1:0] s_arid,
    input  wire [`LV_L2_SECTORS-1:0] s_arfill,
    output wire                     s_rvalid,
    input  wire                     s_rready,
    output wire                     s_rlast,
    output wire [   `LV_MEM_DW-1:0] s_rdata,
    output wire [   `LV_RESP_W-1:0] s_rresp,
    output wire [`LV_MEM_LID_W-1:0] s_rid,

    // Mode and RWS
    input  wire mode_l2,
    input  wire block,
    output wire idle,

    // Lookup into the bank of the next unissued read
    output wire                      lk_valid,
    output wire [ `LV_L2_BANK_W-1:0] lk_bank,
    output wire [  `LV_L2_TAG_W-1:0] lk_tag,
    output wire [  `LV_L2_ROW_W-1:0] lk_row,
    output wire [`LV_L2_SECTORS-1:0] lk_mask,
    output wire [`LV_L2_SECTORS-1:0] lk_fill,
    output wire [        SLOT_W-1:0] lk_slot,
    input  wire                      lk_grant,

    // Lookup results and fill completions of every bank
    input wire [              `LV_L2_BANKS-1:0] res_valid,
    input wire [              `LV_L2_BANKS-1:0] res_port,
    input wire [       `LV_L2_BANKS*SLOT_W-1:0] res_slot,
    input wire [            `LV_L2_BANKS*2-1:0] res_kind,
    input wire [ `LV_L2_BANKS*`LV_L2_WAY_W-1:0] res_way0,
    input wire [ `LV_L2_BANKS*`LV_L2_WAY_W-1:0] res_way1,
    input wire [`LV_L2_BANKS*`LV_L2_MSHR_W-1:0] res_mshr,
    input wire [              `LV_L2_BANKS-1:0] done_valid,
    input wire [`LV_L2_BANKS*`LV_L2_MSHR_W-1:0] done_mshr,
    input wire [              `LV_L2_BANKS-1:0] done_err,

    // Data reads
    output wire                               rd_req,
    output wire [          `LV_L2_BANK_W-1:0] rd_bank,
    output wire [                        9:0] rd_addr,
    input  wire                               rd_grant,
    input  wire [`LV_L2_BANKS*`LV_MEM_DW-1:0] rd_data,

    // Pass-through reads to the fabric
    output wire                     pt_arvalid,
    input  wire                     pt_arready,
    output wire [   `LV_ADDR_W-1:0] pt_araddr,
    output wire [`LV_MEM_LEN_W-1:0] pt_arlen,
    input  wire                     pt_rvalid,
    output wire                     pt_rready,
    input  wire                     pt_rlast,
    input  wire [   `LV_MEM_DW-1:0] pt_rdata,
    input  wire [   `LV_RESP_W-1:0] pt_rresp,

    // Ways held by the queued reads
    output wire [                      OQ_DEPTH:0] pin_valid,
    output wire [(OQ_DEPTH + 1)*`LV_L2_BANK_W-1:0] pin_bank,
    output wire [ (OQ_DEPTH + 1)*`LV_L2_ROW_W-1:0] pin_row,
    output wire [            (OQ_DEPTH + 1)*2-1:0] pin_half,
    output wire [ (OQ_DEPTH + 1)*`LV_L2_WAY_W-1:0] pin_way0,
    output wire [ (OQ_DEPTH + 1)*`LV_L2_WAY_W-1:0] pin_way1
);

    // ------------------------------------------------------------------------
    // Widths and states
    // ------------------------------------------------------------------------
    localparam ADDR_W = `LV_ADDR_W;
    localparam LEN_W = `LV_MEM_LEN_W;
    localparam LID_W = `LV_MEM_LID_W;
    localparam DW = `LV_MEM_DW;
    localparam BANKS = `LV_L2_BANKS;
    localparam BANK_W = `LV_L2_BANK_W;
    localparam WAY_W = `LV_L2_WAY_W;
    localparam ROW_W = `LV_L2_ROW_W;
    localparam TAG_W = `LV_L2_TAG_W;
    localparam MW = `LV_L2_MSHR_W;
    localparam OUT_W = DW + `LV_RESP_W + 1 + LID_W;
    localparam OUT_DEPTH = 6;

    localparam [2:0] S_NEW = 3'd0;
    localparam [2:0] S_ISSUED = 3'd1;
    localparam [2:0] S_READY = 3'd2;
    localparam [2:0] S_WAIT = 3'd3;
    localparam [2:0] S_UNCACHED = 3'd4;
    localparam [2:0] S_ERROR = 3'd5;
    localparam [2:0] S_FREE = 3'd6;

    localparam [1:0] RES_READY = 2'd0;
    localparam [1:0] RES_WAIT = 2'd1;

    integer              i;
    integer              b;

    // ------------------------------------------------------------------------
    // Ordered queue
    // ------------------------------------------------------------------------
    reg     [       2:0] st_reg        [0:OQ_DEPTH-1];
    reg     [ADDR_W-1:0] addr_reg      [0:OQ_DEPTH-1];
    reg     [ LEN_W-1:0] len_reg       [0:OQ_DEPTH-1];
    reg     [ LID_W-1:0] id_reg        [0:OQ_DEPTH-1];
    reg     [       7:0] fill_reg      [0:OQ_DEPTH-1];
    reg     [ WAY_W-1:0] way0_reg      [0:OQ_DEPTH-1];
    reg     [ WAY_W-1:0] way1_reg      [0:OQ_DEPTH-1];
    reg     [    MW-1:0] mshr_reg      [0:OQ_DEPTH-1];

    reg     [SLOT_W-1:0] head_reg;
    reg     [SLOT_W-1:0] issue_reg;
    reg     [SLOT_W-1:0] tail_reg;
    reg     [  SLOT_W:0] count_reg;
    reg     [  SLOT_W:0] unissued_reg;
    reg     [ LEN_W-1:0] beat_reg;
    reg                  pt_issued_reg;

    function [SLOT_W-1:0] slot_inc;
        input [SLOT_W-1:0] slot;
        begin
            if (slot == OQ_DEPTH[SLOT_W-1:0] - 1'b1) begin
                slot_inc = {SLOT_W{1'b0}};
            end else begin
                slot_inc = slot + 1'b1;
            end
        end
    endfunction

    // verilator lint_off UNUSEDSIGNAL
    function [BANK_W-1:0] bank_of;
        input [ADDR_W-1:0] addr;
        begin
            bank_of = addr[`LV_L2_A_BANK] ^ addr[`LV_L2_A_BANK_XOR];
        end
    endfunction
    // verilator lint_on UNUSEDSIGNAL

    function [7:0] sector_mask;
        input [2:0] first;
        input [LEN_W-1:0] len;
        reg [7:0] ones;
        begin
            ones        = 8'hFF >> (3'd7 - len);
            sector_mask = ones << first;
        end
    endfunction

    // ------------------------------------------------------------------------
    // Accept
    // ------------------------------------------------------------------------
    wire oq_room = (count_reg != OQ_DEPTH[SLOT_W:0]);
    wire bypass_room;
    wire accept_l2 = rst_n && mode_l2 && !block && s_arvalid && oq_room;

    assign s_arready = rst_n && !block && (mode_l2 ? oq_room : (pt_arready && bypass_room));

    // ------------------------------------------------------------------------
    // Lookup issue, through a register in front of the banks
    // ------------------------------------------------------------------------
    wire [ADDR_W-1:0] issue_addr = addr_reg[issue_reg];
    wire              lk_load = (unissued_reg != {(SLOT_W + 1) {1'b0}}) && (!lk_valid || lk_grant);

    reg               lk_valid_reg;
    reg  [BANK_W-1:0] lk_bank_reg;
    reg  [ TAG_W-1:0] lk_tag_reg;
    reg  [ ROW_W-1:0] lk_row_reg;
    reg  [       7:0] lk_mask_reg;
    reg  [       7:0] lk_fill_reg;
    reg  [SLOT_W-1:0] lk_slot_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            lk_valid_reg <= 1'b0;
        end else begin
            if (lk_load) begin
                lk_valid_reg <= 1'b1;
            end else if (lk_grant) begin
                lk_valid_reg <= 1'b0;
            end
        end
        if (lk_load) begin
            lk_bank_reg <= bank_of(issue_addr);
            lk_tag_reg  <= issue_addr[`LV_L2_A_TAG];
            lk_row_reg  <= issue_addr[`LV_L2_A_ROW];
            lk_mask_reg <= sector_mask(issue_addr[`LV_L2_A_SEC], len_reg[issue_reg]);
            lk_fill_reg <= id_reg[issue_reg][`LV_L2_LID_WHOLE] ? 8'hFF : fill_reg[issue_reg];
            lk_slot_reg <= issue_reg;
        end
    end

    assign lk_valid = lk_valid_reg;
    assign lk_bank  = lk_bank_reg;
    assign lk_tag   = lk_tag_reg;
    assign lk_row   = lk_row_reg;
    assign lk_mask  = lk_mask_reg;
    assign lk_fill  = lk_fill_reg;
    assign lk_slot  = lk_slot_reg;

    // ------------------------------------------------------------------------
    // Head: data reads, error beats or a pass-through read
    // ------------------------------------------------------------------------
    wire [ADDR_W-1:0] head_addr = addr_reg[head_reg];
    wire [2:0] head_st = st_reg[head_reg];
    wire head_live = (count_reg != {(SLOT_W + 1) {1'b0}});
    wire [2:0] head_sector = head_addr[`LV_L2_A_SEC] + beat_reg;
    wire head_last = (beat_reg == len_reg[head_reg]);

    wire out_ready;
    wire [3:0] out_count;
    reg granted_reg;
    reg granted_last_reg;
    reg [LID_W-1:0] granted_id_reg;
    reg [BANK_W-1:0] granted_bank_reg;
    reg inflight_reg;
    reg inflight_last_reg;
    reg [LID_W-1:0] inflight_id_reg;
    reg [BANK_W-1:0] inflight_bank_reg;

    // The next sector read waits in a register in front of the banks. It
    // counts against the output FIFO and keeps its way pinned until granted.
    // A granted read spends one cycle in the bank's RAM command register and
    // one in the RAM before its data reaches the output FIFO.
    reg rq_valid_reg;
    reg [BANK_W-1:0] rq_bank_reg;
    reg [9:0] rq_addr_reg;
    reg rq_last_reg;
    reg [LID_W-1:0] rq_id_reg;

    wire [4:0] out_in_use = {1'b0, out_count} + {4'd0, inflight_reg} + {4'd0, granted_reg} +
        {4'd0, rq_valid_reg};
    wire credit = (out_in_use < OUT_DEPTH);
    wire rq_load = head_live && (head_st == S_READY) && credit && (!rq_valid_reg || rd_grant);

    always @(posedge clk) begin
        if (!rst_n) begin
            rq_valid_reg <= 1'b0;
        end else begin
            if (rq_load) begin
                rq_valid_reg <= 1'b1;
            end else if (rd_grant) begin
                rq_valid_reg <= 1'b0;
            end
        end
        if (rq_load) begin
            rq_bank_reg <= bank_of(head_addr);
            rq_addr_reg <= {
                head_addr[`LV_L2_A_ROW],
                head_sector[2],
                head_sector[2] ? way1_reg[head_reg] : way0_reg[head_reg],
                head_sector[1:0]
            };
            rq_last_reg <= head_last;
            rq_id_reg <= id_reg[head_reg];
        end
    end

    assign rd_req  = rq_valid_reg;
    assign rd_bank = rq_bank_reg;
    assign rd_addr = rq_addr_reg;

    wire read_pop = rq_load && head_last;
    wire error_beat = head_live && (head_st == S_ERROR) && !inflight_reg && !granted_reg &&
        !rq_valid_reg && out_ready;
    wire error_pop = error_beat && head_last;

    // Pass-through: the uncached head in L2 mode, every read in bypass mode
    wire head_uncached = mode_l2 && head_live && (head_st == S_UNCACHED) && !pt_issued_reg;

    assign pt_arvalid = mode_l2 ? head_uncached : (s_arvalid && !block && bypass_room);
    assign pt_araddr  = mode_l2 ? head_addr : s_araddr;
    assign pt_arlen   = mode_l2 ? len_reg[head_reg] : s_arlen;
    assign pt_rready  = out_ready && !inflight_reg && !granted_reg && !rq_valid_reg;

    wire             pt_beat = pt_rvalid && pt_rready;
    wire             pt_pop = mode_l2 && pt_beat && pt_rlast;

    // Local IDs of bypass reads, in issue order
    wire             bypass_id_valid;
    wire [LID_W-1:0] bypass_id;
    wire [      6:0] bypass_count;

    lv_fifo #(
        .WIDTH(LID_W),
        .DEPTH(64)
    ) u_bypass_ids (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(!mode_l2 && s_arvalid && s_arready),
        .s_ready(bypass_room),
        .s_data (s_arid),
        .m_valid(bypass_id_valid),
        .m_ready(!mode_l2 && pt_beat && pt_rlast),
        .m_data (bypass_id),
        .count  (bypass_count)
    );

    wire                pop = read_pop || error_pop || pt_pop;

    // ------------------------------------------------------------------------
    // Output FIFO
    // ------------------------------------------------------------------------
    reg  [   OUT_W-1:0] out_data;
    reg                 out_valid;
    wire [BANKS*DW-1:0] bank_data = rd_data;
    wire [      DW-1:0] read_data = bank_data[inflight_bank_reg*DW+:DW];

    always @(*) begin
        out_valid = 1'b0;
        out_data  = {OUT_W{1'b0}};
        if (inflight_reg) begin
            out_valid = 1'b1;
            out_data  = {read_data, `LV_RESP_OKAY, inflight_last_reg, inflight_id_reg};
        end else if (error_beat) begin
            out_valid = 1'b1;
            out_data  = {{DW{1'b0}}, `LV_RESP_SLVERR, head_last, id_reg[head_reg]};
        end else if (pt_beat) begin
            out_valid = 1'b1;
            out_data  = {pt_rdata, pt_rresp, pt_rlast, mode_l2 ? id_reg[head_reg] : bypass_id};
        end
    end

    wire [OUT_W-1:0] out_head;
    wire             out_valid_head;

    lv_fifo #(
        .WIDTH(OUT_W),
        .DEPTH(OUT_DEPTH)
    ) u_out (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(out_valid),
        .s_ready(out_ready),
        .s_data (out_data),
        .m_valid(out_valid_head),
        .m_ready(s_rvalid && s_rready),
        .m_data (out_head),
        .count  (out_count)
    );

    assign s_rvalid = rst_n && out_valid_head;
    assign s_rdata = out_head[OUT_W-1-:DW];
    assign s_rresp = out_head[LID_W+1+:`LV_RESP_W];
    assign s_rlast = out_head[LID_W];
    assign s_rid = out_head[LID_W-1:0];

    // ------------------------------------------------------------------------
    // Queue state
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n) begin
            head_reg      <= {SLOT_W{1'b0}};
            issue_reg     <= {SLOT_W{1'b0}};
            tail_reg      <= {SLOT_W{1'b0}};
            count_reg     <= {(SLOT_W + 1) {1'b0}};
            unissued_reg  <= {(SLOT_W + 1) {1'b0}};
            beat_reg      <= {LEN_W{1'b0}};
            pt_issued_reg <= 1'b0;
            granted_reg   <= 1'b0;
            inflight_reg  <= 1'b0;
            for (i = 0; i < OQ_DEPTH; i = i + 1) begin
                st_reg[i] <= S_FREE;
            end
        end else begin
            // Accept
            if (accept_l2) begin
                st_reg[tail_reg]   <= S_NEW;
                addr_reg[tail_reg] <= s_araddr;
                len_reg[tail_reg]  <= s_arlen;
                id_reg[tail_reg]   <= s_arid;
                fill_reg[tail_reg] <= s_arfill;
                tail_reg           <= slot_inc(tail_reg);
            end
            count_reg <= count_reg + {{SLOT_W{1'b0}}, accept_l2} - {{SLOT_W{1'b0}}, pop};
            unissued_reg <= unissued_reg + {{SLOT_W{1'b0}}, accept_l2} - {{SLOT_W{1'b0}}, lk_load};

            // Lookup issued
            if (lk_load) begin
                st_reg[issue_reg] <= S_ISSUED;
                issue_reg         <= slot_inc(issue_reg);
            end

            // Lookup results
            for (b = 0; b < BANKS; b = b + 1) begin
                if (res_valid[b] && (res_port[b] == PORT[0])) begin
                    if (res_kind[b*2+:2] == RES_READY) begin
                        st_reg[res_slot[b*SLOT_W+:SLOT_W]] <= S_READY;
                    end else if (res_kind[b*2+:2] == RES_WAIT) begin
                        st_reg[res_slot[b*SLOT_W+:SLOT_W]] <= S_WAIT;
                    end else begin
                        st_reg[res_slot[b*SLOT_W+:SLOT_W]] <= S_UNCACHED;
                    end
                    way0_reg[res_slot[b*SLOT_W+:SLOT_W]] <= res_way0[b*WAY_W+:WAY_W];
                    way1_reg[res_slot[b*SLOT_W+:SLOT_W]] <= res_way1[b*WAY_W+:WAY_W];
                    mshr_reg[res_slot[b*SLOT_W+:SLOT_W]] <= res_mshr[b*MW+:MW];
                end
            end

            // Fill completions
            for (i = 0; i < OQ_DEPTH; i = i + 1) begin
                if ((st_reg[i] == S_WAIT) && done_valid[bank_of(addr_reg[i])] &&
                    (done_mshr[bank_of(addr_reg[i])*MW+:MW] == mshr_reg[i])) begin
                    st_reg[i] <= done_err[bank_of(addr_reg[i])] ? S_ERROR : S_READY;
                end
            end

            // Head
            if (rq_load || error_beat) begin
                beat_reg <= head_last ? {LEN_W{1'b0}} : beat_reg + 1'b1;
            end
            granted_reg  <= rd_req && rd_grant;
            inflight_reg <= granted_reg;
            if (rd_req && rd_grant) begin
                granted_last_reg <= rq_last_reg;
                granted_id_reg   <= rq_id_reg;
                granted_bank_reg <= rq_bank_reg;
            end
            if (granted_reg) begin
                inflight_last_reg <= granted_last_reg;
                inflight_id_reg   <= granted_id_reg;
                inflight_bank_reg <= granted_bank_reg;
            end
            if (head_uncached && pt_arready) begin
                pt_issued_reg <= 1'b1;
            end
            if (pt_pop) begin
                pt_issued_reg <= 1'b0;
            end
            if (pop) begin
                st_reg[head_reg] <= S_FREE;
                head_reg         <= slot_inc(head_reg);
            end
        end
    end

    assign idle = (count_reg == {(SLOT_W + 1) {1'b0}}) && !bypass_id_valid && !s_rvalid;

    // ------------------------------------------------------------------------
    // Pins
    // ------------------------------------------------------------------------
    genvar g;
    generate
        for (g = 0; g < OQ_DEPTH; g = g + 1) begin : g_pin
            wire [7:0] mask = sector_mask(addr_reg[g][`LV_L2_A_SEC], len_reg[g]);

            assign pin_valid[g] = ((st_reg[g] == S_READY) || (st_reg[g] == S_WAIT));
            assign pin_bank[g*BANK_W+:BANK_W] = bank_of(addr_reg[g]);
            assign pin_row[g*ROW_W+:ROW_W] = addr_reg[g][`LV_L2_A_ROW];
            assign pin_half[g*2+:2] = {|mask[7:4], |mask[3:0]};
            assign pin_way0[g*WAY_W+:WAY_W] = way0_reg[g];
            assign pin_way1[g*WAY_W+:WAY_W] = way1_reg[g];
        end
    endgenerate

    assign pin_valid[OQ_DEPTH] = rq_valid_reg;
    assign pin_bank[OQ_DEPTH*BANK_W+:BANK_W] = rq_bank_reg;
    assign pin_row[OQ_DEPTH*ROW_W+:ROW_W] = rq_addr_reg[9-:ROW_W];
    assign pin_half[OQ_DEPTH*2+:2] = {rq_addr_reg[4], !rq_addr_reg[4]};
    assign pin_way0[OQ_DEPTH*WAY_W+:WAY_W] = rq_addr_reg[3:2];
    assign pin_way1[OQ_DEPTH*WAY_W+:WAY_W] = rq_addr_reg[3:2];

    wire unused_port = &{1'b0, bypass_count, issue_addr[4:0]};

endmodule
