// ============================================================================
// lv_regs.v : register map, AXI4-Lite slave and interrupt
// ============================================================================
`include "lv_defs.vh"

module lv_regs #(
    parameter NUM_ED         = 4,
    parameter NUM_RE         = 2,
    parameter NUM_CTX        = 32,
    parameter HAS_L2         = 1,
    parameter AXI_DW         = 256,
    parameter MAX_WIDTH_MBS  = 480,
    parameter MAX_HEIGHT_MBS = 270
) (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite slave
    input  wire                     s_axil_awvalid,
    output wire                     s_axil_awready,
    input  wire [  `LV_AXIL_AW-1:0] s_axil_awaddr,
    input  wire [              2:0] s_axil_awprot,
    input  wire                     s_axil_wvalid,
    output wire                     s_axil_wready,
    input  wire [  `LV_AXIL_DW-1:0] s_axil_wdata,
    input  wire [`LV_AXIL_DW/8-1:0] s_axil_wstrb,
    output wire                     s_axil_bvalid,
    input  wire                     s_axil_bready,
    output wire [   `LV_RESP_W-1:0] s_axil_bresp,
    input  wire                     s_axil_arvalid,
    output wire                     s_axil_arready,
    input  wire [  `LV_AXIL_AW-1:0] s_axil_araddr,
    input  wire [              2:0] s_axil_arprot,
    output wire                     s_axil_rvalid,
    input  wire                     s_axil_rready,
    output wire [  `LV_AXIL_DW-1:0] s_axil_rdata,
    output wire [   `LV_RESP_W-1:0] s_axil_rresp,
    output wire                     irq,

    // Global settings
    output wire                         ctrl_enable,
    output wire                         ctrl_l2_en,
    output wire                         ctrl_rc_en,
    output wire                         ctrl_rws_en,
    output wire [                 31:0] rws_thresh,
    output wire [                 31:0] wd_limit,
    output wire [NUM_ED*`LV_ADDR_W-1:0] ring_base,
    output wire [         NUM_ED*5-1:0] ring_size_log2,

    // Context settings
    output wire [                 NUM_CTX-1:0] ctx_enable,
    output wire [                 NUM_CTX-1:0] ctx_flush,
    output wire [                 NUM_CTX-1:0] ctx_sync,
    output wire [                 NUM_CTX-1:0] ctx_rws_en,
    output wire [      NUM_CTX*`LV_ADDR_W-1:0] ctx_desc_base,
    output wire [NUM_CTX*`LV_RING_INDEX_W-1:0] ctx_desc_size,
    output wire [NUM_CTX*`LV_RING_INDEX_W-1:0] ctx_desc_prod,
    output wire [NUM_CTX*`LV_RING_INDEX_W-1:0] ctx_desc_cons,
    output wire [      NUM_CTX*`LV_ADDR_W-1:0] ctx_stat_base,
    output wire [NUM_CTX*`LV_RING_INDEX_W-1:0] ctx_stat_size,
    output wire [NUM_CTX*`LV_RING_INDEX_W-1:0] ctx_stat_wr,
    output wire [NUM_CTX*`LV_RING_INDEX_W-1:0] ctx_stat_rd,

    // Scheduler events
    input wire                 cons_adv_valid,
    input wire [`LV_CTX_W-1:0] cons_adv_ctx,
    input wire                 stat_adv_valid,
    input wire [`LV_CTX_W-1:0] stat_adv_ctx,
    input wire [  NUM_CTX-1:0] flush_done,
    input wire [  NUM_CTX-1:0] ctx_active,
    input wire                 err_desc_axi,
    input wire                 err_status_axi,
    input wire                 sched_idle,

    // Performance events of this cycle
    input wire [2:0] perf_mbs,
    input wire       perf_pic,
    input wire [3:0] perf_bins,
    input wire [2:0] perf_ref_beats,
    input wire [1:0] perf_stall_rec,
    input wire [1:0] perf_stall_fence,
    input wire [1:0] perf_stall_rws,
    input wire [1:0] perf_stall_write,
    input wire [1:0] perf_stall_read,
    input wire [1:0] perf_re_busy,
    input wire [3:0] perf_l2_hits,
    input wire [3:0] perf_l2_misses,
    input wire       perf_l2_fills
);

    // ------------------------------------------------------------------------
    // Widths and constants
    // ------------------------------------------------------------------------
    localparam AW = `LV_AXIL_AW;
    localparam DW = `LV_AXIL_DW;
    localparam ADDR_W = `LV_ADDR_W;
    localparam HI_W = ADDR_W - DW;
    localparam CTX_W = `LV_CTX_W;
    localparam CI_W = (NUM_CTX <= 2) ? 1 : $clog2(NUM_CTX);
    localparam [3:0] CTRL_MASK = (HAS_L2 != 0) ? 4'hF : 4'h1;
    localparam CC_MASK_RWS = (HAS_L2 != 0);
    localparam [15:0] RING_BASE_LO = `LV_R_RING0_BASE_LO;
    localparam [15:0] RING_BASE_HI = `LV_R_RING0_BASE_HI;
    localparam [15:0] RING_SIZE = `LV_R_RING0_SIZE;

    localparam [DW-1:0] BUILD_VALUE = {
        3'd0, HAS_L2[0], AXI_DW[11:0], NUM_CTX[7:0], NUM_RE[3:0], NUM_ED[3:0]
    };
    localparam [DW-1:0] MAX_SIZE_VALUE = {MAX_HEIGHT_MBS[15:0], MAX_WIDTH_MBS[15:0]};

    integer          ce1;
    integer          ce2;
    integer          ce3;
    integer          c;
    integer          e;

    // ------------------------------------------------------------------------
    // Write channel holding registers
    // ------------------------------------------------------------------------
    // Every handshake output is gated by rst_n, so no transfer completes in
    // the first cycle of a reset while the registers still hold old values.
    reg              live_reg;
    reg              aw_held_reg;
    reg     [AW-1:0] aw_addr_reg;
    reg              w_held_reg;
    reg     [DW-1:0] w_data_reg;
    reg     [   3:0] w_strb_reg;
    reg              b_valid_reg;
    reg              b_error_reg;

    wire             aw_take = s_axil_awvalid && s_axil_awready;
    wire             w_take = s_axil_wvalid && s_axil_wready;
    wire             wr_exec = aw_held_reg && w_held_reg && !b_valid_reg;

    assign s_axil_awready = rst_n && live_reg && !aw_held_reg;
    assign s_axil_wready  = rst_n && live_reg && !w_held_reg;
    assign s_axil_bvalid  = rst_n && b_valid_reg;
    assign s_axil_bresp   = b_error_reg ? `LV_RESP_SLVERR : `LV_RESP_OKAY;

    always @(posedge clk) begin
        if (aw_take) begin
            aw_addr_reg <= s_axil_awaddr;
        end
        if (w_take) begin
            w_data_reg <= s_axil_wdata;
            w_strb_reg <= s_axil_wstrb;
        end
    end

    // Strobed write data
    wire [DW-1:0] strb_mask = {
        {8{w_strb_reg[3]}}, {8{w_strb_reg[2]}}, {8{w_strb_reg[1]}}, {8{w_strb_reg[0]}}
    };

    `include "lv_strobe.vh"

    function [15:0] ring_off;
        input [3:0] idx;
        input [15:0] first;
        begin
            ring_off = first + {12'd0, idx} * `LV_R_RING_STRIDE;
        end
    endfunction

    function is_pow2;
        input [DW-1:0] value;
        begin
            is_pow2 = (value != {DW{1'b0}}) && ((value & (value - 1'b1)) == {DW{1'b0}});
        end
    endfunction

    function [4:0] log2_of;
        input [DW-1:0] value;
        integer b;
        begin
            log2_of = 5'd0;
            for (b = 0; b < DW; b = b + 1) begin
                if (value[b]) begin
                    log2_of = b[4:0];
                end
            end
        end
    endfunction

    // ------------------------------------------------------------------------
    // Write decode
    // ------------------------------------------------------------------------
    wire wr_global = (aw_addr_reg[AW-1:8] == 8'd0);
    wire wr_ctx_area = (aw_addr_reg[AW-1:12] == 4'd1) && ({1'b0, aw_addr_reg[11:6]} < NUM_CTX[6:0]);
    wire [CTX_W-1:0] wr_ctx = aw_addr_reg[6+:CTX_W];
    wire [CI_W-1:0] wr_ci = aw_addr_reg[6+:CI_W];
    wire [15:0] wr_goff = {8'd0, aw_addr_reg[7:2], 2'b00};
    wire [5:0] wr_coff = {aw_addr_reg[5:2], 2'b00};

    wire wr_gexec = wr_exec && wr_global;

    // ------------------------------------------------------------------------
    // Global registers
    // ------------------------------------------------------------------------
    reg [3:0] ctrl_reg;
    reg [DW-1:0] rws_thresh_reg;
    reg [DW-1:0] wd_limit_reg;
    reg [1:0] irq_enable_reg;
    reg [NUM_CTX-1:0] pending_reg;
    reg [NUM_CTX-1:0] pending_en_reg;
    reg [2:0] gerr_reg;
    reg perf_run_reg;
    reg [NUM_ED*ADDR_W-1:0] ring_base_reg;
    reg [NUM_ED*DW-1:0] ring_size_reg;
    reg [NUM_ED*5-1:0] ring_log2_reg;

    wire [DW-1:0] rws_thresh_merged = merge(rws_thresh_reg, w_data_reg, strb_mask);
    wire [DW-1:0] pending_en_merged = merge(
        {{(DW - NUM_CTX) {1'b0}}, pending_en_reg}, w_data_reg, strb_mask
    );

    // Ring check at the enable edge
    reg rings_ok;

    always @(*) begin
        rings_ok = 1'b1;
        for (ce1 = 0; ce1 < NUM_ED; ce1 = ce1 + 1) begin
            if (!is_pow2(
                    ring_size_reg[ce1*DW+:DW]
                ) || (ring_size_reg[ce1*DW+:DW] < `LV_RING_MIN_BYTES) ||
                    (ring_size_reg[ce1*DW+:DW] > (32'd1 << `LV_RING_MAX_LOG2)) ||
                    ((ring_base_reg[ce1*ADDR_W+:DW] & (ring_size_reg[ce1*DW+:DW] - 1'b1)) !=
                     0)) begin
                rings_ok = 1'b0;
            end
        end
    end

    wire ctrl_write = (wr_gexec && (wr_goff == `LV_R_CTRL)) && w_strb_reg[0];
    wire enable_rise = ctrl_write && w_data_reg[`LV_CTRL_ENABLE] && !ctrl_reg[`LV_CTRL_ENABLE];
    wire enable_refused = enable_rise && !rings_ok;
    wire ring_open = !ctrl_reg[`LV_CTRL_ENABLE] && sched_idle;
    reg  ring_write;

    always @(*) begin
        ring_write = 1'b0;
        for (ce2 = 0; ce2 < NUM_ED; ce2 = ce2 + 1) begin
            if ((wr_gexec && (wr_goff == ring_off(
                    ce2[3:0], RING_BASE_LO
                ))) || (wr_gexec && (wr_goff == ring_off(
                    ce2[3:0], RING_BASE_HI
                ))) || (wr_gexec && (wr_goff == ring_off(
                    ce2[3:0], RING_SIZE
                )))) begin
                ring_write = 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            ctrl_reg       <= 4'd0;
            rws_thresh_reg <= `LV_RWS_THRESH_RESET;
            wd_limit_reg   <= `LV_WD_LIMIT_RESET;
            irq_enable_reg <= 2'd0;
            pending_reg    <= {NUM_CTX{1'b0}};
            pending_en_reg <= {NUM_CTX{1'b0}};
            gerr_reg       <= 3'd0;
            perf_run_reg   <= 1'b1;
            ring_base_reg  <= {(NUM_ED * ADDR_W) {1'b0}};
            ring_size_reg  <= {(NUM_ED * DW) {1'b0}};
            ring_log2_reg  <= {(NUM_ED * 5) {1'b0}};
        end else begin
            if (ctrl_write) begin
                ctrl_reg[3:1] <= w_data_reg[3:1] & CTRL_MASK[3:1];
                if (!enable_refused) begin
                    ctrl_reg[`LV_CTRL_ENABLE] <= w_data_reg[`LV_CTRL_ENABLE];
                end
            end
            if ((wr_gexec && (wr_goff == `LV_R_RWS_THRESH))) begin
                rws_thresh_reg[`LV_RWS_THRESH_MBS] <= rws_thresh_merged[`LV_RWS_THRESH_MBS];
            end
            if ((wr_gexec && (wr_goff == `LV_R_WD_LIMIT))) begin
                wd_limit_reg <= merge(wd_limit_reg, w_data_reg, strb_mask);
            end
            if ((wr_gexec && (wr_goff == `LV_R_IRQ_ENABLE)) && w_strb_reg[0]) begin
                irq_enable_reg <= w_data_reg[1:0];
            end
            if ((wr_gexec && (wr_goff == `LV_R_CTX_PENDING_EN))) begin
                pending_en_reg <= pending_en_merged[NUM_CTX-1:0];
            end
            if ((wr_gexec && (wr_goff == `LV_R_PERF_CTRL)) && w_strb_reg[0]) begin
                perf_run_reg <= w_data_reg[`LV_PC_ENABLE];
            end

            // Sticky bits, write one to clear, a set in the same cycle wins
            for (e = 0; e < 3; e = e + 1) begin
                if ((wr_gexec && (wr_goff == `LV_R_ERROR)) && w_strb_reg[0] && w_data_reg[e]) begin
                    gerr_reg[e] <= 1'b0;
                end
            end
            for (c = 0; c < NUM_CTX; c = c + 1) begin
                if ((wr_gexec && (wr_goff == `LV_R_CTX_PENDING)) && w_strb_reg[c/8] && w_data_reg[c]) begin
                    pending_reg[c] <= 1'b0;
                end
                if (stat_adv_valid && (stat_adv_ctx == c[CTX_W-1:0])) begin
                    pending_reg[c] <= 1'b1;
                end
            end
            if (err_status_axi) begin
                gerr_reg[`LV_GERR_STATUS_AXI] <= 1'b1;
            end
            if (err_desc_axi) begin
                gerr_reg[`LV_GERR_DESC_AXI] <= 1'b1;
            end
            if (enable_refused || (ring_write && !ring_open)) begin
                gerr_reg[`LV_GERR_RING_CFG] <= 1'b1;
            end

            // Record rings
            for (e = 0; e < NUM_ED; e = e + 1) begin
                if (ring_open) begin
                    if ((wr_gexec && (wr_goff == ring_off(e[3:0], RING_BASE_LO)))) begin
                        ring_base_reg[e*ADDR_W+:DW] <=
                            merge(ring_base_reg[e*ADDR_W+:DW], w_data_reg, strb_mask);
                    end
                    if ((wr_gexec && (wr_goff == ring_off(
                            e[3:0], RING_BASE_HI
                        ))) && w_strb_reg[0]) begin
                        ring_base_reg[e*ADDR_W+DW+:HI_W] <= w_data_reg[HI_W-1:0];
                    end
                    if ((wr_gexec && (wr_goff == ring_off(e[3:0], RING_SIZE)))) begin
                        ring_size_reg[e*DW+:DW] <=
                            merge(ring_size_reg[e*DW+:DW], w_data_reg, strb_mask);
                    end
                end
                ring_log2_reg[e*5+:5] <= log2_of(ring_size_reg[e*DW+:DW]);
            end
        end
    end

    assign ctrl_enable    = ctrl_reg[`LV_CTRL_ENABLE];
    assign ctrl_l2_en     = ctrl_reg[`LV_CTRL_L2_EN];
    assign ctrl_rc_en     = ctrl_reg[`LV_CTRL_RC_EN];
    assign ctrl_rws_en    = ctrl_reg[`LV_CTRL_RWS_EN];
    assign rws_thresh     = rws_thresh_reg;
    assign wd_limit       = wd_limit_reg;
    assign ring_base      = ring_base_reg;
    assign ring_size_log2 = ring_log2_reg;

    // ------------------------------------------------------------------------
    // Write response
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n) begin
            live_reg    <= 1'b0;
            aw_held_reg <= 1'b0;
            w_held_reg  <= 1'b0;
            b_valid_reg <= 1'b0;
            b_error_reg <= 1'b0;
        end else begin
            live_reg <= 1'b1;
            if (aw_take) begin
                aw_held_reg <= 1'b1;
            end else if (wr_exec) begin
                aw_held_reg <= 1'b0;
            end
            if (w_take) begin
                w_held_reg <= 1'b1;
            end else if (wr_exec) begin
                w_held_reg <= 1'b0;
            end
            if (wr_exec) begin
                b_valid_reg <= 1'b1;
                b_error_reg <= !wr_global && !wr_ctx_area;
            end else if (s_axil_bready) begin
                b_valid_reg <= 1'b0;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Interrupt
    // ------------------------------------------------------------------------
    wire [1:0] irq_status = {|gerr_reg, |(pending_reg & pending_en_reg)};
    reg        irq_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            irq_reg <= 1'b0;
        end else begin
            irq_reg <= |(irq_status & irq_enable_reg);
        end
    end

    assign irq = rst_n && irq_reg;

    // ------------------------------------------------------------------------
    // Performance counters
    // ------------------------------------------------------------------------
    wire          perf_clear = (wr_gexec && (wr_goff == `LV_R_PERF_CTRL)) && w_strb_reg[0] &&
        w_data_reg[`LV_PC_CLEAR];
    wire perf_hit;
    wire [DW-1:0] perf_word;

    // ------------------------------------------------------------------------
    // Read pipeline
    // ------------------------------------------------------------------------
    // Stage 1 latches the address, stage 2 selects the context and the global
    // word, stage 3 forms the response. One read is in flight at a time.
    reg rd_busy_reg;
    reg rd_s1_reg;
    reg rd_s2_reg;
    reg r_valid_reg;
    reg [AW-1:0] rd_addr_reg;
    reg [DW-1:0] r_data_reg;
    reg r_error_reg;

    wire ar_take = s_axil_arvalid && s_axil_arready;

    assign s_axil_arready = rst_n && live_reg && !rd_busy_reg;
    assign s_axil_rvalid  = rst_n && r_valid_reg;
    assign s_axil_rdata   = r_data_reg;
    assign s_axil_rresp   = r_error_reg ? `LV_RESP_SLVERR : `LV_RESP_OKAY;

    wire rd_global = (rd_addr_reg[AW-1:8] == 8'd0);
    wire rd_ctx_area = (rd_addr_reg[AW-1:12] == 4'd1) && ({1'b0, rd_addr_reg[11:6]} < NUM_CTX[6:0]);
    wire [CI_W-1:0] rd_ctx = rd_addr_reg[6+:CI_W];
    wire [15:0] rd_goff = {8'd0, rd_addr_reg[7:2], 2'b00};
    wire [5:0] rd_coff = {rd_addr_reg[5:2], 2'b00};

    lv_regs_perf u_perf (
        .clk             (clk),
        .rst_n           (rst_n),
        .run             (perf_run_reg),
        .clear           (perf_clear),
        .perf_mbs        (perf_mbs),
        .perf_pic        (perf_pic),
        .perf_bins       (perf_bins),
        .perf_ref_beats  (perf_ref_beats),
        .perf_stall_rec  (perf_stall_rec),
        .perf_stall_fence(perf_stall_fence),
        .perf_stall_rws  (perf_stall_rws),
        .perf_stall_write(perf_stall_write),
        .perf_stall_read (perf_stall_read),
        .perf_re_busy    (perf_re_busy),
        .perf_l2_hits    (perf_l2_hits),
        .perf_l2_misses  (perf_l2_misses),
        .perf_l2_fills   (perf_l2_fills),
        .rd_offset       (rd_goff),
        .rd_capture      (rd_s1_reg && rd_global),
        .rd_hit          (perf_hit),
        .rd_word         (perf_word)
    );

    reg [DW-1:0] global_word;

    always @(*) begin
        global_word = {DW{1'b0}};
        case (rd_goff)
            `LV_R_ID:             global_word = `LV_ID_VALUE;
            `LV_R_VERSION:        global_word = `LV_VERSION_VALUE;
            `LV_R_BUILD:          global_word = BUILD_VALUE;
            `LV_R_MAX_SIZE:       global_word = MAX_SIZE_VALUE;
            `LV_R_CTRL:           global_word = {28'd0, ctrl_reg};
            `LV_R_RWS_THRESH:     global_word = rws_thresh_reg;
            `LV_R_WD_LIMIT:       global_word = wd_limit_reg;
            `LV_R_IRQ_STATUS:     global_word = {30'd0, irq_status};
            `LV_R_IRQ_ENABLE:     global_word = {30'd0, irq_enable_reg};
            `LV_R_CTX_PENDING:    global_word = {{(DW - NUM_CTX) {1'b0}}, pending_reg};
            `LV_R_CTX_PENDING_EN: global_word = {{(DW - NUM_CTX) {1'b0}}, pending_en_reg};
            `LV_R_ERROR:          global_word = {29'd0, gerr_reg};
            `LV_R_STATUS:         global_word = {31'd0, sched_idle};
            `LV_R_PERF_CTRL:      global_word = {31'd0, perf_run_reg};
            default: begin
                if (perf_hit) begin
                    global_word = perf_word;
                end
                for (ce3 = 0; ce3 < NUM_ED; ce3 = ce3 + 1) begin
                    if (rd_goff == ring_off(ce3[3:0], RING_BASE_LO)) begin
                        global_word = ring_base_reg[ce3*ADDR_W+:DW];
                    end
                    if (rd_goff == ring_off(ce3[3:0], RING_BASE_HI)) begin
                        global_word = {
                            {(2 * DW - ADDR_W) {1'b0}}, ring_base_reg[ce3*ADDR_W+DW+:ADDR_W-DW]
                        };
                    end
                    if (rd_goff == ring_off(ce3[3:0], RING_SIZE)) begin
                        global_word = ring_size_reg[ce3*DW+:DW];
                    end
                end
            end
        endcase
    end

    // Context registers and their read stage
    wire [DW-1:0] ctx_word;

    lv_regs_ctx #(
        .NUM_CTX    (NUM_CTX),
        .RWS_ALLOWED(CC_MASK_RWS)
    ) u_ctx (
        .clk           (clk),
        .rst_n         (rst_n),
        .wr_write      (wr_exec && wr_ctx_area),
        .wr_ci         (wr_ci),
        .wr_coff       (wr_coff),
        .w_data        (w_data_reg),
        .w_strb        (w_strb_reg),
        .ctx_active    (ctx_active),
        .flush_done    (flush_done),
        .cons_adv_valid(cons_adv_valid),
        .cons_adv_ctx  (cons_adv_ctx),
        .stat_adv_valid(stat_adv_valid),
        .stat_adv_ctx  (stat_adv_ctx),
        .ctx_enable    (ctx_enable),
        .ctx_flush     (ctx_flush),
        .ctx_sync      (ctx_sync),
        .ctx_rws_en    (ctx_rws_en),
        .ctx_desc_base (ctx_desc_base),
        .ctx_desc_size (ctx_desc_size),
        .ctx_desc_prod (ctx_desc_prod),
        .ctx_desc_cons (ctx_desc_cons),
        .ctx_stat_base (ctx_stat_base),
        .ctx_stat_size (ctx_stat_size),
        .ctx_stat_wr   (ctx_stat_wr),
        .ctx_stat_rd   (ctx_stat_rd),
        .rd_capture    (rd_s1_reg),
        .rd_ci         (rd_ctx),
        .rd_coff       (rd_coff),
        .rd_word       (ctx_word)
    );

    // Stage 2: selected global word
    reg [DW-1:0] s2_global_reg;
    reg          s2_global_hit_reg;
    reg          s2_ctx_hit_reg;

    always @(posedge clk) begin
        if (rd_s1_reg) begin
            s2_global_reg <= global_word;
            s2_global_hit_reg <= rd_global;
            s2_ctx_hit_reg <= rd_ctx_area;
        end
    end

    always @(posedge clk) begin
        if (ar_take) begin
            rd_addr_reg <= s_axil_araddr;
        end
        if (rd_s2_reg) begin
            r_data_reg  <= s2_global_hit_reg ? s2_global_reg :
                s2_ctx_hit_reg ? ctx_word : {DW{1'b0}};
            r_error_reg <= !s2_global_hit_reg && !s2_ctx_hit_reg;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            rd_busy_reg <= 1'b0;
            rd_s1_reg   <= 1'b0;
            rd_s2_reg   <= 1'b0;
            r_valid_reg <= 1'b0;
        end else begin
            rd_s1_reg <= ar_take;
            rd_s2_reg <= rd_s1_reg;
            if (ar_take) begin
                rd_busy_reg <= 1'b1;
            end else if (r_valid_reg && s_axil_rready) begin
                rd_busy_reg <= 1'b0;
            end
            if (rd_s2_reg) begin
                r_valid_reg <= 1'b1;
            end else if (s_axil_rready) begin
                r_valid_reg <= 1'b0;
            end
        end
    end

    // Protection bits carry no meaning in this block
    wire unused_prot = &{1'b0, s_axil_awprot, s_axil_arprot, aw_addr_reg[1:0], rd_addr_reg[1:0],
        wr_ctx, pending_en_merged, rws_thresh_merged};

endmodule
