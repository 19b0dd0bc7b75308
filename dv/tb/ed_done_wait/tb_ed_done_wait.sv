// ============================================================================
// tb_ed_done_wait.sv : entropy decoder done held by its consumer
// ============================================================================
`include "lv_defs.vh"

module tb_ed_done_wait;
    localparam int DW = `LV_MEM_DW;
    localparam int BEAT_BYTES = DW / 8;
    localparam int LATENCY = 24;
    localparam logic [`LV_ADDR_W-1:0] RING_BASE = 40'h00_4000_0000;
    localparam int RING_LOG2 = 16;
    localparam longint MAX_CYCLES = 2000000;
    // Done held for this many times the first picture's counted cycles
    localparam int HOLD_FACTOR = 4;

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
    // Unit under test
    // ------------------------------------------------------------------------
    logic                           s_start_valid = 1'b0;
    logic                           s_start_ready;
    logic [          `LV_TAG_W-1:0] s_start_tag = '0;
    logic [                   31:0] s_start_wd_limit = '0;
    logic                           desc_wr_en = 1'b0;
    logic [ `LV_ED_DESC_BEAT_W-1:0] desc_wr_beat = '0;
    logic [                 DW-1:0] desc_wr_data = '0;
    logic                           started_valid;
    logic [          `LV_TAG_W-1:0] started_tag;
    logic [          `LV_POS_W-1:0] started_pos;
    logic                           m_done_valid;
    logic                           m_done_ready = 1'b0;
    logic [          `LV_TAG_W-1:0] m_done_tag;
    logic [        `LV_FLAGS_W-1:0] m_done_flags;
    logic [       `LV_MBADDR_W-1:0] m_done_mbs;
    logic [          `LV_CYC_W-1:0] m_done_cycles;
    logic                           m_done_timeout;
    logic [          `LV_POS_W-1:0] ring_ack_pos;
    logic [                    1:0] bins_count;

    logic                           bs_arvalid;
    logic                           bs_arready;
    logic [         `LV_ADDR_W-1:0] bs_araddr;
    logic [      `LV_MEM_LEN_W-1:0] bs_arlen;
    logic [      `LV_MEM_LID_W-1:0] bs_arid;
    logic                           bs_rvalid = 1'b0;
    logic                           bs_rready;
    logic                           bs_rlast = 1'b0;
    logic [                 DW-1:0] bs_rdata = '0;
    logic [      `LV_MEM_LID_W-1:0] bs_rid = '0;

    logic                           rec_awvalid;
    logic                           rec_awready;
    logic [         `LV_ADDR_W-1:0] rec_awaddr;
    logic [      `LV_MEM_LEN_W-1:0] rec_awlen;
    logic [      `LV_MEM_LID_W-1:0] rec_awid;
    logic                           rec_wvalid;
    logic                           rec_wready;
    logic                           rec_wlast;
    logic [                 DW-1:0] rec_wdata;
    logic [               DW/8-1:0] rec_wstrb;
    logic                           rec_bvalid = 1'b0;
    logic                           rec_bready;
    logic [      `LV_MEM_LID_W-1:0] rec_bid = '0;

    lv_ed u_dut (
        .clk             (clk),
        .rst_n           (rst_n),
        .s_start_valid   (s_start_valid),
        .s_start_ready   (s_start_ready),
        .s_start_tag     (s_start_tag),
        .s_start_wd_limit(s_start_wd_limit),
        .desc_wr_en      (desc_wr_en),
        .desc_wr_beat    (desc_wr_beat),
        .desc_wr_data    (desc_wr_data),
        .started_valid   (started_valid),
        .started_tag     (started_tag),
        .started_pos     (started_pos),
        .m_done_valid    (m_done_valid),
        .m_done_ready    (m_done_ready),
        .m_done_tag      (m_done_tag),
        .m_done_flags    (m_done_flags),
        .m_done_mbs      (m_done_mbs),
        .m_done_cycles   (m_done_cycles),
        .m_done_timeout  (m_done_timeout),
        .ring_base       (RING_BASE),
        .ring_size_log2  (5'(RING_LOG2)),
        .ring_release_pos(ring_ack_pos),
        .ring_ack_pos    (ring_ack_pos),
        .bins_count      (bins_count),
        .m_bs_arvalid    (bs_arvalid),
        .m_bs_arready    (bs_arready),
        .m_bs_araddr     (bs_araddr),
        .m_bs_arlen      (bs_arlen),
        .m_bs_arid       (bs_arid),
        .m_bs_rvalid     (bs_rvalid),
        .m_bs_rready     (bs_rready),
        .m_bs_rlast      (bs_rlast),
        .m_bs_rdata      (bs_rdata),
        .m_bs_rresp      (`LV_RESP_OKAY),
        .m_bs_rid        (bs_rid),
        .m_rec_awvalid   (rec_awvalid),
        .m_rec_awready   (rec_awready),
        .m_rec_awaddr    (rec_awaddr),
        .m_rec_awlen     (rec_awlen),
        .m_rec_awid      (rec_awid),
        .m_rec_wvalid    (rec_wvalid),
        .m_rec_wready    (rec_wready),
        .m_rec_wlast     (rec_wlast),
        .m_rec_wdata     (rec_wdata),
        .m_rec_wstrb     (rec_wstrb),
        .m_rec_bvalid    (rec_bvalid),
        .m_rec_bready    (rec_bready),
        .m_rec_bresp     (`LV_RESP_OKAY),
        .m_rec_bid       (rec_bid)
    );

    // ------------------------------------------------------------------------
    // Bitstream memory: bursts answered in order after a fixed latency
    // ------------------------------------------------------------------------
    logic [DW-1:0] memory[longint];

    typedef struct {
        longint                   addr;
        int                       beats;
        logic [`LV_MEM_LID_W-1:0] id;
        longint                   due;
    } burst_t;
    burst_t reads[$];
    int     read_beat = 0;
    longint bs_bursts = 0;

    assign bs_arready = rst_n;

    always @(posedge clk) begin
        if (!rst_n) begin
            reads.delete();
            read_beat = 0;
            bs_rvalid <= 1'b0;
        end else begin
            if (bs_arvalid && bs_arready) begin
                reads.push_back('{longint'(bs_araddr), int'(bs_arlen) + 1, bs_arid,
                                  cycles + LATENCY});
                bs_bursts++;
            end
            if (bs_rvalid && bs_rready) begin
                read_beat++;
                if (read_beat == reads[0].beats) begin
                    void'(reads.pop_front());
                    read_beat = 0;
                end
            end
            if (reads.size() != 0 && reads[0].due <= cycles) begin
                longint address;
                address = reads[0].addr + longint'(read_beat) * BEAT_BYTES;
                bs_rvalid <= 1'b1;
                bs_rid <= reads[0].id;
                bs_rlast <= read_beat == reads[0].beats - 1;
                bs_rdata <= memory.exists(address) ? memory[address] : '0;
            end else begin
                bs_rvalid <= 1'b0;
                bs_rlast <= 1'b0;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Record ring: bursts answered once address and last beat are in
    // ------------------------------------------------------------------------
    logic [`LV_MEM_LID_W-1:0] open_ids[$];
    logic [`LV_MEM_LID_W-1:0] answer_ids[$];
    int                       bursts_closed = 0;
    longint                   rec_beats = 0;
    longint                   rec_bursts = 0;

    assign rec_awready = rst_n;
    assign rec_wready = rst_n;

    // The response is registered, because a simulator need not wake a
    // continuous assignment on a change inside a queue
    always @(posedge clk) begin
        if (!rst_n) begin
            open_ids.delete();
            answer_ids.delete();
            bursts_closed = 0;
            rec_bvalid <= 1'b0;
        end else begin
            if (rec_bvalid && rec_bready) void'(answer_ids.pop_front());
            if (rec_awvalid && rec_awready) begin
                open_ids.push_back(rec_awid);
                rec_bursts++;
            end
            if (rec_wvalid && rec_wready) begin
                rec_beats++;
                if (rec_wlast) bursts_closed++;
            end
            while (open_ids.size() != 0 && bursts_closed > 0) begin
                answer_ids.push_back(open_ids.pop_front());
                bursts_closed--;
            end
            rec_bvalid <= answer_ids.size() != 0;
            rec_bid <= answer_ids.size() != 0 ? answer_ids[0] : '0;
        end
    end

    // ------------------------------------------------------------------------
    // Inputs from the prep script
    // ------------------------------------------------------------------------
    typedef struct {
        string         name;
        int            mbs;
        logic [DW-1:0] beats[$];
    } picture_t;
    picture_t pictures[$];

    task automatic load(string out_dir);
        int           fd;
        longint       address;
        logic [DW-1:0] word;
        picture_t     pic;
        int           count;
        fd = $fopen({out_dir, "/mem.hex"}, "r");
        if (fd == 0) $fatal(1, "no mem.hex in %s", out_dir);
        while ($fscanf(fd, "%h %h", address, word) == 2) memory[address] = word;
        $fclose(fd);
        fd = $fopen({out_dir, "/pictures.txt"}, "r");
        if (fd == 0) $fatal(1, "no pictures.txt in %s", out_dir);
        while ($fscanf(fd, "%s %d %d", pic.name, pic.mbs, count) == 3) begin
            pic.beats.delete();
            repeat (count) begin
                void'($fscanf(fd, "%h", word));
                pic.beats.push_back(word);
            end
            pictures.push_back(pic);
        end
        $fclose(fd);
    endtask

    // ------------------------------------------------------------------------
    // One picture
    // ------------------------------------------------------------------------
    typedef struct {
        logic [`LV_FLAGS_W-1:0]  flags;
        logic [`LV_MBADDR_W-1:0] mbs;
        logic [`LV_CYC_W-1:0]    cycles;
        logic [`LV_POS_W-1:0]    ring_bytes;
    } result_t;

    int started_pulses = 0;
    always @(posedge clk) if (rst_n && started_valid) started_pulses++;

    // The done is held for hold cycles after it is offered. While it waits
    // the picture is over, so its payload, ring position and both memory
    // ports must stay still, and the watchdog must not fire, because the ED
    // counts cycles only up to its end-of-picture record (interface
    // specification, section 9.3).
    task automatic picture(int number, logic [`LV_TAG_W-1:0] tag, logic [31:0] budget, int hold,
                           output result_t result);
        picture_t               pic;
        longint                 start_cycle;
        longint                 offer_cycle;
        logic [`LV_POS_W-1:0]   start_pos;
        int                     pulses;
        longint                 bs_before;
        longint                 rec_before;
        logic [`LV_TAG_W-1:0]   done_tag;
        logic [`LV_FLAGS_W-1:0] flags;
        logic [`LV_MBADDR_W-1:0] mbs;
        logic [`LV_CYC_W-1:0]   counted;
        logic [`LV_POS_W-1:0]   ack;
        int                     moved;
        string                  which;

        pic = pictures[number];
        which = $sformatf("picture %0d (%s, tag %0d, hold %0d)", number, pic.name, tag, hold);
        start_pos = ring_ack_pos;
        pulses = started_pulses;

        // Descriptor copy while idle, then the start
        while (!s_start_ready) @(posedge clk);
        foreach (pic.beats[b]) begin
            desc_wr_en <= 1'b1;
            desc_wr_beat <= `LV_ED_DESC_BEAT_W'(b);
            desc_wr_data <= pic.beats[b];
            @(posedge clk);
        end
        desc_wr_en <= 1'b0;
        s_start_valid <= 1'b1;
        s_start_tag <= tag;
        s_start_wd_limit <= budget;
        @(posedge clk);
        while (!s_start_ready) @(posedge clk);
        s_start_valid <= 1'b0;
        start_cycle = cycles;

        while (!m_done_valid) @(posedge clk);
        offer_cycle = cycles;
        done_tag = m_done_tag;
        flags = m_done_flags;
        mbs = m_done_mbs;
        counted = m_done_cycles;
        ack = ring_ack_pos;
        bs_before = bs_bursts;
        rec_before = rec_bursts;
        moved = 0;
        $display("[%0d] %s: done offered %0d cycles after its start, %0d counted, flags %04x, %0d MBs",
                 cycles, which, offer_cycle - start_cycle, counted, flags, mbs);

        repeat (hold) begin
            @(posedge clk);
            if (!m_done_valid || m_done_tag !== tag || m_done_flags !== flags ||
                m_done_mbs !== mbs || m_done_cycles !== counted || m_done_timeout ||
                ring_ack_pos !== ack || bs_bursts != bs_before || rec_bursts != rec_before ||
                started_valid)
                moved++;
        end
        check(moved == 0, $sformatf("%s: %0d cycles of the wait saw the done or a port move",
                                    which, moved));

        m_done_ready <= 1'b1;
        @(posedge clk);
        m_done_ready <= 1'b0;
        @(posedge clk);
        check(!m_done_valid, $sformatf("%s: done offered again after it was taken", which));

        check(done_tag === tag, $sformatf("%s: done tag %0d", which, done_tag));
        check(flags == '0, $sformatf("%s: flags %04x on an intact picture", which, flags));
        check(mbs == `LV_MBADDR_W'(pic.mbs), $sformatf("%s: %0d MBs, %0d expected", which, mbs,
                                                     pic.mbs));
        check(longint'(counted) <= offer_cycle - start_cycle,
              $sformatf("%s: %0d counted cycles in %0d from start to done", which, counted,
                        offer_cycle - start_cycle));
        check(started_pulses == pulses + 1, $sformatf("%s: %0d started pulses", which,
                                                      started_pulses - pulses));
        check(ack != start_pos, $sformatf("%s: no record acknowledged", which));
        result = '{flags, mbs, counted, ack - start_pos};
    endtask

    // ------------------------------------------------------------------------
    // Sequence
    // ------------------------------------------------------------------------
    initial begin
        string   out_dir;
        result_t first;
        result_t held;
        result_t other;
        logic [31:0] budget;

        if (!$value$plusargs("out_dir=%s", out_dir)) out_dir = ".";
        load(out_dir);
        if (pictures.size() != 3) $fatal(1, "%0d pictures in pictures.txt, 3 expected",
                                         pictures.size());
        repeat (8) @(posedge clk);
        rst_n <= 1'b1;
        repeat (4) @(posedge clk);

        // Done taken at once, then the same picture with its done held far
        // past a budget that only twice its counted cycles leave, then
        // another picture after the held one
        picture(0, 4'd3, 32'hFFFF_FFFF, 0, first);
        budget = 2 * first.cycles + 64;
        picture(1, 4'd9, budget, HOLD_FACTOR * int'(budget), held);
        check(held.ring_bytes == first.ring_bytes,
              $sformatf("held picture wrote %0d ring bytes, %0d when taken at once",
                        held.ring_bytes, first.ring_bytes));
        picture(2, 4'd12, 32'hFFFF_FFFF, 300, other);

        repeat (32) @(posedge clk);
        check(!m_done_valid && s_start_ready, "decoder not idle at the end");
        $display("%0d bitstream bursts, %0d record bursts of %0d beats", bs_bursts, rec_bursts,
                 rec_beats);
        if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
        else begin
            $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
            $fatal(1, "test failed");
        end
        $finish;
    end

endmodule
