// ============================================================================
// tb_fence_mon.sv : reads of watched buffers against their acknowledged writes
// ============================================================================
// A test wrapper instantiates it beside u_top with WATCH set, for the pictures
// of watch.txt, and reports through u_top's fail and pass functions. tb_top
// instantiates it with LAYOUT set for every test, and reads its error count.
// The file list of every top-level test holds it, and some wrappers list it
// again, so the guard keeps one definition.
`ifndef TB_FENCE_MON_SV
`define TB_FENCE_MON_SV
`include "lv_defs.vh"

module tb_fence_mon #(
    parameter int AW = 40,
    parameter int IW = 6,
    parameter int DW = 256,
    parameter bit WATCH = 1'b1,
    parameter bit LAYOUT = 1'b0
) (
    input logic          clk,
    input logic          rst_n,
    input logic          arvalid,
    input logic          arready,
    input logic [AW-1:0] araddr,
    input logic [   7:0] arlen,
    input logic          awvalid,
    input logic          awready,
    input logic [AW-1:0] awaddr,
    input logic [   7:0] awlen,
    input logic [IW-1:0] awid,
    input logic          wvalid,
    input logic          wready,
    input logic [DW/8-1:0] wstrb,
    input logic [  DW-1:0] wdata,
    input logic          bvalid,
    input logic          bready,
    input logic [IW-1:0] bid,
    input logic [  10:0] progress0,
    input logic [  10:0] progress1
);

    localparam int WORD = 32;
    localparam int BEAT = DW / 8;
    localparam int CHUNK = BEAT < WORD ? BEAT : WORD;
    localparam int MAX_WATCH = 8;
    localparam int NEED_MOTION = 1;
    localparam int NEED_PIXELS = 2;

    longint cycles = 0;
    always @(posedge clk) cycles <= cycles + 1;

    // ------------------------------------------------------------------------
    // Watched pictures from watch.txt
    // ------------------------------------------------------------------------
    typedef struct {
        longint raw_low;
        longint raw_high;
        longint motion_low;
        longint motion_high;
        longint status;
        int     need;
        longint last_ack;
        bit     done;
        longint motion_reads[$];
        longint pixel_reads[$];
    } watch_t;

    watch_t watch[MAX_WATCH];
    int watch_count = 0;
    bit acked[longint];
    // Words read before any write to them: a later write to one, while its
    // picture is open, is a read ahead of its write. Words never written
    // (tile row padding brought in by a whole-block L2 fill) stay here.
    longint early[MAX_WATCH][longint];
    longint aw_queue[int][$];
    int aw_len_queue[int][$];

    initial begin
        string out_dir;
        int fd;
        longint raw_low, raw_high, motion_low, motion_high, status;
        int need;
        if (!$value$plusargs("out_dir=%s", out_dir)) out_dir = ".";
        fd = WATCH ? $fopen({out_dir, "/watch.txt"}, "r") : 0;
        if (!WATCH) watch_count = 0;
        else if (fd == 0) u_top.fail("fence monitor: no watch.txt");
        else begin
            while ($fscanf(fd, "%h %h %h %h %h %d", raw_low, raw_high, motion_low, motion_high,
                           status, need) == 6) begin
                watch[watch_count].raw_low = raw_low;
                watch[watch_count].raw_high = raw_high;
                watch[watch_count].motion_low = motion_low;
                watch[watch_count].motion_high = motion_high;
                watch[watch_count].status = status;
                watch[watch_count].need = need;
                watch[watch_count].last_ack = -1;
                watch[watch_count].done = 0;
                watch_count++;
            end
            $fclose(fd);
            if (watch_count == 0) u_top.fail("fence monitor: watch.txt lists no picture");
        end
    end

    function automatic int kind_of(int index, longint address);
        if (address >= watch[index].raw_low && address < watch[index].raw_high) return 2;
        if (address >= watch[index].motion_low && address < watch[index].motion_high) return 1;
        return 0;
    endfunction

    // ------------------------------------------------------------------------
    // Writes: a word counts once its burst's response has arrived
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (awvalid && awready) begin
            aw_queue[int'(awid)].push_back(longint'(awaddr));
            aw_len_queue[int'(awid)].push_back(int'(awlen) + 1);
            for (int i = 0; i < watch_count; i++) begin
                if (!watch[i].done && longint'(awaddr) <= watch[i].status &&
                    longint'(awaddr) + WORD * (int'(awlen) + 1) > watch[i].status)
                    finish_watch(i);
            end
        end
        if (bvalid && bready) begin
            if (aw_queue[int'(bid)].size() == 0) u_top.fail("fence monitor: response without write");
            else begin
                longint base;
                int beats;
                base = aw_queue[int'(bid)].pop_front();
                beats = aw_len_queue[int'(bid)].pop_front();
                for (int beat = 0; beat < beats; beat++) begin
                    acked[base + WORD * beat] = 1;
                    for (int i = 0; i < watch_count; i++) begin
                        if (kind_of(i, base + WORD * beat) != 0) watch[i].last_ack = cycles;
                        if (!watch[i].done && early[i].exists(base + WORD * beat))
                            u_top.fail($sformatf(
                                "fence monitor: read of %010x at cycle %0d before its write was acknowledged",
                                base + WORD * beat, early[i][base + WORD * beat]));
                    end
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Reads: every word of a watched picture must be acknowledged first
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (arvalid && arready) begin
            for (int i = 0; i < watch_count; i++) begin
                bit motion;
                bit pixels;
                motion = 0;
                pixels = 0;
                for (int beat = 0; beat <= int'(arlen); beat++) begin
                    longint address;
                    int kind;
                    address = longint'(araddr) + WORD * beat;
                    kind = kind_of(i, address);
                    if (kind != 0 && !acked.exists(address) && !early[i].exists(address))
                        early[i][address] = cycles;
                    if (kind == 1) motion = 1;
                    if (kind == 2) pixels = 1;
                end
                if (motion) watch[i].motion_reads.push_back(cycles);
                if (pixels) watch[i].pixel_reads.push_back(cycles);
            end
        end
    end

    // ------------------------------------------------------------------------
    // At the picture's status write, count the reads made while it was open
    // ------------------------------------------------------------------------
    function automatic int count_before(longint reads[$], longint limit);
        int count = 0;
        foreach (reads[n]) if (reads[n] < limit) count++;
        return count;
    endfunction

    function automatic void finish_watch(int index);
        int motion_early;
        int pixel_early;
        watch[index].done = 1;
        motion_early = count_before(watch[index].motion_reads, watch[index].last_ack);
        pixel_early = count_before(watch[index].pixel_reads, watch[index].last_ack);
        $display("FENCE watch %0d: %0d motion and %0d pixel reads, %0d and %0d before the last write",
                 index, watch[index].motion_reads.size(), watch[index].pixel_reads.size(),
                 motion_early, pixel_early);
        if ((watch[index].need & NEED_MOTION) != 0 && motion_early == 0)
            u_top.fail($sformatf("fence monitor: no co-located read of watch %0d while it was open",
                                 index));
        else if ((watch[index].need & NEED_PIXELS) != 0 && pixel_early == 0)
            u_top.fail($sformatf("fence monitor: no pixel read of watch %0d while it was open",
                                 index));
        else u_top.pass();
    endfunction

    // ------------------------------------------------------------------------
    // Buffer layout from layout.txt
    // ------------------------------------------------------------------------
    // Each write must carry the requester of the section that it lands in, and
    // no write of an engine may reach a row that the engine's published
    // progress has already released to readers.
    typedef enum int {
        SEC_NONE,
        SEC_STATUS,
        SEC_RING,
        SEC_RAW_LUMA,
        SEC_RAW_CHROMA,
        SEC_CMP_LUMA,
        SEC_CMP_CHROMA,
        SEC_HDR_LUMA,
        SEC_HDR_CHROMA,
        SEC_MOTION
    } section_t;

    typedef struct {
        longint base;
        longint size;
        int     kind;
        int     index;
        int     width;
        int     height;
    } area_t;

    area_t  areas[$];
    int     layout_errors = 0;
    int     progress_errors = 0;
    longint layout_writes = 0;
    longint layout_beats = 0;

    // section of a picture buffer for the layout package
    function automatic int buffer_section(int kind);
        return kind - SEC_RAW_LUMA;
    endfunction

    function automatic void layout_error(string message);
        layout_errors++;
        if (layout_errors <= 8) $display("layout monitor: %s", message);
    endfunction

    initial begin
        string out_dir;
        string kind;
        int fd;
        longint base;
        longint size;
        int a;
        int b;
        if (LAYOUT) begin
            if (!$value$plusargs("out_dir=%s", out_dir)) out_dir = ".";
            fd = $fopen({out_dir, "/layout.txt"}, "r");
            if (fd == 0) layout_error("no layout.txt");
            else begin
                while ($fscanf(fd, "%s %h %h %d %d", kind, base, size, a, b) == 5) begin
                    area_t area;
                    area.base = base;
                    area.size = size;
                    area.index = a;
                    area.width = a;
                    area.height = b;
                    area.kind = kind == "S" ? SEC_STATUS : kind == "E" ? SEC_RING : SEC_NONE;
                    if (kind == "B") begin
                        longint offset;
                        offset = base;
                        for (int section = SEC_RAW_LUMA; section <= SEC_MOTION; section++) begin
                            area.base = offset;
                            area.size = tb_layout_pkg::section_size(buffer_section(section),
                                                                    a, b);
                            area.kind = section;
                            areas.push_back(area);
                            offset += area.size;
                        end
                    end else if (area.kind != SEC_NONE) areas.push_back(area);
                    else layout_error({"unknown line kind ", kind});
                end
                $fclose(fd);
                if (areas.size() == 0) layout_error("layout.txt lists nothing");
            end
        end
    end

    // requester that the section's writes carry; the engine is open for buffers
    function automatic bit id_allowed(area_t area, int requester);
        case (area.kind)
            SEC_STATUS: return requester == `LV_WID_SCHED;
            SEC_RING:   return requester == `LV_WID_REC_WR0 + area.index;
            SEC_RAW_LUMA, SEC_RAW_CHROMA, SEC_MOTION:
                return requester == `LV_WID_WB0 || requester == `LV_WID_WB0 + 1;
            SEC_CMP_LUMA, SEC_CMP_CHROMA, SEC_HDR_LUMA, SEC_HDR_CHROMA:
                return requester == `LV_WID_RC0 || requester == `LV_WID_RC0 + 1;
            default:    return 1'b0;
        endcase
    endfunction

    // A test may reuse a region after its first owner has ended, so areas can
    // overlap. The write goes to an area whose requester it carries, if any.
    function automatic int area_of(longint address, int requester);
        int first;
        first = -1;
        foreach (areas[i])
            if (address >= areas[i].base && address < areas[i].base + areas[i].size) begin
                if (id_allowed(areas[i], requester)) return i;
                if (first < 0) first = i;
            end
        return first;
    endfunction

    // luma tile rows that progress must pass before a row of the section is read
    function automatic longint release_row(area_t area, longint address);
        if (area.kind < SEC_RAW_LUMA) return -1;
        return tb_layout_pkg::release_row(buffer_section(area.kind), area.width,
                                          address - area.base);
    endfunction

    // ------------------------------------------------------------------------
    // Writes in address order, matched with their data beats
    // ------------------------------------------------------------------------
    typedef struct {
        longint addr;
        int     beats;
        int     requester;
        int     engine;
        int     progress;
    } layout_burst_t;

    layout_burst_t pending[$];
    logic [DW/8-1:0] strobes[$];
    logic [DW-1:0] beat_data[$];

    function automatic void check_beat(layout_burst_t burst, int beat, logic [DW/8-1:0] strobe,
                                       logic [DW-1:0] data);
        longint address;
        int index;
        longint row;
        if (strobe == '0) return;
        address = burst.addr + BEAT * beat;
        layout_beats++;
        for (int chunk = 0; chunk < BEAT / CHUNK; chunk++) begin
            if (strobe[chunk*CHUNK+:CHUNK] == '0) continue;
            index = area_of(address + CHUNK * chunk, burst.requester);
            if (index < 0) continue;
            if (!id_allowed(areas[index], burst.requester)) begin
                layout_error($sformatf("write at %010x with requester %0d, section %0d wants another",
                                       address + CHUNK * chunk, burst.requester,
                                       areas[index].kind));
                return;
            end
            row = release_row(areas[index], address + CHUNK * chunk);
            if (burst.engine >= 0 && row >= 0 && longint'(burst.progress) > row) begin
                progress_errors++;
                layout_error($sformatf(
                    "write at %010x (section %0d, released at luma row %0d) issued after RE %0d published progress %0d",
                    address + CHUNK * chunk, areas[index].kind, row, burst.engine,
                    burst.progress));
                return;
            end
        end
    endfunction

    always @(posedge clk) begin
        if (LAYOUT && !rst_n) begin
            pending.delete();
            strobes.delete();
            beat_data.delete();
        end else if (LAYOUT) begin
            if (awvalid && awready) begin
                layout_burst_t burst;
                burst.addr = longint'(awaddr);
                burst.beats = int'(awlen) + 1;
                burst.requester = int'(awid[IW-1:2]);
                burst.engine = -1;
                burst.progress = 0;
                if (burst.requester == `LV_WID_WB0 || burst.requester == `LV_WID_RC0) begin
                    burst.engine = 0;
                    burst.progress = int'(progress0);
                end else if (burst.requester == `LV_WID_WB0 + 1 ||
                             burst.requester == `LV_WID_RC0 + 1) begin
                    burst.engine = 1;
                    burst.progress = int'(progress1);
                end
                pending.push_back(burst);
                layout_writes++;
            end
            if (wvalid && wready) begin
                strobes.push_back(wstrb);
                beat_data.push_back(wdata);
            end
            while (pending.size() > 0 && strobes.size() >= pending[0].beats) begin
                layout_burst_t burst;
                burst = pending.pop_front();
                for (int beat = 0; beat < burst.beats; beat++)
                    check_beat(burst, beat, strobes.pop_front(), beat_data.pop_front());
            end
        end
    end

endmodule

`endif
