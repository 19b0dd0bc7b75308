// ============================================================================
// tb_regs.sv : register port error responses and held write responses
// ============================================================================
`include "lv_defs.vh"

module tb_regs;
    localparam int DW = 256;
    localparam int NUM_CTX = 32;
    localparam logic [31:0] BUILD_VALUE = 32'h1100_2024;
    localparam int AW = `LV_AXIL_AW;
    localparam logic [15:0] LAST_CTX = `LV_R_CTX_BASE + 16'((NUM_CTX - 1) * `LV_R_CTX_STRIDE);
    localparam logic [15:0] CTX_END = `LV_R_CTX_BASE + 16'(NUM_CTX * `LV_R_CTX_STRIDE);
    localparam longint MAX_CYCLES = 200000;
    localparam int HOLD = 24;

    logic clk = 1'b0;
    logic rst_n = 1'b0;
    initial forever #1 clk = ~clk;

    longint cycles = 0;
    always @(posedge clk) cycles <= cycles + 1;

    int checks = 0;
    int errors = 0;

    function automatic void check(bit condition, string message);
        if (condition) checks++;
        else begin
            errors++;
            $error("[%0d] %s", cycles, message);
        end
    endfunction

    always @(posedge clk) begin
        if (cycles > MAX_CYCLES) $fatal(1, "cycle watchdog expired after %0d checks", checks);
    end

    // ------------------------------------------------------------------------
    // Design under test
    // ------------------------------------------------------------------------
    logic                     s_axil_awvalid;
    logic                     s_axil_awready;
    logic [           AW-1:0] s_axil_awaddr;
    logic [              2:0] s_axil_awprot;
    logic                     s_axil_wvalid;
    logic                     s_axil_wready;
    logic [`LV_AXIL_DW-1:0]   s_axil_wdata;
    logic [`LV_AXIL_DW/8-1:0] s_axil_wstrb;
    logic                     s_axil_bvalid;
    logic                     s_axil_bready;
    logic [              1:0] s_axil_bresp;
    logic                     s_axil_arvalid;
    logic                     s_axil_arready;
    logic [           AW-1:0] s_axil_araddr;
    logic [              2:0] s_axil_arprot;
    logic                     s_axil_rvalid;
    logic                     s_axil_rready;
    logic [`LV_AXIL_DW-1:0]   s_axil_rdata;
    logic [              1:0] s_axil_rresp;
    logic                     irq;

    // The memory port is never answered, because no transaction may start
    logic                     m_axi_awvalid;
    logic [`LV_AXI_ID_W-1:0]  m_axi_awid;
    logic [  `LV_ADDR_W-1:0]  m_axi_awaddr;
    logic [              7:0] m_axi_awlen;
    logic [              2:0] m_axi_awsize;
    logic [              1:0] m_axi_awburst;
    logic                     m_axi_awlock;
    logic [              3:0] m_axi_awcache;
    logic [              2:0] m_axi_awprot;
    logic                     m_axi_wvalid;
    logic [           DW-1:0] m_axi_wdata;
    logic [         DW/8-1:0] m_axi_wstrb;
    logic                     m_axi_wlast;
    logic                     m_axi_bready;
    logic                     m_axi_arvalid;
    logic [`LV_AXI_ID_W-1:0]  m_axi_arid;
    logic [  `LV_ADDR_W-1:0]  m_axi_araddr;
    logic [              7:0] m_axi_arlen;
    logic [              2:0] m_axi_arsize;
    logic [              1:0] m_axi_arburst;
    logic                     m_axi_arlock;
    logic [              3:0] m_axi_arcache;
    logic [              2:0] m_axi_arprot;
    logic                     m_axi_rready;

    lv_vdec_full u_dut (
        .clk           (clk),
        .rst_n         (rst_n),
        .s_axil_awvalid(s_axil_awvalid),
        .s_axil_awready(s_axil_awready),
        .s_axil_awaddr (s_axil_awaddr),
        .s_axil_awprot (s_axil_awprot),
        .s_axil_wvalid (s_axil_wvalid),
        .s_axil_wready (s_axil_wready),
        .s_axil_wdata  (s_axil_wdata),
        .s_axil_wstrb  (s_axil_wstrb),
        .s_axil_bvalid (s_axil_bvalid),
        .s_axil_bready (s_axil_bready),
        .s_axil_bresp  (s_axil_bresp),
        .s_axil_arvalid(s_axil_arvalid),
        .s_axil_arready(s_axil_arready),
        .s_axil_araddr (s_axil_araddr),
        .s_axil_arprot (s_axil_arprot),
        .s_axil_rvalid (s_axil_rvalid),
        .s_axil_rready (s_axil_rready),
        .s_axil_rdata  (s_axil_rdata),
        .s_axil_rresp  (s_axil_rresp),
        .irq           (irq),
        .m_axi_awvalid (m_axi_awvalid),
        .m_axi_awready (1'b0),
        .m_axi_awid    (m_axi_awid),
        .m_axi_awaddr  (m_axi_awaddr),
        .m_axi_awlen   (m_axi_awlen),
        .m_axi_awsize  (m_axi_awsize),
        .m_axi_awburst (m_axi_awburst),
        .m_axi_awlock  (m_axi_awlock),
        .m_axi_awcache (m_axi_awcache),
        .m_axi_awprot  (m_axi_awprot),
        .m_axi_wvalid  (m_axi_wvalid),
        .m_axi_wready  (1'b0),
        .m_axi_wdata   (m_axi_wdata),
        .m_axi_wstrb   (m_axi_wstrb),
        .m_axi_wlast   (m_axi_wlast),
        .m_axi_bvalid  (1'b0),
        .m_axi_bready  (m_axi_bready),
        .m_axi_bid     ('0),
        .m_axi_bresp   (`LV_RESP_OKAY),
        .m_axi_arvalid (m_axi_arvalid),
        .m_axi_arready (1'b0),
        .m_axi_arid    (m_axi_arid),
        .m_axi_araddr  (m_axi_araddr),
        .m_axi_arlen   (m_axi_arlen),
        .m_axi_arsize  (m_axi_arsize),
        .m_axi_arburst (m_axi_arburst),
        .m_axi_arlock  (m_axi_arlock),
        .m_axi_arcache (m_axi_arcache),
        .m_axi_arprot  (m_axi_arprot),
        .m_axi_rvalid  (1'b0),
        .m_axi_rready  (m_axi_rready),
        .m_axi_rid     ('0),
        .m_axi_rdata   ('0),
        .m_axi_rresp   (`LV_RESP_OKAY),
        .m_axi_rlast   (1'b0)
    );

    tb_axil_master #(
        .AW(AW),
        .DW(`LV_AXIL_DW)
    ) u_host (
        .clk           (clk),
        .m_axil_awvalid(s_axil_awvalid),
        .m_axil_awready(s_axil_awready),
        .m_axil_awaddr (s_axil_awaddr),
        .m_axil_awprot (s_axil_awprot),
        .m_axil_wvalid (s_axil_wvalid),
        .m_axil_wready (s_axil_wready),
        .m_axil_wdata  (s_axil_wdata),
        .m_axil_wstrb  (s_axil_wstrb),
        .m_axil_bvalid (s_axil_bvalid),
        .m_axil_bready (s_axil_bready),
        .m_axil_bresp  (s_axil_bresp),
        .m_axil_arvalid(s_axil_arvalid),
        .m_axil_arready(s_axil_arready),
        .m_axil_araddr (s_axil_araddr),
        .m_axil_arprot (s_axil_arprot),
        .m_axil_rvalid (s_axil_rvalid),
        .m_axil_rready (s_axil_rready),
        .m_axil_rdata  (s_axil_rdata),
        .m_axil_rresp  (s_axil_rresp)
    );

    // ------------------------------------------------------------------------
    // Port monitor
    // ------------------------------------------------------------------------
    int         aw_taken = 0;
    int         w_taken = 0;
    int         b_taken = 0;
    int         ar_taken = 0;
    int         r_taken = 0;
    int         held_offers = 0;
    bit         b_waiting = 1'b0;
    logic [1:0] b_first_resp;
    bit         memory_used = 1'b0;

    always @(posedge clk) begin
        if (rst_n) begin
            // A response needs an accepted access that has none yet
            if (s_axil_bvalid && (b_taken >= aw_taken || b_taken >= w_taken))
                check(1'b0, $sformatf("write response %0d with %0d addresses and %0d data taken",
                                      b_taken + 1, aw_taken, w_taken));
            if (s_axil_rvalid && r_taken >= ar_taken)
                check(1'b0, $sformatf("read response %0d with %0d addresses taken", r_taken + 1,
                                      ar_taken));

            // A held response keeps its code
            if (s_axil_bvalid) begin
                if (b_waiting && s_axil_bresp !== b_first_resp)
                    check(1'b0, $sformatf("held write response changed from %b to %b",
                                          b_first_resp, s_axil_bresp));
                b_first_resp = s_axil_bresp;
                b_waiting = !s_axil_bready;
            end
            if (s_axil_bvalid && !s_axil_bready && s_axil_awvalid) held_offers++;

            if (s_axil_awvalid && s_axil_awready) aw_taken++;
            if (s_axil_wvalid && s_axil_wready) w_taken++;
            if (s_axil_bvalid && s_axil_bready) b_taken++;
            if (s_axil_arvalid && s_axil_arready) ar_taken++;
            if (s_axil_rvalid && s_axil_rready) r_taken++;

            if ((m_axi_awvalid || m_axi_wvalid || m_axi_arvalid) && !memory_used) begin
                memory_used = 1'b1;
                check(1'b0, "memory transaction with no context enabled");
            end
        end
    end

    // ------------------------------------------------------------------------
    // Accesses
    // ------------------------------------------------------------------------
    int writes = 0;
    int reads = 0;

    function automatic string resp_name(logic [1:0] resp);
        return resp === `LV_RESP_OKAY ? "OKAY" : resp === `LV_RESP_SLVERR ? "SLVERR" :
            $sformatf("%b", resp);
    endfunction

    task automatic write_expect(logic [15:0] address, logic [31:0] value, logic [1:0] expected);
        logic [1:0] resp;
        u_host.write(address, value, 4'hF, resp);
        writes++;
        check(resp === expected, $sformatf("write %04h: %s, %s expected", address,
                                           resp_name(resp), resp_name(expected)));
    endtask

    task automatic read_expect(logic [15:0] address, logic [31:0] value, logic [1:0] expected);
        logic [31:0] data;
        logic [1:0]  resp;
        u_host.read(address, data, resp);
        reads++;
        check(resp === expected && data === value,
              $sformatf("read %04h: %h %s, %h %s expected", address, data, resp_name(resp), value,
                        resp_name(expected)));
    endtask

    // ------------------------------------------------------------------------
    // Register values that no ignored write may change
    // ------------------------------------------------------------------------
    typedef struct {
        logic [15:0] addr;
        logic [31:0] value;
    } kept_t;
    kept_t kept[$];

    function automatic void keep(logic [15:0] address, logic [31:0] value);
        kept.push_back('{address, value});
    endfunction

    function automatic void plan_kept();
        keep(`LV_R_RWS_THRESH, 32'h0001_2345);
        keep(`LV_R_WD_LIMIT, 32'h1357_9BDF);
        keep(`LV_R_IRQ_ENABLE, 32'h0000_0003);
        keep(`LV_R_CTX_PENDING_EN, 32'hA5C3_0F96);
        keep(`LV_R_RING0_BASE_LO, 32'h0040_0000);
        keep(`LV_R_RING0_SIZE, 32'h0000_4000);
        keep(`LV_R_RING0_BASE_LO + 3 * `LV_R_RING_STRIDE, 32'h0080_0000);
        keep(`LV_R_RING0_BASE_HI + 3 * `LV_R_RING_STRIDE, 32'h0000_0012);
        keep(`LV_R_CTX_BASE + `LV_RC_DESC_BASE_LO, 32'h0123_4400);
        keep(`LV_R_CTX_BASE + `LV_RC_STAT_SIZE, 32'h0000_0040);
        keep(LAST_CTX + `LV_RC_DESC_BASE_HI, 32'h0000_00AB);
        keep(LAST_CTX + `LV_RC_STAT_BASE_LO, 32'h0765_4300);
    endfunction

    // ------------------------------------------------------------------------
    // Addresses outside every block. Most are the alias of a register under
    // a dropped address bit, so an ignored write that lands anyway is seen.
    // ------------------------------------------------------------------------
    logic [15:0] outside[$];

    function automatic void plan_outside();
        logic [15:0] global_high[5] = '{16'h0100, 16'h0800, 16'h2000, 16'h8000, 16'hF000};
        logic [15:0] ctx_high[4] = '{16'h0000, 16'h0800, 16'h2000, 16'h8000};
        logic [15:0] global_regs[7] = '{`LV_R_CTRL, `LV_R_RWS_THRESH, `LV_R_WD_LIMIT,
            `LV_R_IRQ_ENABLE, `LV_R_CTX_PENDING_EN, `LV_R_RING0_BASE_LO, `LV_R_PERF_CTRL};
        logic [15:0] ctx_regs[4] = '{16'(`LV_RC_CTRL), 16'(`LV_RC_DESC_BASE_LO),
            16'(`LV_RC_STAT_SIZE), 16'(`LV_RC_STAT_BASE_LO)};
        foreach (global_high[h]) begin
            foreach (global_regs[r]) outside.push_back(global_high[h] | global_regs[r]);
        end
        foreach (ctx_high[h]) begin
            foreach (ctx_regs[r]) begin
                outside.push_back(ctx_high[h] + CTX_END + ctx_regs[r]);
                outside.push_back(ctx_high[h] + CTX_END + 16'((NUM_CTX - 1) * `LV_R_CTX_STRIDE) +
                                  ctx_regs[r]);
            end
        end
        outside.push_back(16'h0FFC);
        outside.push_back(16'h0FFF);
        outside.push_back(16'h0102);
        outside.push_back(CTX_END + 16'h0003);
        outside.push_back(16'hFFFC);
    endfunction

    // Values for writes at those addresses: the control aliases get their
    // enables and clears, the others the inverse of the kept value
    function automatic logic [31:0] stray_value(logic [15:0] address);
        logic [15:0] global_offset;
        logic [ 5:0] ctx_offset;
        global_offset = address & 16'h00FF;
        ctx_offset = address[5:0];
        if (address < `LV_R_CTX_BASE || address >= 16'h2000 && address[11:0] < 16'h100) begin
            if (global_offset == `LV_R_CTRL) return 32'h0000_000F;
            if (global_offset == `LV_R_PERF_CTRL) return 32'h0000_0002;
        end else if (ctx_offset == `LV_RC_CTRL) begin
            return 32'h0000_0003;
        end
        foreach (kept[k]) begin
            if (kept[k].addr[5:0] == address[5:0]) return ~kept[k].value;
        end
        return 32'hA5A5_A5A5;
    endfunction

    // Offsets inside the blocks that name no register
    logic [15:0] unnamed[$] = '{16'h0034, 16'h0038, 16'h003C, 16'h004C, 16'h005C, 16'h006C,
                                16'h007C, 16'h00C8, 16'h00E0, 16'h00FC, 16'h00FF,
                                `LV_R_CTX_BASE + 16'h0030, `LV_R_CTX_BASE + 16'h003C,
                                LAST_CTX + 16'h0030, LAST_CTX + 16'h003E};

    // ------------------------------------------------------------------------
    // Held write responses
    // ------------------------------------------------------------------------
    // The first write's response is held while the second write is offered
    // and a read is made. The read must see the first write done and the
    // second not yet (Lobby-VDEC Unit Interfaces, section 5.1), each write
    // must get exactly its own response, and the second must land.
    task automatic held_pair(logic [15:0] first, logic [31:0] first_value, logic [1:0] first_resp,
                             logic [15:0] second, logic [31:0] second_value,
                             logic [1:0] second_resp, logic [15:0] probe,
                             logic [31:0] probe_value, logic [1:0] probe_resp);
        logic [1:0]  resp;
        logic [1:0]  next_resp;
        logic [31:0] probe_data;
        logic [1:0]  probe_seen;
        int          offers;
        int          responses;
        offers = held_offers;
        responses = b_taken;
        u_host.write_held(first, first_value, second, second_value, probe, HOLD, resp, next_resp,
                          probe_data, probe_seen);
        writes += 2;
        reads++;
        check(resp === first_resp, $sformatf("held write %04h: %s, %s expected", first,
                                             resp_name(resp), resp_name(first_resp)));
        check(next_resp === second_resp,
              $sformatf("write %04h behind a held response: %s, %s expected", second,
                        resp_name(next_resp), resp_name(second_resp)));
        check(probe_seen === probe_resp && probe_data === probe_value,
              $sformatf("read %04h under a held response: %h %s, %h %s expected", probe,
                        probe_data, resp_name(probe_seen), probe_value, resp_name(probe_resp)));
        check(held_offers > offers, $sformatf("held write %04h: no cycle offered the next address",
                                              first));
        check(b_taken == responses + 2, $sformatf("held write %04h: %0d responses, 2 expected",
                                                  first, b_taken - responses));
    endtask

    // ------------------------------------------------------------------------
    // Sequence
    // ------------------------------------------------------------------------
    initial begin
        logic [31:0] value;
        logic [ 1:0] resp;
        longint      reset_end;

        plan_kept();
        plan_outside();
        u_host.order = 0;
        u_host.max_skew = 3;
        u_host.max_stall = 3;
        repeat (8) @(posedge clk);
        rst_n <= 1'b1;
        reset_end = cycles;
        repeat (2) @(posedge clk);

        // Mapped registers, address bits 1:0 ignored
        read_expect(`LV_R_ID, `LV_ID_VALUE, `LV_RESP_OKAY);
        read_expect(`LV_R_ID + 16'h0003, `LV_ID_VALUE, `LV_RESP_OKAY);
        read_expect(`LV_R_BUILD, BUILD_VALUE, `LV_RESP_OKAY);
        foreach (kept[k]) write_expect(kept[k].addr, kept[k].value, `LV_RESP_OKAY);
        foreach (kept[k]) read_expect(kept[k].addr, kept[k].value, `LV_RESP_OKAY);

        // Unnamed offsets read as zero and ignore writes
        foreach (unnamed[u]) read_expect(unnamed[u], 32'd0, `LV_RESP_OKAY);
        foreach (unnamed[u]) write_expect(unnamed[u], 32'hFFFF_FFFF, `LV_RESP_OKAY);
        foreach (unnamed[u]) read_expect(unnamed[u], 32'd0, `LV_RESP_OKAY);

        // Outside every block: SLVERR, zero, writes ignored
        foreach (outside[o]) read_expect(outside[o], 32'd0, `LV_RESP_SLVERR);
        foreach (outside[o]) write_expect(outside[o], stray_value(outside[o]), `LV_RESP_SLVERR);
        foreach (outside[o]) read_expect(outside[o], 32'd0, `LV_RESP_SLVERR);

        // Held responses: OKAY then OKAY, SLVERR then OKAY, OKAY then SLVERR
        held_pair(`LV_R_WD_LIMIT, 32'h0000_1111, `LV_RESP_OKAY, `LV_R_WD_LIMIT, 32'h0000_2222,
                  `LV_RESP_OKAY, `LV_R_WD_LIMIT, 32'h0000_1111, `LV_RESP_OKAY);
        read_expect(`LV_R_WD_LIMIT, 32'h0000_2222, `LV_RESP_OKAY);
        held_pair(16'h0118, 32'h0000_3333, `LV_RESP_SLVERR, `LV_R_WD_LIMIT, 32'h1357_9BDF,
                  `LV_RESP_OKAY, `LV_R_WD_LIMIT, 32'h0000_2222, `LV_RESP_OKAY);
        held_pair(`LV_R_RWS_THRESH, 32'h0000_0777, `LV_RESP_OKAY, 16'h2014, 32'h0000_0555,
                  `LV_RESP_SLVERR, 16'h2014, 32'd0, `LV_RESP_SLVERR);
        read_expect(`LV_R_RWS_THRESH, 32'h0000_0777, `LV_RESP_OKAY);
        write_expect(`LV_R_RWS_THRESH, 32'h0001_2345, `LV_RESP_OKAY);

        // Nothing above may have reached a register, an enable or a clear
        foreach (kept[k]) read_expect(kept[k].addr, kept[k].value, `LV_RESP_OKAY);
        read_expect(`LV_R_CTRL, 32'd0, `LV_RESP_OKAY);
        read_expect(`LV_R_ERROR, 32'd0, `LV_RESP_OKAY);
        read_expect(`LV_R_IRQ_STATUS, 32'd0, `LV_RESP_OKAY);
        read_expect(`LV_R_STATUS, 32'd1 << `LV_GS_IDLE, `LV_RESP_OKAY);
        read_expect(`LV_R_PERF_CTRL, 32'd1 << `LV_PC_ENABLE, `LV_RESP_OKAY);
        read_expect(`LV_R_CTX_BASE + `LV_RC_CTRL, 32'd0, `LV_RESP_OKAY);
        read_expect(`LV_R_CTX_BASE + `LV_RC_STATE, 32'd0, `LV_RESP_OKAY);
        read_expect(LAST_CTX + `LV_RC_CTRL, 32'd0, `LV_RESP_OKAY);
        read_expect(LAST_CTX + `LV_RC_STATE, 32'd0, `LV_RESP_OKAY);
        check(!irq, "irq high with nothing pending");

        // The cycle counter has run since reset, so no stray write cleared it
        begin
            longint elapsed;
            u_host.read(`LV_R_PERF_CYCLES_LO, value, resp);
            reads++;
            elapsed = cycles - reset_end;
            check(resp === `LV_RESP_OKAY && longint'(value) + 16 >= elapsed &&
                  longint'(value) <= elapsed,
                  $sformatf("R_PERF_CYCLES_LO %0d, %0d cycles after reset", value, elapsed));
        end

        // Every access got exactly one response
        repeat (32) @(posedge clk);
        check(aw_taken == writes && w_taken == writes && b_taken == writes,
              $sformatf("%0d writes: %0d addresses, %0d data, %0d responses", writes, aw_taken,
                        w_taken, b_taken));
        check(ar_taken == reads && r_taken == reads,
              $sformatf("%0d reads: %0d addresses, %0d responses", reads, ar_taken, r_taken));
        check(u_host.timeouts == 0, $sformatf("%0d register accesses timed out", u_host.timeouts));

        $display("%0d writes, %0d reads, %0d cycles with a response held and an address offered",
                 writes, reads, held_offers);
        if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
        else begin
            $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
            $fatal(1, "test failed");
        end
        $finish;
    end

endmodule
