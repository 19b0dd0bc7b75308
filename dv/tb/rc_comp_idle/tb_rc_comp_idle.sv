// ============================================================================
// tb_rc_comp_idle.sv : compressor idle while segments are pending
// ============================================================================
`timescale 1ns / 1ps
`include "lv_defs.vh"

module tb_rc_comp_idle;
    localparam WIDTH_MBS = 4;
    localparam HOLD_CYCLES = 200;
    localparam LIMIT = 2000;

    reg clk = 1'b0;
    always #1 clk = ~clk;

    reg                         rst_n;
    reg                         start;
    reg                         flush;
    reg                         s_tile_valid;
    wire                        s_tile_ready;
    reg  [`LV_TILE_BEAT_W-1:0]  s_tile_data;
    reg                         s_tile_plane;
    reg  [      `LV_MBX_W-1:0]  s_tile_x;
    reg  [     `LV_TROW_W-1:0]  s_tile_row;
    reg                         s_tile_half;
    wire                        idle;
    wire                        axi_error;
    wire                        done_valid;
    wire                        done_plane;
    wire [     `LV_TROW_W-1:0]  done_row;
    wire [                2:0]  done_tiles;
    wire                        m_rc_awvalid;
    wire [      `LV_ADDR_W-1:0] m_rc_awaddr;
    wire [   `LV_MEM_LEN_W-1:0] m_rc_awlen;
    wire [   `LV_MEM_LID_W-1:0] m_rc_awid;
    wire                        m_rc_wvalid;
    wire [      `LV_MEM_DW-1:0] m_rc_wdata;
    wire [      `LV_MEM_SW-1:0] m_rc_wstrb;
    wire                        m_rc_wlast;
    wire                        m_rc_bvalid;
    wire                        m_rc_bready;

    lv_rc_comp u_dut (
        .clk                 (clk),
        .rst_n               (rst_n),
        .start               (start),
        .base                (40'h00_0010_0000),
        .width_mbs           (WIDTH_MBS[`LV_MBX_W-1:0]),
        .height_mbs          (9'd2),
        .tile_pitch          (16'd1024),
        .header_pitch        (12'd64),
        .comp_luma_offset    (32'h0000_4000),
        .comp_chroma_offset  (32'h0000_8000),
        .header_luma_offset  (32'h0000_C000),
        .header_chroma_offset(32'h0000_D000),
        .flush               (flush),
        .idle                (idle),
        .axi_error           (axi_error),
        .s_tile_valid        (s_tile_valid),
        .s_tile_ready        (s_tile_ready),
        .s_tile_data         (s_tile_data),
        .s_tile_plane        (s_tile_plane),
        .s_tile_x            (s_tile_x),
        .s_tile_row          (s_tile_row),
        .s_tile_half         (s_tile_half),
        .done_valid          (done_valid),
        .done_plane          (done_plane),
        .done_row            (done_row),
        .done_tiles          (done_tiles),
        .m_rc_awvalid        (m_rc_awvalid),
        .m_rc_awready        (1'b1),
        .m_rc_awaddr         (m_rc_awaddr),
        .m_rc_awlen          (m_rc_awlen),
        .m_rc_awid           (m_rc_awid),
        .m_rc_wvalid         (m_rc_wvalid),
        .m_rc_wready         (1'b1),
        .m_rc_wdata          (m_rc_wdata),
        .m_rc_wstrb          (m_rc_wstrb),
        .m_rc_wlast          (m_rc_wlast),
        .m_rc_bvalid         (m_rc_bvalid),
        .m_rc_bready         (m_rc_bready),
        .m_rc_bresp          (`LV_RESP_OKAY),
        .m_rc_bid            ({`LV_MEM_LID_W{1'b0}})
    );

    // ------------------------------------------------------------------------
    // Write slave: one OKAY response per burst, in order, a few cycles late
    // ------------------------------------------------------------------------
    integer bursts_addressed;
    integer bursts_written;
    integer responses;
    integer response_delay;

    assign m_rc_bvalid = (responses < bursts_addressed) && (responses < bursts_written) &&
        (response_delay == 0);

    always @(posedge clk) begin
        if (!rst_n) begin
            bursts_addressed <= 0;
            bursts_written   <= 0;
            responses        <= 0;
            response_delay   <= 4;
        end else begin
            if (m_rc_awvalid) bursts_addressed <= bursts_addressed + 1;
            if (m_rc_wvalid && m_rc_wlast) bursts_written <= bursts_written + 1;
            if (m_rc_bvalid && m_rc_bready) begin
                responses      <= responses + 1;
                response_delay <= 4;
            end else if (response_delay != 0) begin
                response_delay <= response_delay - 1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Checks
    // ------------------------------------------------------------------------
    integer checks = 0;
    integer errors = 0;
    integer done_tiles_seen = 0;

    always @(posedge clk) begin
        if (rst_n && done_valid) done_tiles_seen <= done_tiles_seen + done_tiles;
    end

    task automatic fail(input [8*80-1:0] text);
        begin
            errors = errors + 1;
            if (errors < 20) $display("ERROR: %0s at %0t", text, $time);
        end
    endtask

    task automatic send_tile(input integer x, input integer row);
        integer half;
        begin
            for (half = 0; half < 2; half = half + 1) begin
                s_tile_valid = 1'b1;
                s_tile_data  = {8{$urandom}};
                s_tile_plane = 1'b0;
                s_tile_x     = x[`LV_MBX_W-1:0];
                s_tile_row   = row[`LV_TROW_W-1:0];
                s_tile_half  = half[0];
                @(posedge clk);
                while (!s_tile_ready) @(posedge clk);
                #0.1 s_tile_valid = 1'b0;
            end
        end
    endtask

    // idle must stay low for the given cycles
    task automatic expect_busy(input integer cycles, input [8*80-1:0] text);
        integer cycle;
        begin
            for (cycle = 0; cycle < cycles; cycle = cycle + 1) begin
                @(posedge clk);
                checks = checks + 1;
                if (idle) begin
                    fail(text);
                    cycle = cycles;
                end
            end
        end
    endtask

    // idle must rise within the limit and then hold
    task automatic expect_idle(input [8*80-1:0] text);
        integer cycle;
        begin
            cycle = 0;
            while (!idle && cycle < LIMIT) begin
                @(posedge clk);
                cycle = cycle + 1;
            end
            checks = checks + 1;
            if (!idle) fail(text);
        end
    endtask

    integer x;
    initial begin
        rst_n        = 1'b0;
        start        = 1'b0;
        flush        = 1'b0;
        s_tile_valid = 1'b0;
        s_tile_data  = 0;
        s_tile_plane = 1'b0;
        s_tile_x     = 0;
        s_tile_row   = 0;
        s_tile_half  = 1'b0;
        repeat (5) @(posedge clk);
        #0.1 rst_n = 1'b1;
        @(posedge clk);
        #0.1 start = 1'b1;
        @(posedge clk);
        #0.1 start = 1'b0;

        // Nothing pending after start
        repeat (20) @(posedge clk);
        checks = checks + 1;
        if (!idle) fail("idle low with nothing pending");

        // One tile of a four-tile segment
        send_tile(0, 0);
        expect_busy(HOLD_CYCLES, "idle high with a segment incomplete");

        // The rest of the segment is written and acknowledged
        for (x = 1; x < WIDTH_MBS; x = x + 1) send_tile(x, 0);
        expect_idle("idle low after every burst of the segment was acknowledged");
        checks = checks + 1;
        if (done_tiles_seen != WIDTH_MBS) fail("done_tiles does not add up to the segment");
        checks = checks + 1;
        if (responses == 0 || responses != bursts_addressed) fail("idle before every response");

        // A flushed incomplete segment ends in idle without a write
        send_tile(0, 1);
        expect_busy(HOLD_CYCLES, "idle high with a second segment incomplete");
        x = bursts_addressed;
        #0.1 flush = 1'b1;
        expect_idle("idle low after the flush");
        @(posedge clk);
        #0.1 flush = 1'b0;
        checks = checks + 1;
        if (bursts_addressed != x) fail("a flushed segment was written");
        checks = checks + 1;
        if (axi_error) fail("axi_error with every response OKAY");

        if (errors == 0) begin
            $display("TEST PASSED checks=%0d", checks);
        end else begin
            $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
            $fatal(1, "test failed");
        end
        $finish;
    end

    // Cycle watchdog
    initial begin
        #200000;
        $display("TEST FAILED: cycle watchdog");
        $fatal(1, "watchdog");
    end

endmodule
