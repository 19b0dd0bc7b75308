// ============================================================================
// tb_ring_wait_mon.sv : record rings filled before their first read
// ============================================================================
// Instantiated beside u_top with its memory port signals. Reports through
// u_top's own fail and pass functions.
`include "lv_defs.vh"

module tb_ring_wait_mon #(
    parameter int DW = 256,
    parameter int AW = 40,
    parameter int IW = 6
) (
    input logic            clk,
    input logic            rst_n,
    input logic            arvalid,
    input logic            arready,
    input logic [  IW-1:0] arid,
    input logic [  AW-1:0] araddr,
    input logic            awvalid,
    input logic            awready,
    input logic [  IW-1:0] awid,
    input logic [  AW-1:0] awaddr,
    input logic [     7:0] awlen,
    input logic            wvalid,
    input logic            wready,
    input logic [DW/8-1:0] wstrb
);

    localparam int BYTES = DW / 8;
    localparam int NUM_ED = `LV_MAX_ED;

    longint cycles = 0;
    always @(posedge clk) cycles <= cycles + 1;

    // ------------------------------------------------------------------------
    // Watched rings from rings.txt: the number of rings that must wait, then
    // one line per ring of ED, base, size and the shortest wait
    // ------------------------------------------------------------------------
    typedef struct {
        int     ed;
        longint base;
        longint size;
        longint min_wait;
        longint written;
        longint filled_at;
        longint first_read;
    } ring_t;

    ring_t rings[$];
    int    need = 0;
    int    waited = 0;
    int    read = 0;

    initial begin
        string out_dir;
        int fd;
        ring_t ring;
        if (!$value$plusargs("out_dir=%s", out_dir)) out_dir = ".";
        fd = $fopen({out_dir, "/rings.txt"}, "r");
        if (fd == 0) u_top.fail("ring wait monitor: no rings.txt");
        else if ($fscanf(fd, "%d", need) != 1) u_top.fail("ring wait monitor: rings.txt unparsed");
        else begin
            while ($fscanf(
                fd, "%d %h %h %d", ring.ed, ring.base, ring.size, ring.min_wait
            ) == 4) begin
                ring.written = 0;
                ring.filled_at = -1;
                ring.first_read = -1;
                rings.push_back(ring);
            end
            $fclose(fd);
            if (rings.size() == 0) u_top.fail("ring wait monitor: rings.txt lists no ring");
        end
    end

    // ------------------------------------------------------------------------
    // Record writes, beat by beat in address order, until the first read
    // ------------------------------------------------------------------------
    int beat_bytes[$];
    int bursts_ed[$];
    int bursts_beats[$];
    int burst_beat = 0;

    always @(posedge clk) begin
        if (rst_n) begin
            if (arvalid && arready && arid[IW-1:2] >= `LV_RID_REC_RD0 &&
                arid[IW-1:2] < `LV_RID_REC_RD0 + `LV_MAX_RE) begin
                foreach (rings[i]) begin
                    if (rings[i].first_read < 0 && longint'(araddr) >= rings[i].base &&
                        longint'(araddr) < rings[i].base + rings[i].size) begin
                        rings[i].first_read = cycles;
                        verdict(i);
                    end
                end
            end
            if (awvalid && awready) begin
                bursts_ed.push_back(int'(awid[IW-1:2]) - `LV_WID_REC_WR0);
                bursts_beats.push_back(int'(awlen) + 1);
            end
            if (wvalid && wready) beat_bytes.push_back($countones(wstrb));
            while (bursts_ed.size() != 0 && beat_bytes.size() != 0) begin
                int bytes;
                bytes = beat_bytes.pop_front();
                foreach (rings[i]) begin
                    if (rings[i].ed == bursts_ed[0] && rings[i].first_read < 0) begin
                        rings[i].written += bytes;
                        if (rings[i].written >= rings[i].size && rings[i].filled_at < 0)
                            rings[i].filled_at = cycles;
                    end
                end
                burst_beat++;
                if (burst_beat == bursts_beats[0]) begin
                    void'(bursts_ed.pop_front());
                    void'(bursts_beats.pop_front());
                    burst_beat = 0;
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Verdict at the ring's first read
    // ------------------------------------------------------------------------
    // A ring full before its first read must stay full for the shortest wait,
    // and once every ring has been read, enough of them must have waited.
    function automatic void verdict(int i);
        $display(
            "ring wait monitor: ED %0d wrote %0d bytes, full from %0d to its first read at %0d",
            rings[i].ed, rings[i].written, rings[i].filled_at, rings[i].first_read);
        read++;
        if (rings[i].filled_at >= 0) begin
            if (rings[i].first_read - rings[i].filled_at < rings[i].min_wait)
                u_top.fail($sformatf(
                           "ring wait monitor: ring of ED %0d full for %0d cycles, below %0d",
                           rings[i].ed,
                           rings[i].first_read - rings[i].filled_at,
                           rings[i].min_wait
                           ));
            else waited++;
        end
        if (read == rings.size()) begin
            if (waited < need)
                u_top.fail($sformatf(
                           "ring wait monitor: %0d rings waited full, %0d needed", waited, need));
            else u_top.pass();
        end
    endfunction

endmodule
