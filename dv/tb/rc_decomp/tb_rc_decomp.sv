// ============================================================================
// tb_rc_decomp.sv : decompressor and row code round trip against the model
// ============================================================================
`include "lv_defs.vh"

// ----------------------------------------------------------------------------
// Row coders into row decoders, with the round trip as concurrent assertions
// ----------------------------------------------------------------------------
module rc_roundtrip (
    input logic         clk,
    input logic         rst_n,
    input logic         tile_valid,
    input logic [511:0] tile,
    output int unsigned coded_tiles,
    output int unsigned raw_tiles,
    output int unsigned failures
);
    localparam int LATENCY = 4;

    logic [3:0] coded_valid;
    logic [8:0] coded_length[4];
    logic [2:0] coded_k[4];
    logic [127:0] coded_bits[4];
    logic [3:0] row_ready;
    logic [3:0] row_valid;
    logic [3:0] row_bad;
    logic [127:0] rows[4];
    logic [511:0] sent[$];

    for (genvar r = 0; r < 4; r++) begin : g_row
        lv_rc_row_enc u_enc (
            .clk     (clk),
            .rst_n   (rst_n),
            .s_valid (tile_valid),
            .s_row   (tile[128*r+:128]),
            .m_valid (coded_valid[r]),
            .m_k     (coded_k[r]),
            .m_length(coded_length[r]),
            .m_code  (coded_bits[r])
        );

        lv_rc_row_dec u_dec (
            .clk     (clk),
            .rst_n   (rst_n),
            .s_valid (coded_valid[r] && coded_length[r] <= 128),
            .s_ready (row_ready[r]),
            .s_code  (coded_bits[r]),
            .s_length(coded_length[r][7:0]),
            .m_valid (row_valid[r]),
            .m_ready (1'b1),
            .m_row   (rows[r]),
            .m_bad   (row_bad[r])
        );
    end

    wire [10:0] total = coded_length[0] + coded_length[1] + coded_length[2] + coded_length[3];
    wire coded_tile = (coded_length[0] <= 128) && (coded_length[1] <= 128) &&
        (coded_length[2] <= 128) && (coded_length[3] <= 128) && (total < 512);

    // The tile that entered LATENCY cycles before a coder output
    logic [511:0] delayed[LATENCY];
    // The last element as a packed signal, so $past takes a vector
    logic [511:0] delayed_last;
    assign delayed_last = delayed[LATENCY-1];
    logic [511:0] expected_reg;
    logic expect_reg = 1'b0;
    always @(posedge clk) begin
        delayed[0] <= tile;
        for (int i = 1; i < LATENCY; i++) delayed[i] <= delayed[i-1];
        if (coded_valid[0] && coded_tile) expected_reg <= delayed[LATENCY-1];
        if (!rst_n) expect_reg <= 1'b0;
        else if (coded_valid[0]) expect_reg <= coded_tile;
        if (rst_n && coded_valid[0]) begin
            if (coded_tile) coded_tiles++;
            else raw_tiles++;
        end
    end

    // F4: a coded tile comes back exactly, with no bad row
    a_round_trip : assert property (@(posedge clk) disable iff (!rst_n)
        coded_valid[0] && coded_tile |-> ##16 row_valid == 4'hF && row_bad == 4'h0 &&
            {rows[3], rows[2], rows[1], rows[0]} == $past(delayed_last, 16))
    else failures++;
    a_row_bounds : assert property (@(posedge clk) disable iff (!rst_n)
        coded_valid[0] |-> coded_length[0] >= 26 && coded_length[0] <= 176 &&
            coded_bits[0][127:125] == coded_k[0])
    else failures++;
    a_decoders_free : assert property (@(posedge clk) disable iff (!rst_n)
        coded_valid[0] && coded_tile |-> row_ready == 4'hF)
    else failures++;
endmodule

module tb_rc_decomp;
    localparam int WATCHDOG = 200000;
    localparam logic [39:0] BASE = 40'h00_2345_6000;

    logic clk = 1'b0;
    logic rst_n = 1'b0;
    always #1 clk = ~clk;

    int unsigned errors = 0;
    int unsigned checks = 0;
    longint unsigned cycles = 0;
    always @(posedge clk) cycles <= cycles + 1;

    task automatic fail(string text);
        errors++;
        if (errors <= 40) $error("%s", text);
    endtask

    // ------------------------------------------------------------------------
    // Generator outputs: tiles, compressed image, damage and model decode
    // ------------------------------------------------------------------------
    string out_dir;
    int width_mbs;
    int height_mbs;
    int tile_pitch;
    int header_pitch;
    logic [31:0] comp_luma;
    logic [31:0] comp_chroma;
    logic [31:0] header_luma;
    logic [31:0] header_chroma;
    logic [31:0] buffer_size;
    logic [511:0] tile_data[0:1][0:255][0:31];
    logic [511:0] decode_data[0:1][0:255][0:31];
    bit decode_bad[0:1][0:255][0:31];
    byte unsigned mem[longint];

    // Reads of each tile from the format model, for both pictures
    logic [31:0] header_sector[1:2][0:1][0:255][0:31];
    logic [31:0] data_offset[1:2][0:1][0:255][0:31];
    int data_beats[1:2][0:1][0:255][0:31];
    logic [511:0] decode2_data[0:1][0:255][0:31];
    longint unsigned pic2_offset[$];
    byte unsigned pic2_byte[$];

    function automatic longint align4k(longint value);
        return (value + 4095) & ~longint'(4095);
    endfunction

    task automatic load();
        int fd;
        int plane;
        int row;
        int x;
        int bad;
        logic [511:0] data;
        longint offset;
        int value;
        longint chroma;
        fd = $fopen({out_dir, "/params.txt"}, "r");
        void'($fscanf(fd, "%d %d %d %d %h %h %h %h %h", width_mbs, height_mbs, tile_pitch,
                      header_pitch, comp_luma, comp_chroma, header_luma, header_chroma,
                      buffer_size));
        $fclose(fd);
        chroma = align4k(4 * height_mbs * tile_pitch);
        fd = $fopen({out_dir, "/tiles.hex"}, "r");
        while ($fscanf(fd, "%d %d %d %h", plane, row, x, data) == 4) begin
            tile_data[plane][row][x] = data;
            for (int b = 0; b < 64; b++)
                mem[BASE + (plane ? chroma : 0) + row * tile_pitch + 64 * x + b] = data[8*b+:8];
        end
        $fclose(fd);
        fd = $fopen({out_dir, "/comp.hex"}, "r");
        while ($fscanf(fd, "%h %h", offset, value) == 2) mem[BASE + offset] = byte'(value);
        $fclose(fd);
        fd = $fopen({out_dir, "/corrupt.hex"}, "r");
        while ($fscanf(fd, "%h %h", offset, value) == 2) mem[BASE + offset] = byte'(value);
        $fclose(fd);
        fd = $fopen({out_dir, "/decode.hex"}, "r");
        while ($fscanf(fd, "%d %d %d %d %h", plane, row, x, bad, data) == 5) begin
            decode_data[plane][row][x] = data;
            decode_bad[plane][row][x] = bad[0];
        end
        $fclose(fd);
        load_reads(1, {out_dir, "/reads1.txt"});
        load_reads(2, {out_dir, "/reads2.txt"});
        fd = $fopen({out_dir, "/decode2.hex"}, "r");
        while ($fscanf(fd, "%d %d %d %d %h", plane, row, x, bad, data) == 5)
            decode2_data[plane][row][x] = data;
        $fclose(fd);
        fd = $fopen({out_dir, "/pic2.hex"}, "r");
        while ($fscanf(fd, "%h %h", offset, value) == 2) begin
            pic2_offset.push_back(offset);
            pic2_byte.push_back(byte'(value));
        end
        $fclose(fd);
    endtask

    task automatic load_reads(int picture, string path);
        int fd;
        int plane;
        int row;
        int x;
        int beats;
        logic [31:0] sector;
        logic [31:0] offset;
        int count;
        fd = $fopen(path, "r");
        count = 0;
        while ($fscanf(fd, "%d %d %d %h %h %d", plane, row, x, sector, offset, beats) == 6) begin
            header_sector[picture][plane][row][x] = sector;
            data_offset[picture][plane][row][x] = offset;
            data_beats[picture][plane][row][x] = beats;
            count++;
        end
        $fclose(fd);
        if (count == 0) fail({"no tile reads in ", path});
    endtask

    // ------------------------------------------------------------------------
    // Unit under test
    // ------------------------------------------------------------------------
    logic                     rc_enable = 1'b1;
    logic                     start_valid = 1'b0;
    logic                     ref_wr_valid = 1'b0;
    logic [    `LV_DPB_W-1:0] ref_wr_index = '0;
    logic                     ref_wr_compressed = 1'b0;
    logic                     arvalid = 1'b0;
    logic                     arready;
    logic [     `LV_RT_W-1:0] artile = '0;
    logic [ `LV_REF_ID_W-1:0] arid = '0;
    logic                     rvalid;
    logic                     rready = 1'b1;
    logic                     rlast;
    logic [   `LV_MEM_DW-1:0] rdata;
    logic [   `LV_RESP_W-1:0] rresp;
    logic [ `LV_REF_ID_W-1:0] rid;
    logic                     l2_arvalid;
    logic                     l2_arready = 1'b0;
    logic [   `LV_ADDR_W-1:0] l2_araddr;
    logic [`LV_MEM_LEN_W-1:0] l2_arlen;
    logic [`LV_MEM_LID_W-1:0] l2_arid;
    logic                     l2_rvalid = 1'b0;
    logic                     l2_rlast = 1'b0;
    logic [   `LV_MEM_DW-1:0] l2_rdata = '0;
    logic [`LV_MEM_LID_W-1:0] l2_rid = '0;
    logic                     decomp_error;

    lv_rc_decomp u_dut (
        .clk              (clk),
        .rst_n            (rst_n),
        .rc_enable        (rc_enable),
        .start_valid      (start_valid),
        .start_width_mbs  (`LV_MBX_W'(width_mbs)),
        .start_height_mbs (`LV_MBY_W'(height_mbs)),
        .ref_wr_valid     (ref_wr_valid),
        .ref_wr_index     (ref_wr_index),
        .ref_wr_base      (BASE),
        .ref_wr_present   (1'b1),
        .ref_wr_compressed(ref_wr_compressed),
        .s_ref_arvalid    (arvalid),
        .s_ref_arready    (arready),
        .s_ref_araddr     ('0),
        .s_ref_arlen      (3'd1),
        .s_ref_arid       (arid),
        .s_ref_artile     (artile),
        .s_ref_rvalid     (rvalid),
        .s_ref_rready     (rready),
        .s_ref_rlast      (rlast),
        .s_ref_rdata      (rdata),
        .s_ref_rresp      (rresp),
        .s_ref_rid        (rid),
        .m_l2_arvalid     (l2_arvalid),
        .m_l2_arready     (l2_arready),
        .m_l2_araddr      (l2_araddr),
        .m_l2_arlen       (l2_arlen),
        .m_l2_arid        (l2_arid),
        .m_l2_rvalid      (l2_rvalid),
        .m_l2_rready      (),
        .m_l2_rlast       (l2_rlast),
        .m_l2_rdata       (l2_rdata),
        .m_l2_rresp       (2'b00),
        .m_l2_rid         (l2_rid),
        .decomp_error     (decomp_error)
    );

    // ------------------------------------------------------------------------
    // L2 model: in-order beats after a latency, every read inside its block
    // ------------------------------------------------------------------------
    int ready_pct = 70;
    int latency = 40;
    typedef struct {
        logic [39:0] addr;
        int beat;
        int beats;
        logic [1:0] id;
        longint due;
    } read_t;
    read_t reads[$];
    int l2_reads = 0;

    // ------------------------------------------------------------------------
    // Reads the model expects: tile data and raw tiles in request order, and
    // header sectors of the tiles asked for
    // ------------------------------------------------------------------------
    typedef struct {
        logic [39:0] addr;
        int beats;
    } expect_read_t;
    expect_read_t want_data[$];
    expect_read_t want_raw[$];
    int sector_asked[longint];
    int header_reads = 0;
    int data_reads = 0;
    int gray_no_read = 0;

    function automatic longint raw_tile_address(int plane, int row, int x);
        return BASE + (plane ? align4k(4 * height_mbs * tile_pitch) : 0) + row * tile_pitch + 64 * x;
    endfunction

    // picture 0 is the raw plane
    function automatic void expect_tile_reads(int picture, int plane, int row, int x);
        if (picture == 0) begin
            want_raw.push_back('{raw_tile_address(plane, row, x), 2});
        end else begin
            sector_asked[BASE + header_sector[picture][plane][row][x]] = 1;
            if (data_beats[picture][plane][row][x] > 0)
                want_data.push_back('{BASE + data_offset[picture][plane][row][x],
                                      data_beats[picture][plane][row][x]});
            else gray_no_read++;
        end
    endfunction

    task automatic check_l2_read(logic [39:0] addr, int beats, logic [1:0] id);
        expect_read_t want;
        if (id == 2'd0) begin
            header_reads++;
            if (beats != 1 || !sector_asked.exists(addr))
                fail($sformatf("header read %h of %0d beats is no sector of a tile asked for",
                               addr, beats));
            else checks++;
        end else if (id == 2'd1 || id == 2'd3) begin
            if (id == 2'd1 && want_data.size() == 0) begin
                fail($sformatf("tile data read %h with no tile whose header allows one", addr));
                return;
            end
            if (id == 2'd3 && want_raw.size() == 0) begin
                fail($sformatf("raw read %h with no raw tile asked for", addr));
                return;
            end
            want = (id == 2'd1) ? want_data.pop_front() : want_raw.pop_front();
            data_reads += (id == 2'd1);
            if (addr != want.addr || beats != want.beats)
                fail($sformatf("%s read %h of %0d beats, expected %h of %0d beats",
                               id == 2'd1 ? "tile data" : "raw tile", addr, beats, want.addr,
                               want.beats));
            else checks++;
        end else begin
            fail($sformatf("read %h on local ID %0d", addr, id));
        end
    endtask

    always @(posedge clk) begin
        if (!rst_n) l2_arready <= 1'b0;
        else l2_arready <= $urandom_range(99) < ready_pct;
        if (rst_n && l2_arvalid && l2_arready) begin
            l2_reads++;
            if (l2_araddr[4:0] != 0 || l2_araddr[7:0] + 32 * (l2_arlen + 1) > 256)
                fail($sformatf("read %h of %0d beats leaves its 256-byte block", l2_araddr,
                               l2_arlen + 1));
            if (l2_araddr < BASE || l2_araddr + 32 * (l2_arlen + 1) > BASE + buffer_size)
                fail($sformatf("read %h outside the buffer", l2_araddr));
            check_l2_read(l2_araddr, l2_arlen + 1, l2_arid);
            reads.push_back('{l2_araddr, 0, l2_arlen + 1, l2_arid, cycles + latency});
        end
    end

    always @(posedge clk) begin
        l2_rvalid <= 1'b0;
        if (rst_n && reads.size() > 0 && reads[0].due <= cycles &&
            $urandom_range(99) < ready_pct) begin
            for (int b = 0; b < 32; b++)
                l2_rdata[8*b+:8] <= mem.exists(reads[0].addr + 32 * reads[0].beat + b) ?
                    mem[reads[0].addr + 32 * reads[0].beat + b] : 8'h00;
            l2_rvalid <= 1'b1;
            l2_rid <= reads[0].id;
            l2_rlast <= (reads[0].beat == reads[0].beats - 1);
            if (reads[0].beat == reads[0].beats - 1) void'(reads.pop_front());
            else reads[0].beat++;
        end
    end

    // ------------------------------------------------------------------------
    // Tile reads and their answers in order
    // ------------------------------------------------------------------------
    typedef struct {
        logic [511:0] data;
        logic [`LV_REF_ID_W-1:0] id;
        bit bad;
        int plane;
        int row;
        int x;
        int position;
    } want_t;
    want_t wants[$];
    want_t id_wants[int];
    bit by_id = 1'b0;
    int answered_last = -1;
    int out_of_order = 0;
    logic [255:0] first_beat;
    int bad_seen = 0;
    int bad_expected = 0;
    int answered = 0;

    always @(posedge clk) if (rst_n && decomp_error) bad_seen++;

    always @(posedge clk) begin
        if (rst_n && rvalid && rready) begin
            if (!rlast) begin
                first_beat <= rdata;
            end else if (by_id) begin
                if (!id_wants.exists(int'(rid))) begin
                    fail($sformatf("answer with ID %0d, which no read in flight has", rid));
                end else begin
                    want_t want;
                    want = id_wants[int'(rid)];
                    id_wants.delete(int'(rid));
                    answered++;
                    if (want.position < answered_last) out_of_order++;
                    else answered_last = want.position;
                    if ({rdata, first_beat} !== want.data || rresp != 2'b00)
                        fail($sformatf("ID %0d, plane %0d row %0d tile %0d: expected %h, seen %h resp %0d",
                                       rid, want.plane, want.row, want.x, want.data,
                                       {rdata, first_beat}, rresp));
                    else checks++;
                end
            end else if (wants.size() == 0) begin
                fail("answer without a read");
            end else begin
                want_t want;
                want = wants.pop_front();
                answered++;
                if ({rdata, first_beat} !== want.data || rid != want.id || rresp != 2'b00)
                    fail($sformatf("plane %0d row %0d tile %0d: expected %h id %0d, seen %h id %0d resp %0d",
                                   want.plane, want.row, want.x, want.data, want.id,
                                   {rdata, first_beat}, rid, rresp));
                else checks++;
            end
        end
    end

    task automatic set_entry(int index, bit compressed);
        ref_wr_valid <= 1'b1;
        ref_wr_index <= `LV_DPB_W'(index);
        ref_wr_compressed <= compressed;
        @(posedge clk);
        ref_wr_valid <= 1'b0;
        // An idle cycle follows each write, so a second call never clears and
        // sets the valid in one time step. Verilator applied those two
        // nonblocking assignments out of order and lost the write.
        @(posedge clk);
    endtask

    // Every tile of the picture once, in a shuffled order
    task automatic read_all(int entry, bit expect_raw);
        int order[$];
        longint start;
        for (int p = 0; p < 2; p++)
            for (int r = 0; r < (p ? 2 : 4) * height_mbs; r++)
                for (int x = 0; x < width_mbs; x++) order.push_back(p * 65536 + r * 256 + x);
        order.shuffle();
        bad_seen = 0;
        bad_expected = 0;
        answered = 0;
        foreach (order[i]) begin
            int p;
            int r;
            int x;
            want_t want;
            p = order[i] / 65536;
            r = (order[i] / 256) % 256;
            x = order[i] % 256;
            want.data = expect_raw ? tile_data[p][r][x] : decode_data[p][r][x];
            want.bad = !expect_raw && decode_bad[p][r][x];
            expect_tile_reads(expect_raw ? 0 : 1, p, r, x);
            bad_expected += want.bad;
            want.plane = p;
            want.row = r;
            want.x = x;
            want.id = `LV_REF_ID_W'($urandom_range(255));
            arvalid <= 1'b1;
            arid <= want.id;
            artile <= '0;
            artile[`LV_RT_ROW] <= 11'(r);
            artile[`LV_RT_X] <= 9'(x);
            artile[`LV_RT_PLANE] <= p[0];
            artile[`LV_RT_ENTRY] <= 4'(entry);
            wants.push_back(want);
            @(posedge clk);
            while (!arready) @(posedge clk);
        end
        // The valid is cleared once after the last read, for the reason given
        // at set_entry
        arvalid <= 1'b0;
        start = cycles;
        while (answered < order.size() && cycles - start < WATCHDOG) @(posedge clk);
        if (answered < order.size()) fail("decompressor did not answer: cycle watchdog");
        repeat (4) @(posedge clk);
        if (bad_seen != bad_expected)
            fail($sformatf("%0d bad tiles flagged, %0d expected", bad_seen, bad_expected));
        else checks++;
        check_reads_done("read_all");
        $display("decompressor: %0d tiles, %0d bad, %0d L2 reads", order.size(), bad_seen, l2_reads);
    endtask

    task automatic check_reads_done(string phase);
        if (want_data.size() != 0 || want_raw.size() != 0)
            fail($sformatf("%s: %0d tile data and %0d raw reads expected and not seen", phase,
                           want_data.size(), want_raw.size()));
        else checks++;
        want_data.delete();
        want_raw.delete();
    endtask

    // ------------------------------------------------------------------------
    // Listed tiles, each entry * 2^20 + plane * 2^16 + row * 2^8 + column.
    // Picture 0 reads raw, 1 the damaged copy and 2 the second picture. With
    // by_id set every read in flight has its own ID and answers are matched
    // by ID in any order.
    // ------------------------------------------------------------------------
    task automatic read_tiles(string phase, int list[$], int compressed_picture, bit match_id);
        longint start;
        int ids[$];
        bad_seen = 0;
        bad_expected = 0;
        answered = 0;
        answered_last = -1;
        out_of_order = 0;
        by_id = match_id;
        foreach (list[i]) begin
            int entry;
            int p;
            int r;
            int x;
            int picture;
            want_t want;
            entry = list[i] / (1 << 20);
            p = (list[i] / 65536) % 16;
            r = (list[i] / 256) % 256;
            x = list[i] % 256;
            picture = (entry == 3 && rc_enable) ? compressed_picture : 0;
            want.data = picture == 0 ? tile_data[p][r][x] :
                picture == 1 ? decode_data[p][r][x] : decode2_data[p][r][x];
            want.bad = picture == 1 && decode_bad[p][r][x];
            bad_expected += want.bad;
            want.plane = p;
            want.row = r;
            want.x = x;
            want.position = i;
            if (match_id) begin
                // an ID no read in flight holds
                ids.delete();
                while (ids.size() == 0) begin
                    for (int id = 0; id < 256; id++) if (!id_wants.exists(id)) ids.push_back(id);
                    if (ids.size() == 0) @(posedge clk);
                end
                want.id = `LV_REF_ID_W'(ids[$urandom_range(ids.size() - 1)]);
                id_wants[int'(want.id)] = want;
            end else begin
                want.id = `LV_REF_ID_W'($urandom_range(255));
                wants.push_back(want);
            end
            expect_tile_reads(picture, p, r, x);
            arvalid <= 1'b1;
            arid <= want.id;
            artile <= '0;
            artile[`LV_RT_ROW] <= 11'(r);
            artile[`LV_RT_X] <= 9'(x);
            artile[`LV_RT_PLANE] <= p[0];
            artile[`LV_RT_ENTRY] <= 4'(entry);
            @(posedge clk);
            while (!arready) @(posedge clk);
        end
        arvalid <= 1'b0;
        start = cycles;
        while (answered < list.size() && cycles - start < WATCHDOG) @(posedge clk);
        if (answered < list.size()) fail({phase, ": decompressor did not answer: cycle watchdog"});
        repeat (4) @(posedge clk);
        by_id = 1'b0;
        if (bad_seen != bad_expected)
            fail($sformatf("%s: %0d bad tiles flagged, %0d expected", phase, bad_seen,
                           bad_expected));
        else checks++;
        check_reads_done(phase);
        $display("%s: %0d tiles, %0d bad, %0d answered out of request order", phase, list.size(),
                 bad_seen, out_of_order);
    endtask

    // Every tile of the listed rows, shuffled
    function automatic void rows_of(ref int list[$], input int entry, input int plane,
                                    input int first_row, input int rows);
        for (int r = first_row; r < first_row + rows; r++)
            for (int x = 0; x < width_mbs; x++)
                list.push_back(entry * (1 << 20) + plane * 65536 + r * 256 + x);
    endfunction

    function automatic int sectors_of(int list[$], int picture);
        int sectors[longint];
        foreach (list[i])
            sectors[header_sector[picture][(list[i] / 65536) % 16][(list[i] / 256) % 256]
                    [list[i] % 256]] = 1;
        return sectors.num();
    endfunction

    task automatic start_picture();
        start_valid <= 1'b1;
        @(posedge clk);
        start_valid <= 1'b0;
        repeat (10) @(posedge clk);
    endtask

    task automatic expect_header_reads(string phase, int first_count, int model_count);
        if (header_reads - first_count != model_count)
            fail($sformatf("%s: %0d header reads, the model expects %0d", phase,
                           header_reads - first_count, model_count));
        else checks++;
        $display("%s: %0d header reads", phase, header_reads - first_count);
    endtask

    // ------------------------------------------------------------------------
    // Header cache, answers by ID, and a buffer reused by a new picture
    // ------------------------------------------------------------------------
    task automatic cache_phases();
        int rows[$];
        int more[$];
        int mixed[$];
        int first_count;
        // twelve header sectors, fewer than the cache holds, so nothing is replaced
        rows_of(rows, 3, 0, 0, 3);
        rows_of(rows, 3, 0, 4, 1);
        rows_of(rows, 3, 1, 0, 2);
        rows_of(more, 3, 0, 6, 1);

        // misses after a picture start, then hits on every sector
        start_picture();
        first_count = header_reads;
        rows.shuffle();
        read_tiles("header_miss", rows, 1, 1'b0);
        expect_header_reads("header_miss", first_count, sectors_of(rows, 1));
        first_count = header_reads;
        rows.shuffle();
        read_tiles("header_hit", rows, 1, 1'b0);
        expect_header_reads("header_hit", first_count, 0);
        first_count = header_reads;
        read_tiles("header_more", more, 1, 1'b0);
        expect_header_reads("header_more", first_count, sectors_of(more, 1));

        // compressed, gray and raw tiles mixed, each read with its own ID
        rows_of(mixed, 3, 0, 0, 8);
        rows_of(mixed, 5, 0, 0, 8);
        rows_of(mixed, 3, 1, 0, 4);
        rows_of(mixed, 5, 1, 0, 4);
        mixed.shuffle();
        read_tiles("by_id", mixed, 1, 1'b1);

        // the buffer holds a new picture at the next start: no header of the
        // first picture may be used, though the cache held the same sectors
        rows.shuffle();
        read_tiles("before_reuse", rows, 1, 1'b0);
        foreach (pic2_offset[i]) mem[BASE + pic2_offset[i]] = pic2_byte[i];
        start_picture();
        first_count = header_reads;
        rows.shuffle();
        read_tiles("buffer_reuse", rows, 2, 1'b0);
        expect_header_reads("buffer_reuse", first_count, sectors_of(rows, 2));
    endtask

    // ------------------------------------------------------------------------
    // Round trip of random tiles
    // ------------------------------------------------------------------------
    logic rt_valid = 1'b0;
    logic [511:0] rt_tile = '0;
    int unsigned rt_coded;
    int unsigned rt_raw;
    int unsigned rt_failures;

    rc_roundtrip u_roundtrip (
        .clk        (clk),
        .rst_n      (rst_n),
        .tile_valid (rt_valid),
        .tile       (rt_tile),
        .coded_tiles(rt_coded),
        .raw_tiles  (rt_raw),
        .failures   (rt_failures)
    );

    task automatic round_trip(int count);
        for (int n = 0; n < count; n++) begin
            int spread;
            int base;
            spread = n % 7 == 6 ? 256 : (1 << (n % 7));
            base = $urandom_range(255);
            for (int b = 0; b < 64; b++) begin
                int value;
                value = base + $urandom_range(2 * spread) - spread;
                rt_tile[8*b+:8] <= 8'(value < 0 ? 0 : value > 255 ? 255 : value);
            end
            rt_valid <= 1'b1;
            @(posedge clk);
            rt_valid <= 1'b0;
            repeat (17) @(posedge clk);
        end
        repeat (24) @(posedge clk);
        $display("round trip: %0d coded and %0d raw tiles", rt_coded, rt_raw);
        if (rt_coded == 0 || rt_raw == 0) fail("round trip saw no coded or no raw tile");
        else if (rt_failures != 0) fail($sformatf("round trip: %0d assertion failures", rt_failures));
        else checks += rt_coded;
    endtask

    // ------------------------------------------------------------------------
    // Main
    // ------------------------------------------------------------------------
    initial begin
        if (!$value$plusargs("out_dir=%s", out_dir)) out_dir = ".";
        load();
        repeat (8) @(posedge clk);
        rst_n <= 1'b1;
        repeat (2) @(posedge clk);
        start_valid <= 1'b1;
        @(posedge clk);
        start_valid <= 1'b0;
        set_entry(3, 1'b1);
        set_entry(5, 1'b0);
        repeat (10) @(posedge clk);

        read_all(3, 1'b0);
        read_all(5, 1'b1);
        rc_enable <= 1'b0;
        read_all(3, 1'b1);
        rc_enable <= 1'b1;

        // rate with every channel ready and a short latency
        ready_pct = 100;
        latency = 10;
        begin
            longint start;
            start = cycles;
            read_all(3, 1'b0);
            $display("PERF decompressor: %0.2f cycles per tile",
                     real'(cycles - start) / real'(6 * width_mbs * height_mbs));
        end

        cache_phases();
        round_trip(400);
        if (errors == 0 && checks > 0) $display("TEST PASSED checks=%0d", checks);
        else begin
            $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
            $fatal(1, "test failed");
        end
        $finish;
    end
endmodule
