// ============================================================================
// lv_write_bounds_chk.sv : memory writes against the pictures in flight
// ============================================================================
`include "lv_defs.vh"

module lv_write_bounds_chk #(
    parameter int DW = 256,
    parameter int AW = 40,
    parameter int IW = 6
) (
    input logic clk,
    input logic rst_n,

    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [15:0] s_axil_awaddr,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [31:0] s_axil_wdata,

    input logic            m_axi_arvalid,
    input logic            m_axi_arready,
    input logic [  IW-1:0] m_axi_arid,
    input logic [  AW-1:0] m_axi_araddr,
    input logic [     7:0] m_axi_arlen,
    input logic            m_axi_rvalid,
    input logic            m_axi_rready,
    input logic [  IW-1:0] m_axi_rid,
    input logic [  DW-1:0] m_axi_rdata,
    input logic [     1:0] m_axi_rresp,
    input logic            m_axi_awvalid,
    input logic            m_axi_awready,
    input logic [  IW-1:0] m_axi_awid,
    input logic [  AW-1:0] m_axi_awaddr,
    input logic [     7:0] m_axi_awlen,
    input logic            m_axi_wvalid,
    input logic            m_axi_wready,
    input logic [  DW-1:0] m_axi_wdata,
    input logic [DW/8-1:0] m_axi_wstrb,

    input logic [`LV_MAX_ED-1:0]          ed_desc_wr_en,
    input logic [`LV_ED_DESC_BEAT_W-1:0] ed_desc_wr_beat
);

    localparam int BYTES = DW / 8;
    localparam int NUM_CTX = `LV_MAX_CTX;
    localparam int NUM_ED = `LV_MAX_ED;
    localparam int REPORT_LIMIT = 16;
    localparam longint PAGE = `LV_BUF_BASE_ALIGN;

    // Buffer writers by requester index
    localparam int CLASS_PIXEL = 0;
    localparam int CLASS_COMPRESSED = 1;

    // ------------------------------------------------------------------------
    // Register shadow from the AXI-Lite port
    // ------------------------------------------------------------------------
    longint             ring_base      [ NUM_ED];
    longint             ring_size      [ NUM_ED];
    longint             desc_base      [NUM_CTX];
    int unsigned        desc_size      [NUM_CTX];
    longint             stat_base      [NUM_CTX];
    int unsigned        stat_size      [NUM_CTX];
    int unsigned        stat_next      [NUM_CTX];
    int unsigned        desc_next      [NUM_CTX];

    logic        [15:0] lite_addr;
    logic        [31:0] lite_data;
    bit                 lite_addr_held;
    bit                 lite_data_held;

    function automatic void shadow_clear();
        for (int e = 0; e < NUM_ED; e++) begin
            ring_base[e] = 0;
            ring_size[e] = 0;
        end
        for (int c = 0; c < NUM_CTX; c++) begin
            desc_base[c] = 0;
            desc_size[c] = 0;
            stat_base[c] = 0;
            stat_size[c] = 0;
            stat_next[c] = 0;
            desc_next[c] = 0;
        end
    endfunction

    function automatic void shadow_write(logic [15:0] address, logic [31:0] value);
        int ctx;
        int offset;
        if (address >= `LV_R_RING0_BASE_LO &&
            address < `LV_R_RING0_BASE_LO + NUM_ED * `LV_R_RING_STRIDE) begin
            int ed;
            ed = (address - `LV_R_RING0_BASE_LO) / `LV_R_RING_STRIDE;
            case ((address - `LV_R_RING0_BASE_LO) % `LV_R_RING_STRIDE)
                0: ring_base[ed][31:0] = value;
                4: ring_base[ed][39:32] = value[7:0];
                8: ring_size[ed] = value;
                default: ;
            endcase
            return;
        end
        if (address < `LV_R_CTX_BASE) return;
        ctx = (address - `LV_R_CTX_BASE) / `LV_R_CTX_STRIDE;
        offset = (address - `LV_R_CTX_BASE) % `LV_R_CTX_STRIDE;
        if (ctx >= NUM_CTX) return;
        case (offset)
            `LV_RC_DESC_BASE_LO: desc_base[ctx][31:0] = value;
            `LV_RC_DESC_BASE_HI: desc_base[ctx][39:32] = value[7:0];
            `LV_RC_DESC_SIZE: begin
                desc_size[ctx] = value;
                desc_next[ctx] = 0;
            end
            `LV_RC_STAT_BASE_LO: stat_base[ctx][31:0] = value;
            `LV_RC_STAT_BASE_HI: stat_base[ctx][39:32] = value[7:0];
            `LV_RC_STAT_SIZE: begin
                stat_size[ctx] = value;
                stat_next[ctx] = 0;
            end
            default: ;
        endcase
    endfunction

    always @(posedge clk) begin
        if (!rst_n) begin
            lite_addr_held = 1'b0;
            lite_data_held = 1'b0;
            shadow_clear();
        end else begin
            if (s_axil_awvalid && s_axil_awready) begin
                lite_addr = s_axil_awaddr;
                lite_addr_held = 1'b1;
            end
            if (s_axil_wvalid && s_axil_wready) begin
                lite_data = s_axil_wdata;
                lite_data_held = 1'b1;
            end
            if (lite_addr_held && lite_data_held) begin
                shadow_write(lite_addr, lite_data);
                lite_addr_held = 1'b0;
                lite_data_held = 1'b0;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Pictures in flight, from their descriptor reads to their status writes
    // ------------------------------------------------------------------------
    typedef struct {
        int     ctx;
        int     index;
        longint base;
        longint width;
        longint height;
        bit     have_geometry;
        bit     have_base;
        int     ed;
        longint record;
        int     readers;
    } picture_t;

    picture_t pictures[$];

    typedef struct {
        int     ctx;
        int     index;
        longint offset;
        int     beats;
        int     beat;
    } desc_read_t;

    desc_read_t desc_reads[int][$];

    function automatic int find_picture(int ctx, int index);
        foreach (pictures[i]) if (pictures[i].ctx == ctx && pictures[i].index == index) return i;
        return -1;
    endfunction

    // Descriptor ring of an address, and its entry
    function automatic int desc_ring_of(logic [AW-1:0] address, output int entry,
                                        output longint offset);
        for (int c = 0; c < NUM_CTX; c++) begin
            if (desc_size[c] != 0 && longint'(address) >= desc_base[c] &&
                longint'(address) < desc_base[c] + longint'(desc_size[c]) * `LV_DESC_BYTES) begin
                entry  = int'((longint'(address) - desc_base[c]) / `LV_DESC_BYTES);
                offset = (longint'(address) - desc_base[c]) % `LV_DESC_BYTES;
                return c;
            end
        end
        entry  = 0;
        offset = 0;
        return -1;
    endfunction

    // Free-running index of a descriptor entry: flushed entries are skipped
    // unread, so the entry may lie ahead of the last one read.
    function automatic int free_index(int ctx, int entry);
        int ahead;
        ahead = (entry - int'(desc_next[ctx] % desc_size[ctx]) + int'(desc_size[ctx])) %
            int'(desc_size[ctx]);
        return int'((desc_next[ctx] + ahead) & 16'hFFFF);
    endfunction

    function automatic longint word_of(logic [DW-1:0] data, longint offset);
        return longint'(data[8*offset+:32]);
    endfunction

    // ------------------------------------------------------------------------
    // Picture buffer sections (interface specification, section 5.1)
    // ------------------------------------------------------------------------
    function automatic longint page_up(longint value);
        return (value + PAGE - 1) / PAGE * PAGE;
    endfunction

    // Whether a byte at this offset of the picture's buffer may be written by
    // the class; padding of raw tile rows and size header rows is excluded.
    function automatic bit allowed_in(picture_t picture, int kind, longint offset);
        longint w, h, pitch, header_pitch;
        longint raw_luma, raw_chroma, cmp_luma, cmp_chroma, hdr_luma, hdr_chroma, motion;
        w = picture.width;
        h = picture.height;
        pitch = (w + 3) / 4 * 256;
        header_pitch = (4 * w + 127) / 128 * 128;
        raw_luma = 0;
        raw_chroma = raw_luma + page_up(4 * h * pitch);
        cmp_luma = raw_chroma + page_up(2 * h * pitch);
        cmp_chroma = cmp_luma + page_up(4 * h * pitch);
        hdr_luma = cmp_chroma + page_up(2 * h * pitch);
        hdr_chroma = hdr_luma + page_up(4 * h * header_pitch);
        motion = hdr_chroma + page_up(2 * h * header_pitch);
        if (kind == CLASS_PIXEL) begin
            if (offset >= raw_luma && offset < raw_luma + 4 * h * pitch)
                return (offset - raw_luma) % pitch < 64 * w;
            if (offset >= raw_chroma && offset < raw_chroma + 2 * h * pitch)
                return (offset - raw_chroma) % pitch < 64 * w;
            return offset >= motion && offset < motion + `LV_MOTION_MB_BYTES * w * h;
        end
        if (kind == CLASS_COMPRESSED) begin
            if (offset >= cmp_luma && offset < cmp_luma + 4 * h * pitch) return 1'b1;
            if (offset >= cmp_chroma && offset < cmp_chroma + 2 * h * pitch) return 1'b1;
            if (offset >= hdr_luma && offset < hdr_luma + 4 * h * header_pitch)
                return (offset - hdr_luma) % header_pitch < 4 * w;
            if (offset >= hdr_chroma && offset < hdr_chroma + 2 * h * header_pitch)
                return (offset - hdr_chroma) % header_pitch < 4 * w;
            return 1'b0;
        end
        return 1'b0;
    endfunction

    // The picture in flight whose buffer holds the byte, or -1. With the
    // engine given, only a picture whose PIC record that engine has read.
    function automatic int picture_of(int kind, longint address, int engine);
        foreach (pictures[i]) begin
            if (pictures[i].have_geometry && pictures[i].have_base &&
                address >= pictures[i].base &&
                (engine < 0 || pictures[i].readers[engine]) &&
                allowed_in(
                    pictures[i], kind, address - pictures[i].base
                ))
                return i;
        end
        return -1;
    endfunction

    function automatic bit ring_byte_ok(int ed, longint address);
        if (ed >= NUM_ED || ring_size[ed] == 0) return 1'b0;
        return address >= ring_base[ed] && address < ring_base[ed] + ring_size[ed];
    endfunction

    // ------------------------------------------------------------------------
    // Write bursts: data beats are paired with addresses in address order
    // ------------------------------------------------------------------------
    typedef struct {
        logic [IW-1:0] id;
        longint        address;
        int            beats;
        longint        cycle;
    } burst_t;

    typedef struct {
        logic [DW-1:0]   data;
        logic [DW/8-1:0] strobe;
    } beat_t;

    burst_t bursts             [$];
    beat_t  beats              [$];
    int     burst_beat = 0;

    longint checked_beats = 0;
    longint outside_beats = 0;
    longint status_entries = 0;

    function automatic void report(string message);
        outside_beats++;
        if (outside_beats <= REPORT_LIMIT) $error("write bounds: %s", message);
    endfunction

    function automatic void status_write(burst_t burst, beat_t beat);
        int ctx;
        int index;
        int slot;
        ctx = -1;
        for (int c = 0; c < NUM_CTX; c++) begin
            if (stat_size[c] != 0 && burst.address >= stat_base[c] &&
                burst.address < stat_base[c] + longint'(stat_size[c]) * `LV_STATUS_BYTES)
                ctx = c;
        end
        if (ctx < 0) begin
            report($sformatf("status write at %010x outside every status ring", burst.address));
            return;
        end
        if (burst.address != stat_base[ctx] +
                longint'(stat_next[ctx] % stat_size[ctx]) * `LV_STATUS_BYTES ||
            burst.beats * BYTES != `LV_STATUS_BYTES) begin
            report($sformatf(
                   "ctx %0d status write at %010x, %0d beats, is not entry %0d",
                   ctx,
                   burst.address,
                   burst.beats,
                   stat_next[ctx]
                   ));
            return;
        end
        stat_next[ctx]++;
        status_entries++;
        index = int'(beat.data[15:0]);
        slot  = find_picture(ctx, index);
        // Every admitted picture passes through an ED; a rejected one does not
        if (slot >= 0 && pictures[slot].record < 0 &&
            beat.data[`LV_ST_W0_RESULT] != `LV_RESULT_REJECTED)
            report($sformatf("ctx %0d descriptor %0d ended with no PIC record followed", ctx,
                             index));
        if (slot >= 0) pictures.delete(slot);
    endfunction

    // ------------------------------------------------------------------------
    // Pictures of each engine
    // ------------------------------------------------------------------------
    // The scheduler copies the descriptor it is fetching into a free ED, which
    // then writes the PIC record, which starts on a 32-byte boundary, so the
    // first record beat after the copy holds it. A copy of a descriptor that is
    // then rejected is replaced by the ED's next copy. An engine runs
    // a picture once its record reads cover that PIC record. An engine that
    // reads ahead past its own picture's records may thereby be allowed the
    // next picture of the same ring too.
    int     ed_waiting[NUM_ED][$];   // ctx * 65536 + descriptor index
    int     fetch_key = -1;
    longint ed_read_cycle[NUM_ED][$];
    longint cycles = 0;

    always @(posedge clk) cycles <= cycles + 1;
    longint engine_beats = 0;
    longint records_found = 0;

    function automatic void record_write(int ed, longint address, beat_t beat, burst_t burst,
                                         int number);
        int key;
        int slot;
        logic [`LV_REC_WORD_W-1:0] header;
        // Bursts issued before the descriptor read belong to the last picture
        if (ed_waiting[ed].size() == 0 || burst.cycle <= ed_read_cycle[ed][0]) return;
        key  = ed_waiting[ed].pop_front();
        void'(ed_read_cycle[ed].pop_front());
        slot = find_picture(key / 65536, key % 65536);
        header = beat.data[`LV_REC_WORD_W-1:0];
        if (number != 0 || !(&beat.strobe[7:0]) || header[`LV_REC_TYPE] != `LV_REC_PIC) begin
            report($sformatf(
                   "ED %0d: first record write at %010x after its descriptor read is no PIC record",
                   ed, address));
            return;
        end
        if (slot >= 0) begin
            pictures[slot].record = address;
            records_found++;
        end
    endfunction

    function automatic void record_read(int engine, longint address, int beats);
        foreach (pictures[i]) begin
            if (pictures[i].record >= address && pictures[i].record < address + beats * BYTES)
                pictures[i].readers[engine] = 1'b1;
        end
    endfunction

    function automatic void check_beat(burst_t burst, int number, beat_t beat);
        int requester;
        int kind;
        int first;
        int last;
        int engine;
        int own;
        int other;
        longint address;
        bit ok;
        if (beat.strobe == '0) return;
        requester = int'(burst.id[IW-1:2]);
        address   = burst.address + number * BYTES;
        if (requester == `LV_WID_SCHED) begin
            if (number == 0) status_write(burst, beat);
            return;
        end
        first = -1;
        last  = -1;
        for (int b = 0; b < BYTES; b++) begin
            if (beat.strobe[b]) begin
                if (first < 0) first = b;
                last = b;
            end
        end
        checked_beats++;
        if (requester >= `LV_WID_REC_WR0 && requester < `LV_WID_REC_WR0 + NUM_ED) begin
            record_write(requester - `LV_WID_REC_WR0, address, beat, burst, number);
            ok = ring_byte_ok(requester - `LV_WID_REC_WR0, address + first) &&
                ring_byte_ok(requester - `LV_WID_REC_WR0, address + last) && pictures.size() != 0;
            if (!ok)
                report($sformatf(
                       "record write of ED %0d at %010x outside its ring%s",
                       requester - `LV_WID_REC_WR0,
                       address,
                       pictures.size() == 0 ? " with no picture in flight" : ""
                       ));
            return;
        end
        if (requester >= `LV_WID_WB0 && requester < `LV_WID_WB0 + `LV_MAX_RE) kind = CLASS_PIXEL;
        else if (requester >= `LV_WID_RC0 && requester < `LV_WID_RC0 + `LV_MAX_RE)
            kind = CLASS_COMPRESSED;
        else begin
            report($sformatf(
                   "write at %010x by requester %0d, which writes nothing", address, requester));
            return;
        end
        // Sections are aligned to whole beats, and header rows keep their used
        // bytes at the start, so the first and last strobed bytes decide.
        engine = requester - (kind == CLASS_PIXEL ? `LV_WID_WB0 : `LV_WID_RC0);
        ok = picture_of(kind, address + first, -1) >= 0 && picture_of(kind, address + last, -1) >= 0;
        if (!ok) begin
            report($sformatf(
                   "%s write of RE %0d at %010x, strobe %h, outside the buffers of the %0d pictures in flight",
                   kind == CLASS_PIXEL ? "raw or motion" : "compressed or header",
                   engine,
                   address,
                   beat.strobe,
                   pictures.size()
                   ));
            return;
        end
        // The writing engine's own picture: one whose records it has read
        own = picture_of(kind, address + first, engine);
        if (own < 0 || picture_of(kind, address + last, engine) != own) begin
            other = picture_of(kind, address + first, -1);
            report($sformatf(
                   "%s write of RE %0d at %010x, strobe %h, into the buffer of ctx %0d descriptor %0d, whose records RE %0d has not read",
                   kind == CLASS_PIXEL ? "raw or motion" : "compressed or header",
                   engine,
                   address,
                   beat.strobe,
                   pictures[other].ctx,
                   pictures[other].index,
                   engine
                   ));
            return;
        end
        engine_beats++;
    endfunction

    function automatic void apply_writes();
        while (bursts.size() != 0 && beats.size() != 0) begin
            beat_t beat;
            beat = beats.pop_front();
            check_beat(bursts[0], burst_beat, beat);
            burst_beat++;
            if (burst_beat == bursts[0].beats) begin
                void'(bursts.pop_front());
                burst_beat = 0;
            end
        end
    endfunction

    // ------------------------------------------------------------------------
    // Descriptor reads and write bursts
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (!rst_n) begin
            pictures.delete();
            desc_reads.delete();
            foreach (ed_waiting[e]) ed_waiting[e].delete();
            foreach (ed_read_cycle[e]) ed_read_cycle[e].delete();
            fetch_key = -1;
            bursts.delete();
            beats.delete();
            burst_beat = 0;
        end else begin
            for (int e = 0; e < NUM_ED; e++) begin
                if (ed_desc_wr_en[e] && ed_desc_wr_beat == 0 && fetch_key >= 0) begin
                    int slot;
                    slot = find_picture(fetch_key / 65536, fetch_key % 65536);
                    if (slot >= 0) pictures[slot].ed = e;
                    ed_waiting[e].delete();
                    ed_read_cycle[e].delete();
                    ed_waiting[e].push_back(fetch_key);
                    ed_read_cycle[e].push_back(cycles);
                end
            end
            if (m_axi_arvalid && m_axi_arready && m_axi_arid[IW-1:2] >= `LV_RID_REC_RD0 &&
                m_axi_arid[IW-1:2] < `LV_RID_REC_RD0 + `LV_MAX_RE)
                record_read(int'(m_axi_arid[IW-1:2]) - `LV_RID_REC_RD0, longint'(m_axi_araddr),
                            int'(m_axi_arlen) + 1);
            if (m_axi_arvalid && m_axi_arready && m_axi_arid[IW-1:2] == `LV_RID_SCHED) begin
                desc_read_t read;
                int entry;
                longint offset;
                read.ctx = desc_ring_of(m_axi_araddr, entry, offset);
                read.offset = offset;
                read.beats = int'(m_axi_arlen) + 1;
                read.beat = 0;
                read.index = 0;
                if (read.ctx >= 0) begin
                    read.index = free_index(read.ctx, entry);
                    if (offset == 0) begin
                        picture_t picture;
                        picture.ctx = read.ctx;
                        picture.index = read.index;
                        picture.base = 0;
                        picture.width = 0;
                        picture.height = 0;
                        picture.have_geometry = 1'b0;
                        picture.have_base = 1'b0;
                        picture.ed = -1;
                        picture.record = -1;
                        picture.readers = 0;
                        pictures.push_back(picture);
                        desc_next[read.ctx] = (read.index + 1) & 16'hFFFF;
                        fetch_key = read.ctx * 65536 + read.index;
                    end
                end
                desc_reads[int'(m_axi_arid)].push_back(read);
            end
            if (m_axi_rvalid && m_axi_rready && m_axi_rid[IW-1:2] == `LV_RID_SCHED &&
                desc_reads.exists(
                    int'(m_axi_rid)
                ) && desc_reads[int'(m_axi_rid)].size() != 0) begin
                desc_read_t read;
                longint first;
                int slot;
                read  = desc_reads[int'(m_axi_rid)][0];
                first = read.offset + read.beat * BYTES;
                slot  = read.ctx >= 0 ? find_picture(read.ctx, read.index) : -1;
                // An error response leaves the words zero, and the picture is rejected
                if (slot >= 0 && m_axi_rresp == 2'b00) begin
                    if (`LV_D_GEOMETRY >= first && `LV_D_GEOMETRY < first + BYTES) begin
                        longint geometry;
                        geometry = word_of(m_axi_rdata, `LV_D_GEOMETRY - first);
                        pictures[slot].width = geometry & 16'hFFFF;
                        pictures[slot].height = (geometry >> 16) & 16'hFFFF;
                        pictures[slot].have_geometry = 1'b1;
                    end
                    if (`LV_D_OUT_BASE_LO >= first && `LV_D_OUT_BASE_LO < first + BYTES) begin
                        pictures[slot].base[31:0] = word_of(m_axi_rdata, `LV_D_OUT_BASE_LO - first);
                        pictures[slot].have_base = 1'b1;
                    end
                    if (`LV_D_OUT_BASE_HI >= first && `LV_D_OUT_BASE_HI < first + BYTES)
                        pictures[slot].base[39:32] = word_of(
                            m_axi_rdata, `LV_D_OUT_BASE_HI - first
                        ) & 8'hFF;
                end
                desc_reads[int'(m_axi_rid)][0].beat++;
                if (read.beat + 1 == read.beats) void'(desc_reads[int'(m_axi_rid)].pop_front());
            end

            // Descriptor data are taken before the writes of the same cycle,
            // so a picture is in flight before its first write is checked.
            if (m_axi_awvalid && m_axi_awready) begin
                burst_t burst;
                burst.id = m_axi_awid;
                burst.address = longint'(m_axi_awaddr);
                burst.beats = int'(m_axi_awlen) + 1;
                burst.cycle = cycles;
                bursts.push_back(burst);
            end
            if (m_axi_wvalid && m_axi_wready) begin
                beat_t beat;
                beat.data   = m_axi_wdata;
                beat.strobe = m_axi_wstrb;
                beats.push_back(beat);
            end
            apply_writes();
        end
    end

    final
        $display(
            "write bounds: %0d beats checked, %0d outside, %0d status entries, %0d PIC records found, %0d engine beats in their own picture",
            checked_beats,
            outside_beats,
            status_entries,
            records_found,
            engine_beats
        );

endmodule
