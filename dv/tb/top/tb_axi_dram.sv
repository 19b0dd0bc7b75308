// ============================================================================
// tb_axi_dram.sv : AXI4 DRAM slave model with latency and errors
// ============================================================================
module tb_axi_dram #(
    parameter int DW = 256,
    parameter int IW = 6,
    parameter int AW = 40
) (
    input  logic              clk,
    input  logic              rst_n,

    input  logic              s_axi_awvalid,
    output logic              s_axi_awready,
    input  logic [IW-1:0]     s_axi_awid,
    input  logic [AW-1:0]     s_axi_awaddr,
    input  logic [7:0]        s_axi_awlen,
    input  logic [2:0]        s_axi_awsize,
    input  logic [1:0]        s_axi_awburst,
    input  logic              s_axi_wvalid,
    output logic              s_axi_wready,
    input  logic [DW-1:0]     s_axi_wdata,
    input  logic [DW/8-1:0]   s_axi_wstrb,
    input  logic              s_axi_wlast,
    output logic              s_axi_bvalid,
    input  logic              s_axi_bready,
    output logic [IW-1:0]     s_axi_bid,
    output logic [1:0]        s_axi_bresp,
    input  logic              s_axi_arvalid,
    output logic              s_axi_arready,
    input  logic [IW-1:0]     s_axi_arid,
    input  logic [AW-1:0]     s_axi_araddr,
    input  logic [7:0]        s_axi_arlen,
    input  logic [2:0]        s_axi_arsize,
    input  logic [1:0]        s_axi_arburst,
    output logic              s_axi_rvalid,
    input  logic              s_axi_rready,
    output logic [IW-1:0]     s_axi_rid,
    output logic [DW-1:0]     s_axi_rdata,
    output logic [1:0]        s_axi_rresp,
    output logic              s_axi_rlast
);

    localparam int BYTES = DW / 8;
    localparam int SIZE_LOG2 = $clog2(BYTES);
    localparam logic [1:0] BURST_INCR = 2'b01;

    // ------------------------------------------------------------------------
    // Settings, changed by the testbench at run time
    // ------------------------------------------------------------------------
    int unsigned read_latency  = 200;
    int unsigned write_latency = 200;
    int unsigned ready_pct     = 80;
    int unsigned data_pct      = 90;
    int unsigned max_reads     = 64;
    int unsigned max_writes    = 64;
    bit          reorder       = 1'b1;
    bit          trace         = 1'b0;
    byte unsigned fill         = 8'h00;

    // A range answers with resp on the bursts that touch it, each with the
    // given chance, until it has answered count of them (0 for no limit).
    // The data of an errored write is never stored.
    typedef struct {
        logic [AW-1:0] low;
        logic [AW-1:0] high;
        bit            on_read;
        bit            on_write;
        logic [1:0]    resp;
        int unsigned   percent;
        int unsigned   count;
        int unsigned   hits;
    } error_range_t;
    error_range_t error_ranges[$];

    // ------------------------------------------------------------------------
    // Memory and counters
    // ------------------------------------------------------------------------
    byte unsigned mem[logic [AW-1:0]];
    bit           stored[logic [AW-1:0]];

    longint unsigned read_bursts = 0;
    longint unsigned write_bursts = 0;
    longint unsigned read_beats = 0;
    longint unsigned write_beats = 0;
    longint unsigned error_responses = 0;
    longint unsigned ref_read_beats = 0;   // beats to the L2 and reference fetch IDs
    longint unsigned l2_read_bursts = 0;
    int unsigned     protocol_errors = 0;
    int unsigned     region_errors = 0;
    int unsigned     unknown_writes = 0;

    // Writable ranges and ranges that must never be written, when given. Hits
    // are counted here and failed by the testbench at its end.
    typedef struct {
        logic [AW-1:0] low;
        logic [AW-1:0] high;
    } range_t;
    range_t writable[$];
    range_t forbidden[$];
    range_t readable[$];

    function automatic void check_read(logic [AW-1:0] address, int beats);
        logic [AW-1:0] last;
        bit contained;
        if (readable.size() == 0) return;
        last = address + beats * BYTES - 1;
        contained = 1'b0;
        foreach (readable[i])
            if (address >= readable[i].low && last <= readable[i].high) contained = 1'b1;
        if (!contained) begin
            region_errors++;
            if (region_errors <= 8)
                $display("dram: read at %h, %0d beats, outside every readable range", address,
                         beats);
        end
    endfunction

    function automatic void check_write(logic [AW-1:0] address, logic [DW/8-1:0] strobe);
        bit contained;
        logic [AW-1:0] last;
        if (writable.size() == 0 || strobe == '0) return;
        last = address + BYTES - 1;
        contained = 1'b0;
        foreach (writable[i])
            if (address >= writable[i].low && last <= writable[i].high) contained = 1'b1;
        if (!contained) begin
            region_errors++;
            if (region_errors <= 8) $display("dram: write at %h outside every buffer", address);
        end
        foreach (forbidden[i]) begin
            for (int b = 0; b < BYTES; b++) begin
                if (strobe[b] && address + b >= forbidden[i].low &&
                    address + b <= forbidden[i].high) begin
                    region_errors++;
                    if (region_errors <= 8)
                        $display("dram: write to padding at %h", address + b);
                    break;
                end
            end
        end
    endfunction

    function automatic byte unsigned peek(logic [AW-1:0] address);
        if (mem.exists(address)) return mem[address];
        return fill;
    endfunction

    function automatic void poke(logic [AW-1:0] address, byte unsigned value);
        mem[address] = value;
    endfunction

    // true once the design has written the byte
    function automatic bit written(logic [AW-1:0] address);
        return stored.exists(address);
    endfunction

    function automatic logic [31:0] peek32(logic [AW-1:0] address);
        return {peek(address + 3), peek(address + 2), peek(address + 1), peek(address)};
    endfunction

    function automatic void add_error(logic [AW-1:0] low, logic [AW-1:0] high, bit on_read,
                                      bit on_write, logic [1:0] resp);
        add_error_limited(low, high, on_read, on_write, resp, 100, 0);
    endfunction

    function automatic void add_error_limited(logic [AW-1:0] low, logic [AW-1:0] high,
                                              bit on_read, bit on_write, logic [1:0] resp,
                                              int unsigned percent, int unsigned count);
        error_range_t range;
        range.low = low;
        range.high = high;
        range.on_read = on_read;
        range.on_write = on_write;
        range.resp = resp;
        range.percent = percent;
        range.count = count;
        range.hits = 0;
        error_ranges.push_back(range);
    endfunction

    function automatic void clear_errors();
        error_ranges.delete();
    endfunction

    function automatic logic [1:0] error_of(logic [AW-1:0] address, int beats, bit is_write);
        logic [AW-1:0] last;
        last = address + beats * BYTES - 1;
        foreach (error_ranges[i]) begin
            if ((is_write ? error_ranges[i].on_write : error_ranges[i].on_read) &&
                address <= error_ranges[i].high && last >= error_ranges[i].low &&
                (error_ranges[i].count == 0 || error_ranges[i].hits < error_ranges[i].count) &&
                (error_ranges[i].percent >= 100 || chance(error_ranges[i].percent))) begin
                error_ranges[i].hits++;
                if (trace) $display("dram: %s error %0d on %h", is_write ? "write" : "read",
                                    error_ranges[i].resp, address);
                return error_ranges[i].resp;
            end
        end
        return 2'b00;
    endfunction

    function automatic bit chance(int unsigned percent);
        return ($urandom % 100) < percent;
    endfunction

    // ------------------------------------------------------------------------
    // Read channel
    // ------------------------------------------------------------------------
    typedef struct {
        logic [IW-1:0] id;
        logic [AW-1:0] addr;
        int            beats;
        longint        due;
        logic [1:0]    resp;
    } burst_t;

    burst_t reads[$];
    burst_t responses[$];
    burst_t read_active;
    bit     read_busy;
    int     read_beat;
    longint now;

    // Pick the oldest burst of each ID that is due, then one of those at random
    // when reordering is on, so IDs overtake each other but never themselves.
    function automatic int pick(bit from_responses);
        int candidates[$];
        bit seen[logic [IW-1:0]];
        burst_t queue[$];
        // cleared by hand because one simulator keeps locals of automatic functions
        candidates.delete();
        seen.delete();
        queue = from_responses ? responses : reads;
        foreach (queue[i]) begin
            if (!seen.exists(queue[i].id)) begin
                seen[queue[i].id] = 1'b1;
                if (queue[i].due <= now) candidates.push_back(i);
            end
        end
        if (candidates.size() == 0) return -1;
        if (!reorder) return candidates[0];
        return candidates[$urandom % candidates.size()];
    endfunction

    function automatic logic [DW-1:0] read_word(logic [AW-1:0] address);
        logic [DW-1:0] word;
        for (int b = 0; b < BYTES; b++) word[8*b+:8] = peek(address + b);
        return word;
    endfunction

    always @(posedge clk) begin
        if (!rst_n) begin
            reads.delete();
            read_busy = 1'b0;
            s_axi_arready <= 1'b0;
            s_axi_rvalid <= 1'b0;
            s_axi_rlast <= 1'b0;
            s_axi_rid <= '0;
            s_axi_rresp <= 2'b00;
            s_axi_rdata <= '0;
            read_beat = 0;
        end else begin
            // address accepted
            if (s_axi_arvalid && s_axi_arready) begin
                burst_t burst;
                burst.id = s_axi_arid;
                burst.addr = s_axi_araddr;
                burst.beats = int'(s_axi_arlen) + 1;
                burst.due = now + read_latency;
                burst.resp = error_of(s_axi_araddr, burst.beats, 1'b0);
                check_read(s_axi_araddr, burst.beats);
                if (trace) $display("[%0d] dram: read  id %h addr %h beats %0d", now, burst.id,
                                    burst.addr, burst.beats);
                reads.push_back(burst);
                read_bursts++;
                if (s_axi_arid[IW-1:2] == 4'd11) l2_read_bursts++;
            end
            s_axi_arready <= (reads.size() < max_reads) && chance(ready_pct);

            // data beat accepted
            if (s_axi_rvalid && s_axi_rready) begin
                read_beats++;
                if (s_axi_rid[IW-1:2] >= 4'd9 && s_axi_rid[IW-1:2] <= 4'd11) ref_read_beats++;
                s_axi_rvalid <= 1'b0;
            end

            // next beat
            if (!s_axi_rvalid || s_axi_rready) begin
                if (!read_busy) begin
                    int index;
                    index = pick(1'b0);
                    if (index >= 0) begin
                        read_active = reads[index];
                        reads.delete(index);
                        read_busy = 1'b1;
                        read_beat = 0;
                        if (read_active.resp != 2'b00) error_responses++;
                    end
                end
                if (read_busy && chance(data_pct)) begin
                    s_axi_rvalid <= 1'b1;
                    s_axi_rid <= read_active.id;
                    s_axi_rresp <= read_active.resp;
                    s_axi_rdata <= read_active.resp == 2'b00 ?
                        read_word(read_active.addr + read_beat * BYTES) : '0;
                    s_axi_rlast <= read_beat == read_active.beats - 1;
                    read_beat++;
                    if (read_beat == read_active.beats) read_busy = 1'b0;
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Write channels
    // ------------------------------------------------------------------------
    typedef struct {
        logic [DW-1:0]   data;
        logic [DW/8-1:0] strb;
        logic            last;
    } beat_t;

    burst_t writes[$];
    beat_t  beats[$];

    always @(posedge clk) begin
        if (!rst_n) begin
            writes.delete();
            beats.delete();
            responses.delete();
            s_axi_awready <= 1'b0;
            s_axi_wready <= 1'b0;
            s_axi_bvalid <= 1'b0;
            s_axi_bid <= '0;
            s_axi_bresp <= 2'b00;
        end else begin
            if (s_axi_awvalid && s_axi_awready) begin
                burst_t burst;
                burst.id = s_axi_awid;
                burst.addr = s_axi_awaddr;
                burst.beats = int'(s_axi_awlen) + 1;
                burst.due = 0;
                burst.resp = error_of(s_axi_awaddr, burst.beats, 1'b1);
                if (trace) $display("[%0d] dram: write id %h addr %h beats %0d", now, burst.id,
                                    burst.addr, burst.beats);
                writes.push_back(burst);
                write_bursts++;
            end
            if (s_axi_wvalid && s_axi_wready) begin
                beat_t beat;
                beat.data = s_axi_wdata;
                beat.strb = s_axi_wstrb;
                beat.last = s_axi_wlast;
                beats.push_back(beat);
                write_beats++;
            end
            s_axi_awready <= (writes.size() < max_writes) && chance(ready_pct);
            s_axi_wready <= (beats.size() < 4 * max_writes) && chance(ready_pct);

            // apply a burst once its address and all its beats are in
            if (writes.size() > 0 && beats.size() >= writes[0].beats) begin
                burst_t burst;
                burst = writes.pop_front();
                for (int n = 0; n < burst.beats; n++) begin
                    beat_t beat;
                    beat = beats.pop_front();
                    if (beat.last != (n == burst.beats - 1)) begin
                        protocol_errors++;
                        $error("dram: wlast %0d on beat %0d of a %0d-beat burst at %h",
                               beat.last, n, burst.beats, burst.addr);
                    end
                    check_write(burst.addr + n * BYTES, beat.strb);
                    for (int b = 0; b < BYTES; b++) begin
                        if (beat.strb[b] && $isunknown(beat.data[8*b+:8])) begin
                            unknown_writes++;
                            if (unknown_writes <= 8)
                                $display("dram: unknown write data at %h",
                                         burst.addr + n * BYTES + b);
                            break;
                        end
                    end
                    if (trace) $display("[%0d] dram: data  addr %h strb %h data %h", now,
                                        burst.addr + n * BYTES, beat.strb, beat.data);
                    if (burst.resp == 2'b00) begin
                        for (int b = 0; b < BYTES; b++)
                            if (beat.strb[b]) begin
                                mem[burst.addr + n * BYTES + b] = beat.data[8*b+:8];
                                stored[burst.addr + n * BYTES + b] = 1'b1;
                            end
                    end
                end
                burst.due = now + write_latency;
                if (burst.resp != 2'b00) error_responses++;
                responses.push_back(burst);
            end

            // write responses
            if (s_axi_bvalid && s_axi_bready) s_axi_bvalid <= 1'b0;
            if (!s_axi_bvalid || s_axi_bready) begin
                int index;
                index = chance(data_pct) ? pick(1'b1) : -1;
                if (index >= 0) begin
                    s_axi_bvalid <= 1'b1;
                    s_axi_bid <= responses[index].id;
                    s_axi_bresp <= responses[index].resp;
                    responses.delete(index);
                end
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) now <= 0;
        else now <= now + 1;
    end

    // ------------------------------------------------------------------------
    // Protocol checks
    // ------------------------------------------------------------------------
    function automatic bit crosses_4k(logic [AW-1:0] address, logic [7:0] len);
        return ({20'd0, address[11:0]} + (int'(len) + 1) * BYTES) > 4096;
    endfunction

    ar_4k :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_axi_arvalid |-> !crosses_4k(s_axi_araddr, s_axi_arlen))
    else $error("dram: read burst at %h, len %0d crosses 4 KB",
                $sampled(s_axi_araddr), $sampled(s_axi_arlen));

    aw_4k :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_axi_awvalid |-> !crosses_4k(s_axi_awaddr, s_axi_awlen))
    else $error("dram: write burst at %h, len %0d crosses 4 KB",
                $sampled(s_axi_awaddr), $sampled(s_axi_awlen));

    // every burst of the block stays inside one 256-byte aligned block
    function automatic bit leaves_block(logic [AW-1:0] address, logic [7:0] len);
        return ({24'd0, address[7:0]} + (int'(len) + 1) * BYTES) > 256;
    endfunction

    ar_block :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_axi_arvalid |-> !leaves_block(s_axi_araddr, s_axi_arlen))
    else $error("dram: read burst at %h, len %0d leaves its 256-byte block", $sampled(s_axi_araddr),
                $sampled(s_axi_arlen));

    aw_block :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_axi_awvalid |-> !leaves_block(s_axi_awaddr, s_axi_awlen))
    else $error("dram: write burst at %h, len %0d leaves its 256-byte block",
                $sampled(s_axi_awaddr),
                $sampled(s_axi_awlen));

    ar_len :
    assert property (@(posedge clk) disable iff (!rst_n) s_axi_arvalid |-> s_axi_arlen <= 8'd15)
    else $error("dram: read burst length %0d over 16 beats", $sampled(s_axi_arlen) + 1);

    aw_len :
    assert property (@(posedge clk) disable iff (!rst_n) s_axi_awvalid |-> s_axi_awlen <= 8'd15)
    else $error("dram: write burst length %0d over 16 beats", $sampled(s_axi_awlen) + 1);

    ar_form :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_axi_arvalid |-> s_axi_arburst == BURST_INCR && s_axi_arsize == SIZE_LOG2 &&
            s_axi_araddr[SIZE_LOG2-1:0] == '0)
    else $error("dram: read burst type, size or alignment wrong at %h", $sampled(s_axi_araddr));

    aw_form :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_axi_awvalid |-> s_axi_awburst == BURST_INCR && s_axi_awsize == SIZE_LOG2 &&
            s_axi_awaddr[SIZE_LOG2-1:0] == '0)
    else $error("dram: write burst type, size or alignment wrong at %h", $sampled(s_axi_awaddr));

    ar_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(s_axi_araddr) &&
            $stable(s_axi_arlen) && $stable(s_axi_arid))
    else $error("dram: read address changed or dropped before ready");

    aw_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid && $stable(s_axi_awaddr) &&
            $stable(s_axi_awlen) && $stable(s_axi_awid))
    else $error("dram: write address changed or dropped before ready");

    w_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(s_axi_wdata) &&
            $stable(s_axi_wstrb) && $stable(s_axi_wlast))
    else $error("dram: write data changed or dropped before ready");

    valid_known :
    assert property (@(posedge clk) disable iff (!rst_n)
        !$isunknown({s_axi_arvalid, s_axi_awvalid, s_axi_wvalid, s_axi_rready, s_axi_bready}))
    else $error("dram: unknown valid or ready from the master");

endmodule
