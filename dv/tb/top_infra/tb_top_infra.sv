// ============================================================================
// tb_top_infra.sv : DRAM model and register host tasks self-test
// ============================================================================
module tb_top_infra;

    localparam int DW = 256;
    localparam int IW = 6;
    localparam int AW = 40;
    localparam int BYTES = DW / 8;

    logic clk = 1'b0;
    logic rst_n = 1'b0;
    initial forever #1 clk = ~clk;

    int checks = 0;
    int errors = 0;
    longint cycles = 0;
    always @(posedge clk) cycles <= cycles + 1;

    always @(posedge clk) begin
        if (cycles > 400000)
            $fatal(1, "cycle watchdog expired: reads %0d, writes %0d, checks %0d", reads_done,
                   writes_done, checks);
    end

    function automatic void expect_true(bit condition, string message);
        if (condition) checks++;
        else begin
            errors++;
            $error("%s", message);
        end
    endfunction

    // ------------------------------------------------------------------------
    // Memory side: a small master on the DRAM model
    // ------------------------------------------------------------------------
    logic            awvalid = 0;
    logic            awready;
    logic [IW-1:0]   awid = 0;
    logic [AW-1:0]   awaddr = 0;
    logic [7:0]      awlen = 0;
    logic            wvalid = 0;
    logic            wready;
    logic [DW-1:0]   wdata = 0;
    logic [DW/8-1:0] wstrb = 0;
    logic            wlast = 0;
    logic            bvalid;
    logic            bready = 0;
    logic [IW-1:0]   bid;
    logic [1:0]      bresp;
    logic            arvalid = 0;
    logic            arready;
    logic [IW-1:0]   arid = 0;
    logic [AW-1:0]   araddr = 0;
    logic [7:0]      arlen = 0;
    logic            rvalid;
    logic            rready = 0;
    logic [IW-1:0]   rid;
    logic [DW-1:0]   rdata;
    logic [1:0]      rresp;
    logic            rlast;

    tb_axi_dram #(
        .DW(DW),
        .IW(IW),
        .AW(AW)
    ) u_dram (
        .clk          (clk),
        .rst_n        (rst_n),
        .s_axi_awvalid(awvalid),
        .s_axi_awready(awready),
        .s_axi_awid   (awid),
        .s_axi_awaddr (awaddr),
        .s_axi_awlen  (awlen),
        .s_axi_awsize (3'd5),
        .s_axi_awburst(2'b01),
        .s_axi_wvalid (wvalid),
        .s_axi_wready (wready),
        .s_axi_wdata  (wdata),
        .s_axi_wstrb  (wstrb),
        .s_axi_wlast  (wlast),
        .s_axi_bvalid (bvalid),
        .s_axi_bready (bready),
        .s_axi_bid    (bid),
        .s_axi_bresp  (bresp),
        .s_axi_arvalid(arvalid),
        .s_axi_arready(arready),
        .s_axi_arid   (arid),
        .s_axi_araddr (araddr),
        .s_axi_arlen  (arlen),
        .s_axi_arsize (3'd5),
        .s_axi_arburst(2'b01),
        .s_axi_rvalid (rvalid),
        .s_axi_rready (rready),
        .s_axi_rid    (rid),
        .s_axi_rdata  (rdata),
        .s_axi_rresp  (rresp),
        .s_axi_rlast  (rlast)
    );

    function automatic logic [7:0] pattern(logic [AW-1:0] address);
        return address[7:0] ^ address[15:8] ^ 8'h5A;
    endfunction

    // Issued reads: per ID the queue of (address, beats, issue cycle)
    typedef struct {
        logic [AW-1:0] addr;
        int            beats;
        longint        issued;
        bit            error;
        int            order_tag;
    } read_t;
    int     read_sequence = 0;
    int     overtakes = 0;
    read_t  issued_reads[64][$];
    int     reads_done = 0;
    int     read_beat[64];
    int     order_changes = 0;
    int     last_rid = -1;
    longint min_latency = 1 << 30;

    // Address and data engines: clocked processes fed by queues, so that
    // handshakes are sampled at the edge in every simulator.
    typedef struct {
        logic [IW-1:0] id;
        logic [AW-1:0] addr;
        int            beats;
        int            delay;
    } request_t;
    request_t ar_queue[$];
    request_t aw_queue[$];
    request_t w_queue[$];
    int       ar_accepted = 0;
    int       aw_accepted = 0;
    int       w_bursts = 0;
    int       w_beat = 0;

    always @(posedge clk) begin
        if (arvalid && arready) begin
            arvalid <= 1'b0;
            ar_accepted++;
        end
        if ((!arvalid || arready) && ar_queue.size() > 0) begin
            request_t request;
            request = ar_queue.pop_front();
            arvalid <= 1'b1;
            arid <= request.id;
            araddr <= request.addr;
            arlen <= 8'(request.beats - 1);
        end

        if (awvalid && awready) begin
            awvalid <= 1'b0;
            aw_accepted++;
        end
        if ((!awvalid || awready) && aw_queue.size() > 0) begin
            if (aw_queue[0].delay > 0) aw_queue[0].delay--;
            else begin
                request_t request;
                request = aw_queue.pop_front();
                awvalid <= 1'b1;
                awid <= request.id;
                awaddr <= request.addr;
                awlen <= 8'(request.beats - 1);
            end
        end

        if (wvalid && wready) begin
            wvalid <= 1'b0;
            wlast <= 1'b0;
            if (wlast) w_bursts++;
        end
        if ((!wvalid || wready) && w_queue.size() > 0) begin
            if (w_queue[0].delay > 0) w_queue[0].delay--;
            else begin
                logic [DW-1:0] data;
                logic [AW-1:0] base;
                base = w_queue[0].addr + w_beat * BYTES;
                for (int b = 0; b < BYTES; b++) data[8*b+:8] = pattern(base + b) ^ 8'hFF;
                wvalid <= 1'b1;
                wdata <= data;
                wstrb <= w_beat == 0 ? 32'h0000_FFFF : '1;
                wlast <= w_beat == w_queue[0].beats - 1;
                w_beat++;
                if (w_beat == w_queue[0].beats) begin
                    w_beat = 0;
                    void'(w_queue.pop_front());
                end
            end
        end
    end

    task automatic issue_read(logic [IW-1:0] id, logic [AW-1:0] address, int beats, bit error);
        read_t entry;
        request_t request;
        int target;
        entry.addr = address;
        entry.beats = beats;
        entry.issued = cycles;
        entry.error = error;
        entry.order_tag = read_sequence++;
        issued_reads[id].push_back(entry);
        request.id = id;
        request.addr = address;
        request.beats = beats;
        request.delay = 0;
        target = ar_accepted + ar_queue.size() + 1;
        ar_queue.push_back(request);
        while (ar_accepted < target) @(posedge clk);
    endtask

    // Read data checker: in order per ID, any order across IDs
    always @(posedge clk) begin
        if (rst_n) rready <= ($urandom % 100) < 70;
        if (rst_n && rvalid && rready) begin
            if (issued_reads[rid].size() == 0) begin
                errors++;
                $error("read data for ID %0d with nothing outstanding", rid);
            end else begin
                read_t head;
                logic [DW-1:0] want;
                head = issued_reads[rid][0];
                if (read_beat[rid] == 0 && cycles - head.issued < min_latency)
                    min_latency = cycles - head.issued;
                if (read_beat[rid] == 0) begin
                    for (int other = 0; other < 64; other++)
                        if (other != rid && issued_reads[other].size() > 0 &&
                            issued_reads[other][0].order_tag < head.order_tag)
                            overtakes++;
                end
                for (int b = 0; b < BYTES; b++)
                    want[8*b+:8] = head.error ? 8'h00 :
                        pattern(head.addr + read_beat[rid] * BYTES + b);
                expect_true(rdata === want && rresp === (head.error ? 2'b10 : 2'b00),
                            $sformatf("ID %0d beat %0d: data or response wrong", rid,
                                      read_beat[rid]));
                expect_true(rlast === (read_beat[rid] == head.beats - 1),
                            $sformatf("ID %0d beat %0d: rlast wrong", rid, read_beat[rid]));
                if (last_rid >= 0 && last_rid != rid) order_changes++;
                last_rid = rid;
                read_beat[rid]++;
                if (read_beat[rid] == head.beats) begin
                    read_beat[rid] = 0;
                    void'(issued_reads[rid].pop_front());
                    reads_done++;
                end
            end
        end
    end

    // Write bursts: data sent before, with or after the address
    int writes_done = 0;
    logic [IW-1:0] expected_bid[$];

    // mode 0: address and data together, 1: address first, 2: data first
    task automatic write_burst(logic [IW-1:0] id, logic [AW-1:0] address, int beats,
                               int mode);
        request_t request;
        int aw_target;
        int w_target;
        request.id = id;
        request.addr = address;
        request.beats = beats;
        request.delay = mode == 2 ? beats + 2 : 0;
        aw_target = aw_accepted + 1;
        w_target = w_bursts + 1;
        aw_queue.push_back(request);
        request.delay = mode == 1 ? 3 : 0;
        w_queue.push_back(request);
        while (aw_accepted < aw_target || w_bursts < w_target) @(posedge clk);
    endtask

    logic [IW-1:0] seen_bid[$];
    always @(posedge clk) begin
        if (rst_n) bready <= ($urandom % 100) < 60;
        if (rst_n && bvalid && bready) begin
            seen_bid.push_back(bid);
            writes_done++;
        end
    end

    // ------------------------------------------------------------------------
    // Register side: host tasks on a small register file
    // ------------------------------------------------------------------------
    logic        s_awvalid;
    logic        s_awready;
    logic [15:0] s_awaddr;
    logic [2:0]  s_awprot;
    logic        s_wvalid;
    logic        s_wready;
    logic [31:0] s_wdata;
    logic [3:0]  s_wstrb;
    logic        s_bvalid;
    logic        s_bready;
    logic [1:0]  s_bresp;
    logic        s_arvalid;
    logic        s_arready;
    logic [15:0] s_araddr;
    logic [2:0]  s_arprot;
    logic        s_rvalid;
    logic        s_rready;
    logic [31:0] s_rdata;
    logic [1:0]  s_rresp;

    tb_axil_master u_host (
        .clk           (clk),
        .m_axil_awvalid(s_awvalid),
        .m_axil_awready(s_awready),
        .m_axil_awaddr (s_awaddr),
        .m_axil_awprot (s_awprot),
        .m_axil_wvalid (s_wvalid),
        .m_axil_wready (s_wready),
        .m_axil_wdata  (s_wdata),
        .m_axil_wstrb  (s_wstrb),
        .m_axil_bvalid (s_bvalid),
        .m_axil_bready (s_bready),
        .m_axil_bresp  (s_bresp),
        .m_axil_arvalid(s_arvalid),
        .m_axil_arready(s_arready),
        .m_axil_araddr (s_araddr),
        .m_axil_arprot (s_arprot),
        .m_axil_rvalid (s_rvalid),
        .m_axil_rready (s_rready),
        .m_axil_rdata  (s_rdata),
        .m_axil_rresp  (s_rresp)
    );

    // Register file slave with independent, randomly ready AW and W
    logic [31:0] regs[256];
    logic        aw_held;
    logic [15:0] aw_held_addr;
    logic        w_held;
    logic [31:0] w_held_data;
    logic [3:0]  w_held_strb;
    int          aw_w_order[3];

    always @(posedge clk) begin
        if (!rst_n) begin
            s_awready <= 1'b0;
            s_wready <= 1'b0;
            s_bvalid <= 1'b0;
            s_arready <= 1'b0;
            s_rvalid <= 1'b0;
            aw_held = 1'b0;
            w_held = 1'b0;
        end else begin
            // what the master presents, whatever this slave accepts first
            if (s_awvalid && !s_wvalid && !w_held && !aw_held) aw_w_order[0]++;
            if (s_wvalid && !s_awvalid && !aw_held && !w_held) aw_w_order[1]++;
            if (s_awvalid && s_wvalid && !aw_held && !w_held) aw_w_order[2]++;
            if (s_awvalid && s_awready) begin
                aw_held = 1'b1;
                aw_held_addr = s_awaddr;
            end
            if (s_wvalid && s_wready) begin
                w_held = 1'b1;
                w_held_data = s_wdata;
                w_held_strb = s_wstrb;
            end
            if (s_bvalid && s_bready) s_bvalid <= 1'b0;
            if (aw_held && w_held && !s_bvalid) begin
                for (int b = 0; b < 4; b++)
                    if (w_held_strb[b]) regs[aw_held_addr[9:2]][8*b+:8] = w_held_data[8*b+:8];
                s_bvalid <= 1'b1;
                s_bresp <= aw_held_addr[15] ? 2'b10 : 2'b00;
                aw_held = 1'b0;
                w_held = 1'b0;
            end
            s_awready <= !aw_held && ($urandom % 2);
            s_wready <= !w_held && ($urandom % 2);
            if (s_rvalid && s_rready) s_rvalid <= 1'b0;
            if (s_arvalid && s_arready) begin
                s_rvalid <= 1'b1;
                s_rdata <= regs[s_araddr[9:2]];
                s_rresp <= s_araddr[15] ? 2'b10 : 2'b00;
            end
            s_arready <= !s_rvalid && !(s_arvalid && s_arready) && ($urandom % 2);
        end
    end

    // ------------------------------------------------------------------------
    // Stimulus
    // ------------------------------------------------------------------------
    initial begin
        logic [31:0] value;
        logic [1:0]  resp;
        logic [31:0] model[256];
        int          issued;
        logic [AW-1:0] address;

        repeat (5) @(posedge clk);
        rst_n <= 1'b1;

        // memory contents
        for (int a = 0; a < 65536; a++) u_dram.poke(40'h10_0000_0000 + a, pattern(a));
        u_dram.read_latency = 40;
        u_dram.write_latency = 30;
        u_dram.add_error(40'h10_0000_C000, 40'h10_0000_C0FF, 1'b1, 1'b1, 2'b10);

        // crossing rule as the assertions compute it
        expect_true(!u_dram.crosses_4k(40'h0F00, 8'd7), "8 beats at 0xF00 do not cross");
        expect_true(u_dram.crosses_4k(40'h0F20, 8'd7), "8 beats at 0xF20 cross 4 KB");
        expect_true(!u_dram.crosses_4k(40'h0E00, 8'd15), "16 beats at 0xE00 end at 4 KB");

        // reads: many IDs, several bursts each, some in the error range
        issued = 0;
        for (int n = 0; n < 200; n++) begin
            logic [IW-1:0] id;
            int beats;
            bit error;
            id = IW'($urandom % 8);
            beats = 1 + $urandom % 8;
            error = (n % 23) == 5;
            address = error ? 40'h10_0000_C000 :
                40'h10_0000_0000 + (($urandom % 190) * 256);
            issue_read(id, address, beats, error);
            issued++;
        end
        while (reads_done < issued) @(posedge clk);
        expect_true(order_changes > 20, $sformatf("read data interleaved across IDs only %0d times",
                                                  order_changes));
        expect_true(overtakes > 0, "no read burst overtook an older one of another ID");
        expect_true(min_latency >= 40, $sformatf("read latency %0d below 40", min_latency));

        // writes in each data and address order, then read back
        for (int n = 0; n < 60; n++) begin
            logic [IW-1:0] id;
            id = IW'(n % 4);
            address = (n == 7) ? 40'h10_0000_C000 : 40'h10_0001_0000 + n * 256;
            expected_bid.push_back(id);
            write_burst(id, address, 1 + n % 8, n % 3);
        end
        while (writes_done < 60) @(posedge clk);
        for (int id = 0; id < 4; id++) begin
            logic [IW-1:0] want[$];
            logic [IW-1:0] got[$];
            foreach (expected_bid[i]) if (expected_bid[i] == id) want.push_back(expected_bid[i]);
            foreach (seen_bid[i]) if (seen_bid[i] == id) got.push_back(seen_bid[i]);
            expect_true(want.size() == got.size(), $sformatf("write responses of ID %0d", id));
        end
        for (int n = 0; n < 60; n++) begin
            address = 40'h10_0001_0000 + n * 256;
            if (n == 7) continue;
            for (int b = 0; b < (1 + n % 8) * BYTES; b++) begin
                byte unsigned want;
                want = (b < 16 || b >= BYTES) ? pattern(address + b) ^ 8'hFF : 8'h00;
                if (u_dram.peek(address + b) !== want || !(b < 16 || b >= BYTES) &&
                    u_dram.written(address + b)) begin
                    errors++;
                    $error("write %0d byte %0d: %h, expected %h", n, b, u_dram.peek(address + b),
                           want);
                    break;
                end
            end
            checks++;
        end
        expect_true(u_dram.peek(40'h10_0000_C000) == pattern(16'hC000),
                    "write to the error range left memory unchanged");
        expect_true(u_dram.error_responses == 9 + 1, $sformatf("%0d error responses",
                                                               u_dram.error_responses));

        // buffer bounds: one write inside, one outside, one into padding
        u_dram.writable.push_back('{40'h10_0002_0000, 40'h10_0002_0FFF});
        u_dram.forbidden.push_back('{40'h10_0002_0140, 40'h10_0002_015F});
        write_burst(0, 40'h10_0002_0000, 8, 0);
        write_burst(0, 40'h10_0003_0000, 1, 0);
        write_burst(0, 40'h10_0002_0100, 4, 0);
        while (writes_done < 63) @(posedge clk);
        expect_true(u_dram.region_errors == 2, $sformatf("%0d region hits, expected 2",
                                                         u_dram.region_errors));
        u_dram.writable.delete();
        u_dram.forbidden.delete();

        // register host: each address and data order, with back-pressure
        for (int order = 1; order <= 3; order++) begin
            u_host.order = order;
            for (int n = 0; n < 40; n++) begin
                logic [15:0] reg_addr;
                logic [31:0] data;
                reg_addr = 16'($urandom % 256) << 2;
                data = $urandom;
                u_host.write(reg_addr, data, 4'hF, resp);
                model[reg_addr[9:2]] = data;
                expect_true(resp === 2'b00, "register write response");
                u_host.read(reg_addr, value, resp);
                expect_true(value === data && resp === 2'b00,
                            $sformatf("register %h read back %h, wrote %h", reg_addr, value,
                                      data));
            end
        end
        expect_true(aw_w_order[0] > 0 && aw_w_order[1] > 0 && aw_w_order[2] > 0,
                    $sformatf("address first %0d, data first %0d, together %0d",
                              aw_w_order[0], aw_w_order[1], aw_w_order[2]));
        u_host.write(16'h8000, 32'h1, 4'hF, resp);
        expect_true(resp === 2'b10, "error response passed back to the write task");
        u_host.read(16'h8000, value, resp);
        expect_true(resp === 2'b10, "error response passed back to the read task");
        expect_true(u_host.timeouts == 0, "no register access timed out");
        expect_true(u_dram.protocol_errors == 0, "no write protocol errors");

        if (errors == 0) $display("TEST PASSED checks=%0d", checks);
        else $fatal(1, "TEST FAILED errors=%0d", errors);
        $finish;
    end

endmodule
