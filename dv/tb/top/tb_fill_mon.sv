// ============================================================================
// tb_fill_mon.sv : abort fill of the one picture of a test
// ============================================================================
`include "lv_defs.vh"

module tb_fill_mon #(
    parameter int AW = 40,
    parameter int IW = 6,
    parameter int DW = 256
) (
    input logic            clk,
    input logic            rst_n,
    input logic            arvalid,
    input logic            arready,
    input logic [  IW-1:0] arid,
    input logic            rvalid,
    input logic            rready,
    input logic [  IW-1:0] rid,
    input logic            rlast,
    input logic            awvalid,
    input logic            awready,
    input logic [  AW-1:0] awaddr,
    input logic [     7:0] awlen,
    input logic [  IW-1:0] awid,
    input logic            wvalid,
    input logic            wready,
    input logic [DW/8-1:0] wstrb,
    input logic [  DW-1:0] wdata,
    input logic            bvalid,
    input logic            bready,
    input logic [  IW-1:0] bid
);

    import tb_layout_pkg::*;

    localparam int BEAT = DW / 8;
    localparam int WORD = 32;
    localparam int REPORTED = 4;
    localparam int NEED_PART_ROW = 1;
    localparam int NEED_HELD = 2;

    longint cycles = 0;
    always @(posedge clk) cycles <= cycles + 1;

    // ------------------------------------------------------------------------
    // Setting and the one picture buffer of the test
    // ------------------------------------------------------------------------
    bit     active = 1'b0;
    int     need = 0;
    int     width = 0;
    int     height = 0;
    int     mbs = 0;
    longint section_base[SECTIONS+1];
    bit     filled[];

    function automatic string start(int need_bits, bit doorbell_seen);
        tb_layout_pkg::buffer_t buffers[$];
        if (doorbell_seen) return "FILL after the first doorbell";
        if (!tb_layout_pkg::read_buffers(buffers)) return "FILL: no layout.txt";
        if (buffers.size() != 1)
            return $sformatf("FILL needs one picture buffer, layout.txt has %0d", buffers.size());
        width = buffers[0].width;
        height = buffers[0].height;
        section_base[0] = buffers[0].base;
        for (int s = 0; s < SECTIONS; s++)
            section_base[s+1] = section_base[s] + section_size(s, width, height);
        mbs = width * height;
        filled = new[mbs];
        need = need_bits;
        active = 1'b1;
        return "";
    endfunction

    function automatic int section_of(longint address);
        for (int s = 0; s < SECTIONS; s++)
            if (address >= section_base[s] && address < section_base[s+1]) return s;
        return -1;
    endfunction

    function automatic int engine_of(logic [IW-1:0] id);
        case (int'(id[IW-1:2]))
            `LV_WID_WB0, `LV_WID_RC0:         return 0;
            `LV_WID_WB0 + 1, `LV_WID_RC0 + 1: return 1;
            default:                          return -1;
        endcase
    endfunction

    // The picture is admitted only once its descriptor has been read and
    // checked, and its engine counts at most one cycle a cycle from its start
    // after that, so it cannot run out before the last descriptor beat plus
    // the budget
    longint descriptor_read = -1;
    longint earliest_abort = -1;
    always @(posedge clk) begin
        if (rst_n && rvalid && rready && rlast && int'(rid[IW-1:2]) == `LV_RID_SCHED)
            descriptor_read = cycles;
        if (active && descriptor_read >= 0)
            earliest_abort = descriptor_read + longint'(u_top.wd_limit_value) * mbs;
    end

    // ------------------------------------------------------------------------
    // Fill start
    // ------------------------------------------------------------------------
    // The fill waits for the response of every write of the engine, so its
    // first write address is presented with none outstanding, and after the
    // earliest abort. The first write that meets both is taken as the fill
    // start. A decode write taken for it by mistake carries decoded samples
    // and fails the value check below, so a scenario must place the abort
    // where the write-back issues no write between the earliest abort and
    // the fill.
    int     outstanding[2] = '{0, 0};
    bit     aw_waiting = 1'b0;
    int     aw_outstanding = 0;
    longint aw_offered = 0;
    longint fill_start = -1;
    longint last_decode_write = -1;
    int     fill_engine = -1;
    int     held_at_abort = -1;
    longint first_record_read = -1;
    longint last_ring_response = -1;

    // Offer cycle of the address on the channel and the engine's writes
    // outstanding then, before this cycle's response
    always @(posedge clk) begin
        if (!rst_n) begin
            aw_waiting <= 1'b0;
        end else begin
            int engine;
            engine = engine_of(awid);
            if (awvalid && !aw_waiting) begin
                aw_offered = cycles;
                aw_outstanding = engine < 0 ? -1 : outstanding[engine];
            end
            aw_waiting <= awvalid && !awready;

            if (active && awvalid && awready && engine >= 0) begin
                if (fill_start < 0 && earliest_abort >= 0 && aw_offered >= earliest_abort &&
                    aw_outstanding == 0 && section_of(longint'(awaddr)) >= 0) begin
                    fill_start = aw_offered;
                    fill_engine = engine;
                    $display("[%0d] fill monitor: fill of RE %0d taken to start at cycle %0d, earliest abort %0d",
                             cycles, engine, fill_start, earliest_abort);
                end
                if (fill_start < 0) last_decode_write = cycles;
                outstanding[engine]++;
            end
            if (bvalid && bready && engine_of(bid) >= 0) outstanding[engine_of(bid)]--;

            if (arvalid && arready && first_record_read < 0 &&
                (int'(arid[IW-1:2]) == `LV_RID_REC_RD0 || int'(arid[IW-1:2]) == `LV_RID_REC_RD0 + 1))
                first_record_read = cycles;
            if (bvalid && bready && int'(bid[IW-1:2]) >= `LV_WID_REC_WR0 &&
                int'(bid[IW-1:2]) < `LV_WID_REC_WR0 + 4)
                last_ring_response = cycles;
            if (active && held_at_abort < 0 && earliest_abort >= 0 && cycles >= earliest_abort)
                held_at_abort = u_hold.late_waiting();
        end
    end

    // ------------------------------------------------------------------------
    // Bytes written before and by the fill
    // ------------------------------------------------------------------------
    typedef struct {
        longint addr;
        int     beats;
        bit     engine_write;
        bit     fill;
    } burst_t;

    burst_t          bursts[$];
    logic [DW/8-1:0] strobes[$];
    logic [  DW-1:0] beat_data[$];
    logic [    31:0] prior[longint];
    longint          fill_bytes[SECTIONS];
    longint          rewritten[SECTIONS];
    longint          bad_values[SECTIONS];
    int              reported = 0;
    longint          padding_bytes = 0;

    initial
        for (int s = 0; s < SECTIONS; s++) begin
            fill_bytes[s] = 0;
            rewritten[s] = 0;
            bad_values[s] = 0;
        end

    // Raw tiles and compressed slots, stored raw, hold 128; size headers and
    // intra motion records are zero
    function automatic logic [7:0] fill_value(int section);
        return section <= CMP_CHROMA ? 8'd128 : 8'd0;
    endfunction

    function automatic void take_byte(burst_t burst, longint address, logic [7:0] value);
        longint key;
        longint offset;
        int lane;
        int s;
        int mb;
        s = section_of(address);
        if (s < 0) return;
        key = address - address % WORD;
        lane = int'(address % WORD);
        if (!prior.exists(key)) prior[key] = '0;
        if (!burst.fill) begin
            prior[key][lane] = 1'b1;
            return;
        end
        offset = address - section_base[s];
        fill_bytes[s]++;
        if (prior[key][lane]) rewritten[s]++;
        mb = mb_of(s, width, height, offset);

        // Header rows may carry padding, which the block may write, and no
        // other byte outside the picture's tiles and records may be written
        if (mb < 0) begin
            if (s != HDR_LUMA && s != HDR_CHROMA) padding_bytes++;
            return;
        end
        if (value !== fill_value(s)) begin
            bad_values[s]++;
            if (reported++ < REPORTED)
                $display("fill monitor: fill byte %010x (%s) is %h, not %h", address,
                         describe(s, width, offset), value, fill_value(s));
        end
        if (s <= CMP_CHROMA) filled[mb] = 1'b1;
    endfunction

    always @(posedge clk) begin
        if (!rst_n) begin
            bursts.delete();
            strobes.delete();
            beat_data.delete();
        end else if (active) begin
            if (awvalid && awready) begin
                burst_t burst;
                burst.addr = longint'(awaddr);
                burst.beats = int'(awlen) + 1;
                burst.engine_write = engine_of(awid) >= 0;
                burst.fill = burst.engine_write && fill_start >= 0 &&
                    engine_of(awid) == fill_engine;
                bursts.push_back(burst);
            end
            if (wvalid && wready) begin
                strobes.push_back(wstrb);
                beat_data.push_back(wdata);
            end
            while (bursts.size() > 0 && strobes.size() >= bursts[0].beats) begin
                burst_t burst;
                burst = bursts.pop_front();
                for (int beat = 0; beat < burst.beats; beat++) begin
                    logic [DW/8-1:0] strobe;
                    logic [  DW-1:0] data;
                    strobe = strobes.pop_front();
                    data = beat_data.pop_front();
                    if (!burst.engine_write) continue;
                    for (int b = 0; b < BEAT; b++)
                        if (strobe[b]) take_byte(burst, burst.addr + BEAT * beat + b, data[8*b+:8]);
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Counts and map of the aborted picture
    // ------------------------------------------------------------------------
    // An MB is filled when the fill wrote any byte of its raw or compressed
    // tiles. The picture is intact and its ED ends within its budget, so
    // every other MB was decoded from its records.
    function automatic string abort_relations(logic [31:0] decoded, logic [31:0] concealed,
                                              logic [319:0] map);
        int count;
        bit row_filled[320];
        count = 0;
        foreach (row_filled[r]) row_filled[r] = 1'b0;
        for (int mb = 0; mb < mbs; mb++) begin
            if (!filled[mb]) continue;
            count++;
            row_filled[mb/width] = 1'b1;
        end
        if (concealed != count)
            return $sformatf("concealed %0d, the fill wrote tiles of %0d MBs", concealed, count);
        if (decoded != mbs - count)
            return $sformatf("decoded %0d, %0d MBs less the %0d filled is %0d", decoded, mbs,
                             count, mbs - count);
        for (int r = 0; r < 320; r++) begin
            if (map[r] != row_filled[r])
                return $sformatf("error map row %0d is %0d, but the fill %s it", r, map[r],
                                 row_filled[r] ? "wrote MBs of" : "wrote no MB of");
        end
        return "";
    endfunction

    // ------------------------------------------------------------------------
    // Rows at the fill start and the checks at the end of the test
    // ------------------------------------------------------------------------
    // Tiles of a raw plane row written in full before the fill, and the
    // number of tiles of which only part was written
    function automatic int tiles_before(int section, int row, output int part);
        int whole;
        whole = 0;
        part = 0;
        for (int x = 0; x < width; x++) begin
            int count;
            count = 0;
            for (int w = 0; w < 64 / WORD; w++) begin
                longint key;
                key = section_base[section] + row * tile_pitch(width) + 64 * x + WORD * w;
                if (prior.exists(key)) count += $countones(prior[key]);
            end
            if (count == 64) whole++;
            else if (count != 0) part++;
        end
        return whole;
    endfunction

    function automatic string row_summary(int section, int rows, ref int rows_in_part);
        string text;
        text = "";
        for (int t = 0; t < rows; t++) begin
            int whole;
            int part;
            whole = tiles_before(section, t, part);
            text = {text, $sformatf(" %0d", whole), part != 0 ? "+" : ""};
            if ((whole != 0 || part != 0) && whole != width) rows_in_part++;
        end
        return text;
    endfunction

    task automatic finish();
        string luma;
        string chroma;
        string rows;
        string sizes;
        int rows_in_part;
        longint latest_abort;
        bit ok;
        if (!active) return;
        ok = 1'b1;

        rows_in_part = 0;
        luma = row_summary(RAW_LUMA, 4 * height, rows_in_part);
        chroma = row_summary(RAW_CHROMA, 2 * height, rows_in_part);
        $display("fill monitor: fill start %0d, earliest abort %0d, last write before the fill at %0d",
                 fill_start, earliest_abort, last_decode_write);
        $display("fill monitor: tiles written before the fill, luma rows:%s, CbCr rows:%s", luma,
                 chroma);
        rows = "";
        for (int r = 0; r < height; r++) begin
            int count;
            count = 0;
            for (int x = 0; x < width; x++) count += filled[r*width+x];
            rows = {rows, $sformatf(" %0d", count)};
        end
        sizes = "";
        for (int s = 0; s < SECTIONS; s++)
            sizes = {sizes, $sformatf(" %s %0d,", section_name(s), fill_bytes[s])};
        $display("fill monitor: fill bytes:%s filled MBs per row:%s", sizes, rows);

        for (int s = 0; s < SECTIONS; s++) begin
            if (rewritten[s] != 0) begin
                u_top.fail($sformatf("fill monitor: the fill wrote %0d %s bytes that were written before it",
                                     rewritten[s], section_name(s)));
                ok = 1'b0;
            end
            if (bad_values[s] != 0) begin
                u_top.fail($sformatf("fill monitor: %0d %s bytes of the fill are not %0d",
                                     bad_values[s], section_name(s), fill_value(s)));
                ok = 1'b0;
            end
        end

        if (padding_bytes != 0) begin
            u_top.fail($sformatf("fill monitor: the fill wrote %0d bytes past the tiles of a row or slot",
                                 padding_bytes));
            ok = 1'b0;
        end

        if ((need & NEED_PART_ROW) != 0) begin
            if (fill_start < 0) begin
                u_top.fail($sformatf("fill monitor: no fill write after the earliest abort at cycle %0d",
                                     earliest_abort));
                ok = 1'b0;
            end else if (rows_in_part == 0) begin
                u_top.fail("fill monitor: no raw tile row was written in part before the fill");
                ok = 1'b0;
            end
        end

        // The engine counts every cycle once its ED has ended, so it aborts
        // within a budget of the later of its first record read and the last
        // ring write response
        if ((need & NEED_HELD) != 0) begin
            latest_abort = (first_record_read > last_ring_response ? first_record_read :
                            last_ring_response) + longint'(u_top.wd_limit_value) * mbs;
            $display("fill monitor: %0d responses held at the earliest abort %0d, latest abort %0d, release %0d",
                     held_at_abort, earliest_abort, latest_abort, u_hold.release_cycle);
            if (!u_hold.active || held_at_abort <= 0) begin
                u_top.fail("fill monitor: no write response was held at the earliest abort");
                ok = 1'b0;
            end else if (u_hold.release_cycle <= latest_abort) begin
                u_top.fail($sformatf("fill monitor: responses released at cycle %0d, before the latest abort at %0d",
                                     u_hold.release_cycle, latest_abort));
                ok = 1'b0;
            end
        end
        if (ok) u_top.pass();
    endtask

endmodule
