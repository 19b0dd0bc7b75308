// ============================================================================
// lv_formal_pixel_chk.sv : write-back bounds and progress, proof twins
// ============================================================================
`include "lv_defs.vh"

module lv_formal_writeback_chk (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     s_start_valid,
    input wire                     s_start_ready,
    input wire [   `LV_ADDR_W-1:0] s_start_base,
    input wire [    `LV_MBX_W-1:0] s_start_width_mbs,
    input wire [    `LV_MBY_W-1:0] s_start_height_mbs,
    input wire                     m_wb_awvalid,
    input wire                     m_wb_awready,
    input wire [   `LV_ADDR_W-1:0] m_wb_awaddr,
    input wire [`LV_MEM_LEN_W-1:0] m_wb_awlen,
    input wire                     m_wb_bvalid,
    input wire                     m_wb_bready,
    input wire [   `LV_TROW_W-1:0] progress
);
    // ------------------------------------------------------------------------
    // Picture buffer layout
    // ------------------------------------------------------------------------
    function automatic longint roundup(input longint value, input longint step);
        return ((value + step - 1) / step) * step;
    endfunction

    longint base;
    longint width;
    longint height;
    longint pitch;
    longint raw_chroma;
    longint motion;
    longint size;
    bit     seen;

    always @(posedge clk) begin
        if (!rst_n) begin
            seen <= 1'b0;
        end else if (s_start_valid && s_start_ready) begin
            longint p;
            longint q;
            longint w;
            longint h;
            w = s_start_width_mbs;
            h = s_start_height_mbs;
            p = roundup(w, 4) * 64;
            q = roundup(4 * w, 128);
            seen       <= 1'b1;
            base       <= s_start_base;
            width      <= w;
            height     <= h;
            pitch      <= p;
            raw_chroma <= roundup(4 * h * p, 4096);
            motion     <= 2 * roundup(4 * h * p, 4096) + 2 * roundup(2 * h * p, 4096) +
                roundup(4 * h * q, 4096) + roundup(2 * h * q, 4096);
            size       <= 2 * roundup(4 * h * p, 4096) + 2 * roundup(2 * h * p, 4096) +
                roundup(4 * h * q, 4096) + roundup(2 * h * q, 4096) +
                roundup(128 * w * h, 4096);
        end
    end

    // ------------------------------------------------------------------------
    // F3: every burst inside the picture buffer
    // ------------------------------------------------------------------------
    longint burst_low;
    longint burst_high;
    assign burst_low  = m_wb_awaddr;
    assign burst_high = burst_low + 32 * (longint'(m_wb_awlen) + 1);

    a_f3_seen: assert property (@(posedge clk) disable iff (!rst_n)
        m_wb_awvalid |-> seen);
    a_f3_inside: assert property (@(posedge clk) disable iff (!rst_n)
        m_wb_awvalid |-> (burst_low >= base) && (burst_high <= base + size));

    // ------------------------------------------------------------------------
    // Acknowledged beats, from the bursts in issue order
    // ------------------------------------------------------------------------
    longint bursts[$];
    bit     luma_beat[longint];
    bit     chroma_beat[longint];
    bit     motion_beat[longint];
    longint luma_count[longint];
    longint chroma_count[longint];
    longint motion_count[longint];
    longint luma_lead;
    longint chroma_lead;
    longint motion_lead;

    always @(posedge clk) begin
        if (!rst_n || (s_start_valid && s_start_ready)) begin
            bursts.delete();
            luma_beat.delete();
            chroma_beat.delete();
            motion_beat.delete();
            luma_count.delete();
            chroma_count.delete();
            motion_count.delete();
            luma_lead   = 0;
            chroma_lead = 0;
            motion_lead = 0;
        end else begin
            if (m_wb_awvalid && m_wb_awready) begin
                bursts.push_back(longint'(m_wb_awaddr) | (longint'(m_wb_awlen) << 48));
            end
            if (m_wb_bvalid && m_wb_bready && bursts.size() != 0) begin
                longint entry;
                longint offset;
                entry  = bursts.pop_front();
                offset = (entry & 64'hffff_ffff_ffff) - base;
                for (longint beat = 0; beat <= (entry >> 48); beat++) begin
                    longint at;
                    at = offset + 32 * beat;
                    if (at >= 0 && at < 4 * height * pitch && (at % pitch) < 64 * width) begin
                        if (!luma_beat.exists(at)) begin
                            luma_beat[at] = 1'b1;
                            luma_count[at/pitch] = luma_count.exists(at / pitch) ?
                                luma_count[at/pitch] + 1 : 1;
                        end
                    end else if (at >= raw_chroma && at < raw_chroma + 2 * height * pitch &&
                                 ((at - raw_chroma) % pitch) < 64 * width) begin
                        if (!chroma_beat.exists(at)) begin
                            chroma_beat[at] = 1'b1;
                            chroma_count[(at-raw_chroma)/pitch] =
                                chroma_count.exists((at - raw_chroma) / pitch) ?
                                chroma_count[(at-raw_chroma)/pitch] + 1 : 1;
                        end
                    end else if (at >= motion && at < motion + 128 * width * height) begin
                        if (!motion_beat.exists(at)) begin
                            motion_beat[at] = 1'b1;
                            motion_count[(at-motion)/(128*width)] =
                                motion_count.exists((at - motion) / (128 * width)) ?
                                motion_count[(at-motion)/(128*width)] + 1 : 1;
                        end
                    end
                end
            end

            // Leading complete rows: two beats a tile, four beats a record
            while (luma_count.exists(luma_lead) && luma_count[luma_lead] == 2 * width) begin
                luma_lead = luma_lead + 1;
            end
            while (chroma_count.exists(chroma_lead) && chroma_count[chroma_lead] == 2 * width) begin
                chroma_lead = chroma_lead + 1;
            end
            while (motion_count.exists(motion_lead) && motion_count[motion_lead] == 4 * width) begin
                motion_lead = motion_lead + 1;
            end
        end
    end

    // ------------------------------------------------------------------------
    // F1: progress only over acknowledged rows
    // ------------------------------------------------------------------------
    a_f1_luma: assert property (@(posedge clk) disable iff (!rst_n)
        seen |-> (progress <= luma_lead));
    a_f1_chroma: assert property (@(posedge clk) disable iff (!rst_n)
        seen |-> (progress <= 2 * chroma_lead + 1));
    a_f1_motion: assert property (@(posedge clk) disable iff (!rst_n)
        seen |-> (progress <= 4 * motion_lead + 3));
endmodule

bind lv_writeback lv_formal_writeback_chk u_lv_formal_writeback_chk (.*);

// ============================================================================
// F3: compressor writes inside their slots and header sections
// ============================================================================
module lv_formal_rc_comp_chk (
    input wire                     clk,
    input wire                     rst_n,
    input wire [   `LV_ADDR_W-1:0] base,
    input wire [    `LV_MBY_W-1:0] height_mbs,
    input wire [             15:0] tile_pitch,
    input wire [             11:0] header_pitch,
    input wire [             31:0] comp_luma_offset,
    input wire [             31:0] comp_chroma_offset,
    input wire [             31:0] header_luma_offset,
    input wire [             31:0] header_chroma_offset,
    input wire                     m_rc_awvalid,
    input wire [   `LV_ADDR_W-1:0] m_rc_awaddr,
    input wire [`LV_MEM_LEN_W-1:0] m_rc_awlen,
    input wire                     aw_push,
    input wire [              2:0] drain_state_reg,
    input wire [              3:0] data_beats
);
    localparam [2:0] D_ISSUE = 3'd2;

    longint offset;
    longint luma_rows;
    longint chroma_rows;
    bit     in_slot;
    bit     in_header;

    always_comb begin
        offset = longint'(m_rc_awaddr) - longint'(base);
        luma_rows = 4 * longint'(height_mbs);
        chroma_rows = 2 * longint'(height_mbs);
        in_slot = (offset >= comp_luma_offset &&
                   offset < comp_luma_offset + luma_rows * tile_pitch) ||
            (offset >= comp_chroma_offset &&
             offset < comp_chroma_offset + chroma_rows * tile_pitch);
        in_header = (offset >= header_luma_offset &&
                     offset < header_luma_offset + luma_rows * header_pitch) ||
            (offset >= header_chroma_offset &&
             offset < header_chroma_offset + chroma_rows * header_pitch);
    end

    a_f3_comp_write: assert property (@(posedge clk) disable iff (!rst_n)
        m_rc_awvalid |-> (in_slot && offset[7:0] == 8'd0) ||
            (in_header && offset[4:0] == 5'd0 && m_rc_awlen == '0));

    a_f3_comp_beats: assert property (@(posedge clk) disable iff (!rst_n)
        aw_push && drain_state_reg == D_ISSUE |-> data_beats != 4'd0 && data_beats <= 4'd8);

endmodule

bind lv_rc_comp lv_formal_rc_comp_chk u_lv_formal_rc_comp_chk (.*);

// ============================================================================
// F8: every buffer byte written at most once per picture
// ============================================================================
module lv_formal_wb_once_chk (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     s_start_valid,
    input wire                     s_start_ready,
    input wire                     m_wb_awvalid,
    input wire                     m_wb_awready,
    input wire [   `LV_ADDR_W-1:0] m_wb_awaddr,
    input wire [`LV_MEM_LEN_W-1:0] m_wb_awlen,
    input wire                     m_wb_wvalid,
    input wire                     m_wb_wready,
    input wire [   `LV_MEM_SW-1:0] m_wb_wstrb,
    input wire                     m_wb_wlast,
    input wire                     m_rc_awvalid,
    input wire                     m_rc_awready,
    input wire [   `LV_ADDR_W-1:0] m_rc_awaddr,
    input wire [`LV_MEM_LEN_W-1:0] m_rc_awlen,
    input wire                     m_rc_wvalid,
    input wire                     m_rc_wready,
    input wire [   `LV_MEM_SW-1:0] m_rc_wstrb,
    input wire                     m_rc_wlast
);
    // ------------------------------------------------------------------------
    // Lanes written in the picture, per 32-byte beat address
    // ------------------------------------------------------------------------
    typedef struct {
        longint addr;
        int     beats;
    } burst_t;

    typedef struct {
        bit [`LV_MEM_SW-1:0] strobes;
        bit                  last;
    } beat_t;

    bit     [`LV_MEM_SW-1:0] written      [longint];
    burst_t                  bursts       [2]       [$];
    beat_t                   beats        [2]       [$];
    int                      beat_index   [2];
    bit                      double_write;
    bit                      length_error;
    longint                  double_addr;

    // Beats of one port paired with their burst addresses, data before,
    // with or after the address
    function automatic void pair(input int port);
        while (bursts[port].size() != 0 && beats[port].size() != 0) begin
            beat_t  beat;
            longint at;
            beat = beats[port].pop_front();
            at   = bursts[port][0].addr + 32 * beat_index[port];
            if (written.exists(at) && (written[at] & beat.strobes) != '0) begin
                double_write = 1'b1;
                double_addr  = at;
            end
            written[at] = (written.exists(at) ? written[at] : '0) | beat.strobes;
            if (beat.last != (beat_index[port] + 1 == bursts[port][0].beats)) begin
                length_error = 1'b1;
            end
            beat_index[port]++;
            if (beat.last) begin
                void'(bursts[port].pop_front());
                beat_index[port] = 0;
            end
        end
    endfunction

    always @(posedge clk) begin
        double_write = 1'b0;
        length_error = 1'b0;
        if (!rst_n || (s_start_valid && s_start_ready)) begin
            written.delete();
            for (int port = 0; port < 2; port++) begin
                bursts[port].delete();
                beats[port].delete();
                beat_index[port] = 0;
            end
        end else begin
            if (m_wb_awvalid && m_wb_awready) begin
                bursts[0].push_back('{m_wb_awaddr, m_wb_awlen + 1});
            end
            if (m_wb_wvalid && m_wb_wready) begin
                beats[0].push_back('{m_wb_wstrb, m_wb_wlast});
            end
            if (m_rc_awvalid && m_rc_awready) begin
                bursts[1].push_back('{m_rc_awaddr, m_rc_awlen + 1});
            end
            if (m_rc_wvalid && m_rc_wready) begin
                beats[1].push_back('{m_rc_wstrb, m_rc_wlast});
            end
            pair(0);
            pair(1);
        end
    end

    a_f8_once: assert property (@(posedge clk) disable iff (!rst_n) !double_write)
    else $error("F8: beat at 0x%0h written a second time in the picture", double_addr);
    a_f8_length: assert property (@(posedge clk) disable iff (!rst_n) !length_error)
    else $error("F8: write data not ended by its last beat at the burst length");
endmodule

bind lv_writeback lv_formal_wb_once_chk u_lv_formal_wb_once_chk (.*);
