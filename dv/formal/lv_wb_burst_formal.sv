// ============================================================================
// lv_wb_burst_formal.sv : write-back counts against acknowledged bursts
// ============================================================================
`include "lv_defs.vh"

module lv_wb_burst_formal (
    input wire                     clk,
    input wire [   `LV_ADDR_W-1:0] base_in,
    input wire                     s_beat_valid,
    input wire [              1:0] s_beat_kind,
    input wire [   `LV_TROW_W-1:0] s_beat_row,
    input wire [    `LV_MBX_W-1:0] s_beat_x,
    input wire [              1:0] s_beat_index,
    input wire                     s_beat_unit_last,
    input wire [ `LV_MBADDR_W-1:0] s_beat_mb_addr,
    input wire                     m_wb_awready,
    input wire                     m_wb_wready,
    input wire                     m_wb_bvalid,
    input wire [   `LV_RESP_W-1:0] m_wb_bresp,
    input wire                     pick
);
    localparam ADDR_W = `LV_ADDR_W;
    localparam KIND_LUMA = 2'd0;
    localparam KIND_CHROMA = 2'd1;
    localparam KIND_MOTION = 2'd2;

    // ------------------------------------------------------------------------
    // Picture of 4 by 3 MBs, sections of the interface specification, 5.1
    // ------------------------------------------------------------------------
    localparam [31:0] RAW_CHROMA = 32'd4096;
    localparam [31:0] COMP_LUMA = 32'd8192;
    localparam [31:0] COMP_CHROMA = 32'd12288;
    localparam [31:0] HEADER_LUMA = 32'd16384;
    localparam [31:0] HEADER_CHROMA = 32'd20480;
    localparam [31:0] MOTION = 32'd24576;
    localparam [31:0] TOTAL = 32'd26112;
    localparam LUMA_ROWS = 12;
    localparam CHROMA_ROWS = 6;
    localparam MB_ROWS = 3;
    localparam MBS = 12;

    // ------------------------------------------------------------------------
    // Reset in the first cycle only, one buffer base held over the trace
    // ------------------------------------------------------------------------
    reg init_reg = 1'b0;
    reg [ADDR_W-1:0] base_reg;

    always @(posedge clk) begin
        init_reg <= 1'b1;
        if (!init_reg) begin
            base_reg <= base_in;
        end
    end

    wire rst_n = init_reg;

    always @(*) begin
        if (init_reg) begin
            assume (base_reg[11:0] == 12'd0);
            assume (base_reg[ADDR_W-1:20] != {(ADDR_W - 20) {1'b1}});
        end
    end

    // ------------------------------------------------------------------------
    // Unit under proof, compressed copy off
    // ------------------------------------------------------------------------
    wire                      s_beat_ready;
    wire                      m_wb_awvalid;
    wire [        ADDR_W-1:0] m_wb_awaddr;
    wire [ `LV_MEM_LEN_W-1:0] m_wb_awlen;
    wire [ `LV_MEM_LID_W-1:0] m_wb_awid;
    wire                      m_wb_wvalid;
    wire [    `LV_MEM_DW-1:0] m_wb_wdata;
    wire [    `LV_MEM_SW-1:0] m_wb_wstrb;
    wire                      m_wb_wlast;
    wire                      m_wb_bready;
    wire                      count_valid;
    wire [               1:0] count_kind;
    wire [    `LV_TROW_W-1:0] count_row;
    wire [               2:0] count_units;
    wire                      bounds_error;
    wire                      axi_error;
    wire                      idle;

    lv_wb_burst u_dut (
        .clk                 (clk),
        .rst_n               (rst_n),
        .base                (base_reg),
        .buffer_end          ({1'b0, base_reg} + {9'd0, TOTAL}),
        .tile_pitch          (16'd256),
        .header_pitch        (12'd128),
        .raw_chroma_offset   (RAW_CHROMA),
        .comp_luma_offset    (COMP_LUMA),
        .comp_chroma_offset  (COMP_CHROMA),
        .header_luma_offset  (HEADER_LUMA),
        .header_chroma_offset(HEADER_CHROMA),
        .motion_offset       (MOTION),
        .s_beat_valid        (s_beat_valid),
        .s_beat_ready        (s_beat_ready),
        .s_beat_kind         (s_beat_kind),
        .s_beat_section      (2'd0),
        .s_beat_chroma       (s_beat_kind == KIND_CHROMA),
        .s_beat_row          (s_beat_row),
        .s_beat_x            (s_beat_x),
        .s_beat_index        (s_beat_index),
        .s_beat_unit_last    (s_beat_unit_last),
        .s_beat_upper        (1'b0),
        .s_beat_data         ({`LV_MEM_DW{1'b0}}),
        .s_beat_mb_addr      (s_beat_mb_addr),
        .m_wb_awvalid        (m_wb_awvalid),
        .m_wb_awready        (m_wb_awready),
        .m_wb_awaddr         (m_wb_awaddr),
        .m_wb_awlen          (m_wb_awlen),
        .m_wb_awid           (m_wb_awid),
        .m_wb_wvalid         (m_wb_wvalid),
        .m_wb_wready         (m_wb_wready),
        .m_wb_wdata          (m_wb_wdata),
        .m_wb_wstrb          (m_wb_wstrb),
        .m_wb_wlast          (m_wb_wlast),
        .m_wb_bvalid         (m_wb_bvalid),
        .m_wb_bready         (m_wb_bready),
        .m_wb_bresp          (m_wb_bresp),
        .count_valid         (count_valid),
        .count_kind          (count_kind),
        .count_row           (count_row),
        .count_units         (count_units),
        .bounds_error        (bounds_error),
        .axi_error           (axi_error),
        .idle                (idle)
    );

    // ------------------------------------------------------------------------
    // Beats as the source sends them while a picture runs: tile beats of
    // the picture with the second half last, motion beats of a record with
    // its row and column and beat 3 last
    // ------------------------------------------------------------------------
    function automatic beat_ok(input [1:0] kind, input [`LV_TROW_W-1:0] row,
                               input [`LV_MBX_W-1:0] x, input [1:0] index, input last,
                               input [`LV_MBADDR_W-1:0] mb);
        begin
            case (kind)
                KIND_LUMA:
                beat_ok = row < LUMA_ROWS && x < 4 && !index[1] && last == index[0];
                KIND_CHROMA:
                beat_ok = row < CHROMA_ROWS && x < 4 && !index[1] && last == index[0];
                KIND_MOTION:
                beat_ok = mb < MBS && row == {7'd0, mb[3:2]} && x == {7'd0, mb[1:0]} &&
                    last == (index == 2'd3);
                default: beat_ok = 1'b0;
            endcase
        end
    endfunction

    always @(*) begin
        if (s_beat_valid) begin
            assume (beat_ok(s_beat_kind, s_beat_row, s_beat_x, s_beat_index, s_beat_unit_last,
                            s_beat_mb_addr));
        end
    end

    // Address of a beat in the buffer
    function automatic [ADDR_W-1:0] beat_addr(input [1:0] kind, input [`LV_TROW_W-1:0] row,
                                              input [`LV_MBX_W-1:0] x, input [1:0] index,
                                              input [`LV_MBADDR_W-1:0] mb);
        begin
            if (kind == KIND_MOTION) begin
                beat_addr = base_reg + {8'd0, MOTION} + {16'd0, mb, 7'd0} + {33'd0, index, 5'd0};
            end else begin
                beat_addr = base_reg + ((kind == KIND_CHROMA) ? {8'd0, RAW_CHROMA} : 40'd0) +
                    {21'd0, row, 8'd0} + {25'd0, x, 6'd0} + {34'd0, index[0], 5'd0};
            end
        end
    endfunction

    // ------------------------------------------------------------------------
    // Memory side: one ID, so responses in issue order, and a response only
    // for an issued burst
    // ------------------------------------------------------------------------
    wire aw_take = m_wb_awvalid && m_wb_awready;
    wire b_take = m_wb_bvalid && m_wb_bready;
    reg [6:0] outstanding_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            outstanding_reg <= 7'd0;
        end else begin
            outstanding_reg <= outstanding_reg + {6'd0, aw_take} - {6'd0, b_take};
        end
    end

    always @(*) begin
        if (m_wb_bvalid) begin
            assume (outstanding_reg != 7'd0);
        end
    end

    // ------------------------------------------------------------------------
    // A burst and the count it gives: its beats lie in one row of its kind's
    // section, and its units are the unit-last beats among them
    // ------------------------------------------------------------------------
    function automatic [2:0] units_of(input [1:0] kind, input [ADDR_W-1:0] addr,
                                      input [2:0] length);
        reg [2:0] beat;
        integer j;
        begin
            units_of = 3'd0;
            for (j = 0; j < 8; j = j + 1) begin
                beat = addr[7:5] + j[2:0];
                if (j[2:0] <= length && ((kind == KIND_MOTION) ? (beat[1:0] == 2'd3) : beat[0])) begin
                    units_of = units_of + 3'd1;
                end
            end
        end
    endfunction

    function automatic burst_ok(input [1:0] kind, input [`LV_TROW_W-1:0] row,
                                input [2:0] units, input [ADDR_W-1:0] addr,
                                input [2:0] length);
        reg [ADDR_W-1:0] offset;
        begin
            offset = addr - base_reg;
            burst_ok = (addr[4:0] == 5'd0) && ({1'b0, addr[7:5]} + {1'b0, length} <= 4'd7) &&
                (units == units_of(kind, addr, length));
            case (kind)
                KIND_LUMA:
                burst_ok = burst_ok && row < LUMA_ROWS && offset[ADDR_W-1:8] == {21'd0, row};
                KIND_CHROMA:
                burst_ok = burst_ok && row < CHROMA_ROWS &&
                    offset[ADDR_W-1:12] == 28'd1 && offset[11:8] == row[3:0];
                KIND_MOTION:
                burst_ok = burst_ok && row < MB_ROWS && offset[ADDR_W-1:12] == 28'd6 &&
                    offset[11:9] == row[2:0];
                default: burst_ok = 1'b0;
            endcase
        end
    endfunction

    // ------------------------------------------------------------------------
    // Watched burst: any one burst, taken at its close, followed through the
    // address queue and the bursts issued before it
    // ------------------------------------------------------------------------
    localparam W_NONE = 2'd0;
    localparam W_QUEUED = 2'd1;
    localparam W_ISSUED = 2'd2;
    localparam W_ACKED = 2'd3;

    wire                  closing = u_dut.advance && u_dut.close;
    wire                  aw_pop = aw_take;
    wire [           2:0] aw_count = u_dut.u_aw.count_reg;
    wire [           6:0] acct_count = u_dut.u_acct.count_reg;
    reg  [           1:0] watch_reg;
    reg  [           1:0] watch_rank_reg;
    reg  [           6:0] watch_ahead_reg;
    reg  [           1:0] watch_kind_reg;
    reg  [`LV_TROW_W-1:0] watch_row_reg;
    reg  [           2:0] watch_units_reg;
    reg  [    ADDR_W-1:0] watch_addr_reg;
    reg  [           2:0] watch_len_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            watch_reg <= W_NONE;
        end else begin
            case (watch_reg)
                W_NONE: begin
                    if (pick && closing) begin
                        watch_reg       <= W_QUEUED;
                        watch_rank_reg  <= aw_count[1:0] - {1'b0, aw_pop};
                        watch_kind_reg  <= u_dut.open_kind_reg;
                        watch_row_reg   <= u_dut.open_row_reg;
                        watch_units_reg <= u_dut.open_units_reg;
                        watch_addr_reg  <= u_dut.open_addr_reg;
                        watch_len_reg   <= u_dut.open_len_reg;
                    end
                end
                W_QUEUED: begin
                    if (aw_pop) begin
                        if (watch_rank_reg == 2'd0) begin
                            watch_reg       <= W_ISSUED;
                            watch_ahead_reg <= outstanding_reg - {6'd0, b_take};
                        end else begin
                            watch_rank_reg <= watch_rank_reg - 2'd1;
                        end
                    end
                end
                W_ISSUED: begin
                    if (b_take) begin
                        if (watch_ahead_reg == 7'd0) begin
                            watch_reg <= W_ACKED;
                        end else begin
                            watch_ahead_reg <= watch_ahead_reg - 7'd1;
                        end
                    end
                end
                default: begin
                end
            endcase
        end
    end

    // ------------------------------------------------------------------------
    // F1: every response is counted with the kind, row and units of the
    // burst it acknowledges
    // ------------------------------------------------------------------------
    wire watch_acked_now = (watch_reg == W_ISSUED) && (watch_ahead_reg == 7'd0) && b_take;
    wire watch_issued_now = (watch_reg == W_QUEUED) && (watch_rank_reg == 2'd0) && aw_pop;

    always @(*) begin
        if (rst_n) begin
            f1_no_drop: assert (!(u_dut.b_valid_reg && !u_dut.in_bounds));
            if (watch_issued_now) begin
                f1_issue: assert (m_wb_awaddr == watch_addr_reg && m_wb_awlen == watch_len_reg);
            end
            if (watch_acked_now) begin
                f1_count: assert (count_kind == watch_kind_reg && count_row == watch_row_reg &&
                                  count_units == watch_units_reg);
            end
            if (watch_reg != W_NONE) begin
                f1_burst: assert (burst_ok(watch_kind_reg, watch_row_reg, watch_units_reg,
                                           watch_addr_reg, watch_len_reg));
            end
        end
    end

`ifdef LV_FORMAL_ACCT_REACH
    always @(*) begin
        if (rst_n) begin
            c_acked: cover (watch_acked_now && watch_units_reg == 3'd2 &&
                            watch_kind_reg == KIND_CHROMA);
            c_motion: cover (watch_acked_now && watch_kind_reg == KIND_MOTION &&
                             watch_units_reg == 3'd1);
        end
    end
`endif

    // ------------------------------------------------------------------------
    // Strengthening invariants: beats in the stages, the open burst, the
    // queues and the watched burst's entries
    // ------------------------------------------------------------------------
    reg [`LV_MBX_W-1:0] a_x_reg;
    reg [1:0] a_index_reg;
    reg [`LV_MBADDR_W-1:0] a_mb_reg;
    reg [`LV_MBX_W-1:0] b_x_reg;
    reg [1:0] b_index_reg;
    reg [`LV_MBADDR_W-1:0] b_mb_reg;

    always @(posedge clk) begin
        if (u_dut.advance) begin
            a_x_reg     <= u_dut.i_x_reg;
            a_index_reg <= u_dut.i_index_reg;
            a_mb_reg    <= u_dut.i_mb_addr_reg;
            b_x_reg     <= a_x_reg;
            b_index_reg <= a_index_reg;
            b_mb_reg    <= a_mb_reg;
        end
    end

    always @(*) begin
        if (rst_n) begin
            if (u_dut.i_valid_reg) begin
                i_stage_i: assert (beat_ok(u_dut.i_kind_reg, u_dut.i_row_reg, u_dut.i_x_reg,
                                           u_dut.i_index_reg, u_dut.i_unit_last_reg,
                                           u_dut.i_mb_addr_reg) && u_dut.i_section_reg == 2'd0 &&
                                   u_dut.i_chroma_reg == (u_dut.i_kind_reg == KIND_CHROMA));
            end
            if (u_dut.a_valid_reg) begin
                i_stage_a: assert (beat_ok(u_dut.a_kind_reg, u_dut.a_row_reg, a_x_reg, a_index_reg,
                                           u_dut.a_unit_last_reg, a_mb_reg) &&
                                   u_dut.a_addr == beat_addr(u_dut.a_kind_reg, u_dut.a_row_reg,
                                                             a_x_reg, a_index_reg, a_mb_reg));
            end
            if (u_dut.b_valid_reg) begin
                i_stage_b: assert (beat_ok(u_dut.b_kind_reg, u_dut.b_row_reg, b_x_reg, b_index_reg,
                                           u_dut.b_unit_last_reg, b_mb_reg) &&
                                   u_dut.b_addr_reg == beat_addr(u_dut.b_kind_reg, u_dut.b_row_reg,
                                                                 b_x_reg, b_index_reg, b_mb_reg) &&
                                   u_dut.b_end_reg == {1'b0, u_dut.b_addr_reg} + 41'd32);
            end
            if (u_dut.open_reg) begin
                i_open: assert (burst_ok(u_dut.open_kind_reg, u_dut.open_row_reg,
                                         u_dut.open_units_reg, u_dut.open_addr_reg,
                                         u_dut.open_len_reg) &&
                                u_dut.open_next_reg == u_dut.open_addr_reg +
                                {{(ADDR_W - 9) {1'b0}}, {1'b0, u_dut.open_len_reg} + 4'd1, 5'd0});
            end
            i_aw_count: assert (aw_count <= 3'd4 &&
                                u_dut.u_aw.wr_ptr_reg == u_dut.u_aw.rd_ptr_reg + aw_count[1:0]);
            i_acct_count: assert (acct_count <= 7'd64 &&
                                  u_dut.u_acct.wr_ptr_reg == u_dut.u_acct.rd_ptr_reg +
                                  acct_count[5:0]);
            i_acct_sum: assert ({1'b0, acct_count} == {1'b0, outstanding_reg} + {5'd0, aw_count});
            if (watch_reg == W_QUEUED) begin
                i_watch_rank: assert ({1'b0, watch_rank_reg} < aw_count);
            end
            if (watch_reg == W_ISSUED) begin
                i_watch_ahead: assert (watch_ahead_reg < outstanding_reg);
            end
        end
    end

    wire [5:0] watch_acct_slot = u_dut.u_acct.rd_ptr_reg + ((watch_reg == W_QUEUED) ?
        outstanding_reg[5:0] + {4'd0, watch_rank_reg} : watch_ahead_reg[5:0]);
    wire [1:0] watch_aw_slot = u_dut.u_aw.rd_ptr_reg + watch_rank_reg;
    wire watch_held = (watch_reg == W_QUEUED) || (watch_reg == W_ISSUED);

    genvar slot;
    generate
        for (slot = 0; slot < 64; slot = slot + 1) begin : g_acct
            wire [5:0] rank = slot[5:0] - u_dut.u_acct.rd_ptr_reg;
            always @(*) begin
                if (rst_n && {1'b0, rank} < acct_count) begin
                    i_acct_kept: assert (!u_dut.u_acct.mem_reg[slot][16]);
                end
                if (rst_n && watch_held && watch_acct_slot == slot[5:0]) begin
                    i_watch_acct: assert (u_dut.u_acct.mem_reg[slot] ==
                                          {1'b0, watch_kind_reg, watch_row_reg, watch_units_reg});
                end
            end
        end

        for (slot = 0; slot < 4; slot = slot + 1) begin : g_aw
            always @(*) begin
                if (rst_n && watch_reg == W_QUEUED && watch_aw_slot == slot[1:0]) begin
                    i_watch_aw: assert (u_dut.u_aw.mem_reg[slot] == {watch_len_reg, watch_addr_reg});
                end
            end
        end
    endgenerate

    // verilator lint_off UNUSEDSIGNAL
    wire unused = &{1'b0, m_wb_awid, m_wb_wvalid, m_wb_wdata, m_wb_wstrb, m_wb_wlast,
        bounds_error, axi_error, idle, m_wb_bresp};
    // verilator lint_on UNUSEDSIGNAL
endmodule
