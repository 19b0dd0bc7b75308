// ============================================================================
// lv_mvd_col.v : co-located motion prefetch for direct prediction
// ============================================================================
`include "lv_defs.vh"

// Reads the motion records of the co-located picture in MB address order,
// from the first MB of a B slice to the end of the picture, a record of four
// beats per read, as far ahead as its buffer allows. A read of MB row y on a
// fenced entry waits while the fence is active for partner progress above
// 4y+3. Every MB of a B slice takes its record and drops the ones before it.
module lv_mvd_col #(
    parameter DEPTH = 64
) (
    input wire clk,
    input wire rst_n,

    // Picture geometry, taken at the picture start
    input wire                 pic_start,
    input wire [`LV_MBX_W-1:0] pic_width_mbs,
    input wire [`LV_MBY_W-1:0] pic_height_mbs,

    // Reference table and fence
    input wire [`LV_MAX_DPB*`LV_ADDR_W-1:0] ref_base,
    input wire [           `LV_MAX_DPB-1:0] ref_present,
    input wire [           `LV_MAX_DPB-1:0] ref_fenced,
    input wire                              fence_active,
    input wire [            `LV_TROW_W-1:0] partner_progress,
    input wire                              abort_request,

    // Slices and MBs of the MV unit
    input wire                    slice_start,
    input wire                    b_slice,
    input wire [   `LV_DPB_W-1:0] entry,
    input wire                    mb_start,
    input wire [`LV_MBADDR_W-1:0] start_addr,
    input wire [   `LV_MBX_W-1:0] start_x,
    input wire [   `LV_MBY_W-1:0] start_y,
    input wire [`LV_MBADDR_W-1:0] mb_addr,

    // Co-located record of the current MB, quadrant q in bits 168q+167:168q
    output reg  [4*168-1:0] quads,
    output wire             ready,
    output reg              none,

    // Read port
    output wire                     m_col_arvalid,
    input  wire                     m_col_arready,
    output wire [   `LV_ADDR_W-1:0] m_col_araddr,
    output wire [`LV_MEM_LEN_W-1:0] m_col_arlen,
    output wire [`LV_MEM_LID_W-1:0] m_col_arid,
    input  wire                     m_col_rvalid,
    output wire                     m_col_rready,
    input  wire                     m_col_rlast,
    input  wire [   `LV_MEM_DW-1:0] m_col_rdata,
    input  wire [   `LV_RESP_W-1:0] m_col_rresp,
    input  wire [`LV_MEM_LID_W-1:0] m_col_rid,

    output wire axi_idle,
    output reg  axi_error,
    output wire stall_fence
);
    localparam CNT_W = $clog2(DEPTH) + 1;
    localparam ENTRY_W = `LV_MBADDR_W + 2 + 168;
    // Reads in flight: one record of four beats each
    localparam READS = DEPTH / 4;
    localparam READ_W = $clog2(READS);
    localparam [CNT_W-1:0] ONE = 1;
    localparam [CNT_W-1:0] ZERO = 0;
    localparam [CNT_W-1:0] FOUR = 4;

    // Restart on an entry from an MB address, and record beats in MB
    // address order
    wire                    restart;
    wire [   `LV_DPB_W-1:0] restart_entry = entry;
    wire [`LV_MBADDR_W-1:0] restart_addr = start_addr;
    wire [   `LV_MBX_W-1:0] restart_x = start_x;
    wire [   `LV_MBY_W-1:0] restart_y = start_y;
    wire                    m_valid;
    wire                    m_ready;
    wire [`LV_MBADDR_W-1:0] m_addr;
    wire [             1:0] m_beat;
    wire [           167:0] m_data;

    // ------------------------------------------------------------------------
    // Layout of the co-located buffer
    // ------------------------------------------------------------------------
    wire                   layout_valid;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [           31:0] motion_offset;
    wire [           15:0] unused_tile_pitch;
    wire [           11:0] unused_header_pitch;
    wire [           31:0] unused_offsets      [0:5];
    /* verilator lint_on UNUSEDSIGNAL */

    // The layout starts from the registered geometry a cycle after the
    // picture start. Its valid output from the last picture is still high in
    // that cycle, which no read can use, as the base has to settle first.
    reg [`LV_MBX_W-1:0] width_reg;
    reg [`LV_MBY_W-1:0] height_reg;
    reg                 layout_start_reg;

    always @(posedge clk) begin
        if (pic_start) begin
            width_reg  <= pic_width_mbs;
            height_reg <= pic_height_mbs;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            layout_start_reg <= 1'b0;
        end else begin
            layout_start_reg <= pic_start;
        end
    end

    lv_buf_layout u_layout (
        .clk                 (clk),
        .rst_n               (rst_n),
        .in_valid            (layout_start_reg),
        .width_mbs           (width_reg),
        .height_mbs          (height_reg),
        .out_valid           (layout_valid),
        .tile_pitch          (unused_tile_pitch),
        .header_pitch        (unused_header_pitch),
        .raw_chroma_offset   (unused_offsets[0]),
        .comp_luma_offset    (unused_offsets[1]),
        .comp_chroma_offset  (unused_offsets[2]),
        .header_luma_offset  (unused_offsets[3]),
        .header_chroma_offset(unused_offsets[4]),
        .motion_offset       (motion_offset),
        .total_bytes         (unused_offsets[5])
    );

    // ------------------------------------------------------------------------
    // Issue
    // ------------------------------------------------------------------------
    reg                     active_reg;
    reg  [   `LV_DPB_W-1:0] entry_reg;
    reg  [`LV_MBADDR_W-1:0] addr_reg;
    reg  [   `LV_MBX_W-1:0] x_reg;
    reg  [   `LV_MBY_W-1:0] y_reg;
    reg  [       CNT_W-1:0] pending_reg;  // beats asked for and not yet stored
    reg  [       CNT_W-1:0] drop_reg;  // beats of reads before a restart
    reg  [  `LV_ADDR_W-1:0] araddr_reg;
    reg                     arvalid_reg;
    wire [       CNT_W-1:0] stored;
    wire                    store_ready;

    wire [           12:0] fence_need = {2'b00, y_reg, 2'b11};
    wire fence_hold = fence_active && ref_fenced[entry_reg]
        && !({2'b00, partner_progress} > fence_need);
    // Beats still to be dropped count too, so the address queue of the reads
    // in flight never overflows.
    wire room = ({2'b00, stored} + {2'b00, pending_reg} + {2'b00, drop_reg} + 4) <= DEPTH;
    // The record base of the entry is formed over two cycles after a restart
    // or a new layout, and reads wait for it. Reference bases and the motion
    // offset are page aligned, so only their page numbers are added.
    localparam PAGE_W = `LV_ADDR_W - 12;
    reg  [    PAGE_W-1:0] entry_page_reg;
    reg  [    PAGE_W-1:0] motion_page_reg;
    reg  [           1:0] base_age_reg;
    wire                  base_ready = (base_age_reg == 2'd2);

    wire issue = active_reg && !arvalid_reg && layout_valid && base_ready && room && !fence_hold
        && !abort_request && !restart;
    wire ar_go = m_col_arvalid && m_col_arready;
    wire [`LV_MBADDR_W-1:0] last_addr = pic_width_mbs_total(width_reg, height_reg);

    function [`LV_MBADDR_W-1:0] pic_width_mbs_total;
        input [`LV_MBX_W-1:0] width;
        input [`LV_MBY_W-1:0] height;
        begin
            pic_width_mbs_total = width * height - 1'b1;
        end
    endfunction

    always @(posedge clk) begin
        entry_page_reg  <= ref_base[`LV_ADDR_W*entry_reg+12+:PAGE_W];
        motion_page_reg <= entry_page_reg + {{(PAGE_W - 20) {1'b0}}, motion_offset[31:12]};
    end

    always @(posedge clk) begin
        if (!rst_n || restart || pic_start || !layout_valid) begin
            base_age_reg <= 2'd0;
        end else if (!base_ready) begin
            base_age_reg <= base_age_reg + 1'b1;
        end
    end

    wire [`LV_ADDR_W-1:0] record_addr = {
        motion_page_reg + {{(PAGE_W - `LV_MBADDR_W + 5) {1'b0}}, addr_reg[`LV_MBADDR_W-1:5]},
        addr_reg[4:0],
        7'd0
    };

    wire r_go = m_col_rvalid && m_col_rready;
    wire r_drop_now = (drop_reg != {CNT_W{1'b0}});
    wire r_store = r_go && !r_drop_now;

    // A read counts as pending from its issue, so a restart drops the beats
    // of every read already issued, accepted or not.
    always @(posedge clk) begin
        if (!rst_n) begin
            active_reg  <= 1'b0;
            arvalid_reg <= 1'b0;
            pending_reg <= {CNT_W{1'b0}};
            drop_reg    <= {CNT_W{1'b0}};
            axi_error   <= 1'b0;
        end else begin
            if (ar_go) begin
                arvalid_reg <= 1'b0;
            end
            if (restart) begin
                active_reg  <= 1'b1;
                entry_reg   <= restart_entry;
                addr_reg    <= restart_addr;
                x_reg       <= restart_x;
                y_reg       <= restart_y;
                drop_reg    <= drop_reg + pending_reg - (r_go ? ONE : ZERO);
                pending_reg <= {CNT_W{1'b0}};
            end else begin
                pending_reg <= pending_reg + (issue ? FOUR : ZERO) - (r_store ? ONE : ZERO);
                drop_reg    <= drop_reg - ((r_go && r_drop_now) ? ONE : ZERO);
                if (pic_start) begin
                    active_reg <= 1'b0;
                end else if (issue) begin
                    arvalid_reg <= 1'b1;
                    araddr_reg  <= record_addr;
                    addr_reg    <= addr_reg + 1'b1;
                    if (addr_reg == last_addr) begin
                        active_reg <= 1'b0;
                    end
                    if (x_reg == width_reg - 1'b1) begin
                        x_reg <= {`LV_MBX_W{1'b0}};
                        y_reg <= y_reg + 1'b1;
                    end else begin
                        x_reg <= x_reg + 1'b1;
                    end
                end
            end
            if (pic_start) begin
                axi_error <= 1'b0;
            end else if (r_go && (m_col_rresp != 2'b00)) begin
                axi_error <= 1'b1;
            end
        end
    end

    // The address of each stored beat follows the issue order.
    reg [`LV_MBADDR_W-1:0] ret_addr_reg;
    reg [             1:0] ret_beat_reg;
    reg [`LV_MBADDR_W-1:0] ar_addr_q     [0:READS-1];
    reg [      READ_W-1:0] ar_wr_reg;
    reg [      READ_W-1:0] ar_rd_reg;
    always @(posedge clk) begin
        if (!rst_n) begin
            ar_wr_reg    <= {READ_W{1'b0}};
            ar_rd_reg    <= {READ_W{1'b0}};
            ret_beat_reg <= 2'd0;
        end else begin
            if (issue) begin
                ar_addr_q[ar_wr_reg] <= addr_reg;
                ar_wr_reg            <= ar_wr_reg + 1'b1;
            end
            if (r_go) begin
                ret_beat_reg <= ret_beat_reg + 1'b1;
                if (ret_beat_reg == 2'd3) begin
                    ar_rd_reg <= ar_rd_reg + 1'b1;
                end
            end
        end
    end
    always @(*) begin
        ret_addr_reg = ar_addr_q[ar_rd_reg];
    end

    assign m_col_arvalid = arvalid_reg;
    assign m_col_araddr  = araddr_reg;
    assign m_col_arlen   = 3'd3;
    assign m_col_arid    = {`LV_MEM_LID_W{1'b0}};
    assign m_col_rready  = r_drop_now || store_ready;

    // ------------------------------------------------------------------------
    // Beat store
    // ------------------------------------------------------------------------
    wire [ENTRY_W-1:0] store_out;
    wire               store_valid;
    wire               store_push = r_store && store_ready;
    wire               store_pop = store_valid && m_ready;
    reg  [  CNT_W-1:0] count_reg;
    assign stored = count_reg;

    lv_deep_fifo #(
        .WIDTH(ENTRY_W),
        .DEPTH(DEPTH)
    ) u_store (
        .clk    (clk),
        .rst_n  (rst_n && !restart && !pic_start),
        .s_valid(m_col_rvalid && !r_drop_now),
        .s_ready(store_ready),
        .s_data ({ret_addr_reg, ret_beat_reg, (m_col_rresp == 2'b00) ? m_col_rdata[167:0] : 168'd0}),
        .m_valid(store_valid),
        .m_ready(m_ready),
        .m_data (store_out)
    );

    always @(posedge clk) begin
        if (!rst_n || restart || pic_start) begin
            count_reg <= {CNT_W{1'b0}};
        end else begin
            count_reg <= count_reg + (store_push ? ONE : ZERO) - (store_pop ? ONE : ZERO);
        end
    end

    assign m_valid     = store_valid;
    assign m_addr      = store_out[ENTRY_W-1-:`LV_MBADDR_W];
    assign m_beat      = store_out[168+:2];
    assign m_data      = store_out[167:0];
    assign axi_idle    = !arvalid_reg && (pending_reg == {CNT_W{1'b0}})
        && (drop_reg == {CNT_W{1'b0}});
    assign stall_fence = active_reg && fence_hold;

    /* verilator lint_off UNUSEDSIGNAL */
    wire unused = m_col_rlast ^ (|m_col_rid) ^ (|m_col_rdata[`LV_MEM_DW-1:168]);
    /* verilator lint_on UNUSEDSIGNAL */

    // ------------------------------------------------------------------------
    // Records of the MV unit's MBs
    // ------------------------------------------------------------------------
    // A B slice (re)starts the prefetch at its first MB when its
    // RefPicList1[0] differs from the entry being read. An absent entry is
    // not read: its MBs count as intra and the picture reports
    // ERRF_COLOCATED. An entry with the error flag is read as written, and
    // the picture reports ERRF_REF_ERROR as for any reference.
    reg check_reg;
    reg started_reg;
    reg b_reg;
    reg [`LV_DPB_W-1:0] started_entry_reg;
    reg [3:0] got_reg;
    reg collect_reg;

    wire bad_entry = !ref_present[entry];
    assign restart = mb_start && check_reg && b_slice && !bad_entry
        && (!started_reg || (started_entry_reg != entry));

    always @(posedge clk) begin
        if (!rst_n || pic_start) begin
            check_reg   <= 1'b0;
            started_reg <= 1'b0;
            none    <= 1'b1;
            b_reg       <= 1'b0;
        end else begin
            if (slice_start) begin
                check_reg <= 1'b1;
            end else if (mb_start) begin
                check_reg <= 1'b0;
            end
            if (mb_start && check_reg) begin
                b_reg <= b_slice;
                if (b_slice) begin
                    none <= bad_entry;
                    if (restart) begin
                        started_reg <= 1'b1;
                        started_entry_reg   <= entry;
                    end
                end
            end
        end
    end

    wire collecting = collect_reg && (got_reg != 4'hF);
    assign m_ready = collecting && m_valid && ((m_addr < mb_addr)
        || ((m_addr == mb_addr) && !got_reg[m_beat]));
    // A record past the MB would mean a lost one; the MB then counts it as
    // intra rather than wait.
    wire skip = collecting && m_valid && (m_addr > mb_addr);

    always @(posedge clk) begin
        if (mb_start) begin
            collect_reg <= (check_reg ? (b_slice && !bad_entry) :
                (b_reg && !none));
            got_reg     <= 4'd0;
            quads   <= {4 * 168{1'b0}};
        end else begin
            if (m_ready && (m_addr == mb_addr)) begin
                got_reg[m_beat]               <= 1'b1;
                quads[168*m_beat+:168]    <= m_data;
            end
            if (skip) begin
                got_reg <= 4'hF;
            end
        end
    end
    assign ready = !collect_reg || (got_reg == 4'hF);

endmodule
