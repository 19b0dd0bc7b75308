// ============================================================================
// tb_top_ring_order.sv : top-level test of two REs on one record ring
// ============================================================================
module tb_top_ring_order;
    tb_top u_top ();

    localparam int IW = `LV_AXI_ID_W;

    // ------------------------------------------------------------------------
    // Record reads of both REs interleaved on one ring
    // ------------------------------------------------------------------------
    // Every ring is 4,096 bytes and aligned to its size, so address bits above
    // 11 name it. When one RE's reads of a ring continue where they stopped
    // (at the next address or again from the 256-byte block of its last word)
    // after the other RE has read the same ring in between, the two REs held
    // pictures of that ring at once: either the first RE stayed on one
    // picture, or its two pictures are adjacent in the ring and the other
    // RE's picture, older or newer, overlapped one of them because REs start
    // in admission order. The test owes one error until that is seen, so it
    // fails if the case never arises.
    localparam int DW = 256;

    longint ring_of [2];
    longint next_of [2];
    bit     crossed [2];
    int     interleaved = 0;
    bit     trace;

    initial begin
        trace = $test$plusargs("ring_trace");
        ring_of[0] = -1;
        ring_of[1] = -1;
        crossed[0] = 1'b0;
        crossed[1] = 1'b0;
        u_top.errors = u_top.errors + 1;
    end

    always @(posedge u_top.clk) begin
        if (u_top.rst_n && u_top.m_axi_arvalid && u_top.m_axi_arready &&
            (u_top.m_axi_arid[IW-1:2] == `LV_RID_REC_RD0 ||
             u_top.m_axi_arid[IW-1:2] == `LV_RID_REC_RD0 + 4'd1)) begin
            longint address;
            longint ring;
            longint next;
            int     engine;
            address = longint'(u_top.m_axi_araddr);
            ring = address >> 12;
            engine = int'(u_top.m_axi_arid[IW-1:2] - `LV_RID_REC_RD0);
            if (trace)
                $display("[%0d] record read RE%0d %h len %0d", u_top.cycles, engine, address,
                         u_top.m_axi_arlen);
            if (ring_of[engine] == ring && crossed[engine] &&
                (address >> 8 == (next_of[engine] - 1) >> 8 || address == next_of[engine] ||
                 (next_of[engine] == (ring + 1) << 12 && address == ring << 12))) begin
                interleaved = interleaved + 1;
                if (interleaved == 1) begin
                    $display("ring_two_re: both REs on ring %h at cycle %0d", ring << 12,
                             u_top.cycles);
                    u_top.errors = u_top.errors - 1;
                    u_top.checks = u_top.checks + 1;
                end
            end
            next = address + (longint'(u_top.m_axi_arlen) + 1) * DW / 8;
            ring_of[engine] = ring;
            next_of[engine] = next;
            crossed[engine] = 1'b0;
            if (ring_of[1 - engine] == ring) crossed[1 - engine] = 1'b1;
        end
    end

    final begin
        if (interleaved == 0)
            $display("ring_two_re: the two REs never held pictures of one ring at once");
        else
            $display("ring_two_re: seen %0d times", interleaved);
    end
endmodule
