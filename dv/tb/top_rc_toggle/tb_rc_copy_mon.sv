// ============================================================================
// tb_rc_copy_mon.sv : compressed copies against CTRL_RC_EN at admission
// ============================================================================
// Instantiated beside u_top, on its register and memory ports. Reports
// through u_top's fail and pass functions.
`include "lv_defs.vh"

module tb_rc_copy_mon #(
    parameter int AW = 40,
    parameter int IW = 6
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   s_axil_awvalid,
    input logic                   s_axil_awready,
    input logic [`LV_AXIL_AW-1:0] s_axil_awaddr,
    input logic                   s_axil_wvalid,
    input logic                   s_axil_wready,
    input logic [`LV_AXIL_DW-1:0] s_axil_wdata,
    input logic                   arvalid,
    input logic                   arready,
    input logic [         AW-1:0] araddr,
    input logic [         IW-1:0] arid,
    input logic                   rvalid,
    input logic                   rready,
    input logic                   rlast,
    input logic [         IW-1:0] rid,
    input logic                   awvalid,
    input logic                   awready,
    input logic [         AW-1:0] awaddr,
    input logic [         IW-1:0] awid
);

    // The admission decision needs the whole descriptor, and the block fetches
    // one descriptor at a time, so its window runs from the descriptor's last
    // read beat to the next descriptor fetch. CTRL_RC_EN
    // changes close to a window edge are taken as inside it, because the
    // register takes a write a few cycles after its handshake.
    localparam longint MARGIN = 8;

    typedef struct {
        longint desc;
        longint status;
        longint low;
        longint high;
        int     bursts;
        longint first_read;
        longint data_read;
        longint window_end;
        bit     rc_at_read;
        bit     stable;
        int     seen;
        bit     done;
    } copy_t;

    copy_t  copies[$];
    longint cycles = 0;
    longint last_change = -1000;
    bit     rc_en = 1'b0;
    int     finished = 0;
    int     with_copy = 0;
    int     without_copy = 0;
    int     open_window = 0;

    always @(posedge clk) cycles <= cycles + 1;

    initial begin
        string out_dir;
        int fd;
        copy_t entry;
        if (!$value$plusargs("out_dir=%s", out_dir)) out_dir = ".";
        fd = $fopen({out_dir, "/copies.txt"}, "r");
        if (fd == 0) u_top.fail("copy monitor: no copies.txt");
        else begin
            while ($fscanf(fd, "%h %h %h %h %d", entry.desc, entry.status, entry.low, entry.high,
                           entry.bursts) == 5) begin
                entry.first_read = -1;
                entry.data_read = -1;
                entry.window_end = -1;
                entry.rc_at_read = 1'b0;
                entry.stable = 1'b0;
                entry.seen = 0;
                entry.done = 1'b0;
                copies.push_back(entry);
            end
            $fclose(fd);
            if (copies.size() == 0) u_top.fail("copy monitor: copies.txt lists no picture");
        end
    end

    // ------------------------------------------------------------------------
    // CTRL writes, address and data paired in order
    // ------------------------------------------------------------------------
    logic [`LV_AXIL_AW-1:0] lite_addr[$];
    logic [`LV_AXIL_DW-1:0] lite_data[$];

    always @(posedge clk) begin
        if (s_axil_awvalid && s_axil_awready) lite_addr.push_back(s_axil_awaddr);
        if (s_axil_wvalid && s_axil_wready) lite_data.push_back(s_axil_wdata);
        while (lite_addr.size() != 0 && lite_data.size() != 0) begin
            logic [`LV_AXIL_AW-1:0] address;
            logic [`LV_AXIL_DW-1:0] data;
            address = lite_addr.pop_front();
            data = lite_data.pop_front();
            if (address == `LV_R_CTRL && data[`LV_CTRL_RC_EN] != rc_en) begin
                rc_en = data[`LV_CTRL_RC_EN];
                last_change = cycles;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Admission windows, header bursts and status entries
    // ------------------------------------------------------------------------
    function automatic void settle(int n);
        bit expected;
        bit known;
        string verdict;
        copies[n].done = 1'b1;
        finished++;
        known = copies[n].window_end >= 0 && copies[n].stable;
        expected = copies[n].rc_at_read;
        if (copies[n].seen != 0 && copies[n].seen != copies[n].bursts) begin
            u_top.fail($sformatf("copy monitor: descriptor %010x wrote %0d of %0d header bursts",
                                 copies[n].desc, copies[n].seen, copies[n].bursts));
            return;
        end
        if (known && (copies[n].seen != 0) != expected) begin
            u_top.fail($sformatf(
                "copy monitor: descriptor %010x admitted with CTRL_RC_EN %0d, copy %s",
                copies[n].desc, expected, copies[n].seen != 0 ? "written" : "not written"));
            return;
        end
        verdict = known ? "as CTRL_RC_EN at admission" : "CTRL_RC_EN changed during admission";
        $display("[%0d] copy monitor: descriptor %010x %s, %s", cycles, copies[n].desc,
                 copies[n].seen != 0 ? "compressed copy written" : "no compressed copy",
                 verdict);
        if (known && expected) with_copy++;
        if (known && !expected) without_copy++;
        u_top.pass();
        if (finished == copies.size()) begin
            if (with_copy == 0 || without_copy == 0)
                u_top.fail($sformatf(
                    "copy monitor: %0d pictures admitted with a copy and %0d without, both needed",
                    with_copy, without_copy));
            else u_top.pass();
        end
    endfunction

    // Descriptor reads of the scheduler in flight, by read ID
    int desc_reads[int][$];

    always @(posedge clk) begin
        if (rst_n && rvalid && rready && rlast && int'(rid[IW-1:2]) == `LV_RID_SCHED &&
            desc_reads[int'(rid)].size() != 0) begin
            int n;
            n = desc_reads[int'(rid)].pop_front();
            if (n >= 0 && copies[n].data_read < 0) begin
                copies[n].data_read = cycles;
                copies[n].rc_at_read = rc_en;
                copies[n].stable = cycles - last_change > MARGIN;
            end
        end
        if (rst_n && arvalid && arready) begin
            int requester;
            int found;
            requester = int'(arid[IW-1:2]);
            found = -1;
            foreach (copies[n]) begin
                if (longint'(araddr) != copies[n].desc) continue;
                if (requester == `LV_RID_SCHED && copies[n].first_read < 0) begin
                    copies[n].first_read = cycles;
                    found = n;
                end
            end
            // window end of every fetched descriptor at the next fetch
            if (requester == `LV_RID_SCHED && found >= 0) begin
                foreach (copies[n]) begin
                    if (n != found && copies[n].data_read >= 0 && copies[n].window_end < 0) begin
                        copies[n].window_end = cycles;
                        copies[n].stable = copies[n].stable &&
                            last_change < copies[n].data_read - MARGIN;
                    end
                end
            end
            if (requester == `LV_RID_SCHED) desc_reads[int'(arid)].push_back(found);
        end
        if (rst_n && awvalid && awready) begin
            int requester;
            requester = int'(awid[IW-1:2]);
            foreach (copies[n]) begin
                if (copies[n].done) continue;
                if (requester >= `LV_WID_RC0 && requester < `LV_WID_RC0 + `LV_MAX_RE &&
                    longint'(awaddr) >= copies[n].low && longint'(awaddr) <= copies[n].high)
                    copies[n].seen++;
                if (requester == `LV_WID_SCHED && longint'(awaddr) == copies[n].status)
                    settle(n);
            end
        end
    end

endmodule
