// ============================================================================
// tb_copy_check.sv : compressed copies against raw planes at each status
// ============================================================================
// Instantiated beside u_top. When a listed picture's status entry is
// written, every tile of its compressed copy is decoded by the row code of
// the compressed format and compared with the raw tile it was made from.
// Reports through u_top's fail and pass functions.
`include "lv_defs.vh"

module tb_copy_check #(
    parameter int AW = 40,
    parameter int IW = 6
) (
    input logic          clk,
    input logic          awvalid,
    input logic          awready,
    input logic [AW-1:0] awaddr,
    input logic [IW-1:0] awid
);

    localparam longint PAGE = `LV_SECTION_ALIGN;

    typedef struct {
        longint status;
        longint base;
        int     width;
        int     height;
        int     ctx;
        int     number;
    } listed_t;

    listed_t listed[$];
    int      checked = 0;
    int      bad_pictures = 0;
    longint  coded_tiles = 0;
    longint  raw_tiles = 0;

    initial begin
        string   out_dir;
        int      fd;
        listed_t entry;
        if (!$value$plusargs("out_dir=%s", out_dir)) out_dir = ".";
        fd = $fopen({out_dir, "/copies.txt"}, "r");
        if (fd == 0) u_top.fail("copy check: no copies.txt");
        else begin
            while ($fscanf(fd, "%h %h %d %d %d %d", entry.status, entry.base, entry.width,
                           entry.height, entry.ctx, entry.number) == 6)
                listed.push_back(entry);
            $fclose(fd);
            if (listed.size() == 0) u_top.fail("copy check: copies.txt lists no picture");
        end
    end

    function automatic longint page_up(longint value);
        return (value + PAGE - 1) / PAGE * PAGE;
    endfunction

    function automatic int peek(longint address);
        return int'(u_top.u_dram.peek(address[AW-1:0]));
    endfunction

    // ------------------------------------------------------------------------
    // Row code reader
    // ------------------------------------------------------------------------
    longint slot_address;
    int     bit_position;

    function automatic int take(int count);
        int value;
        value = 0;
        for (int i = 0; i < count; i++) begin
            int byte_value;
            byte_value = peek(slot_address + bit_position / 8);
            value = (value << 1) | ((byte_value >> (7 - bit_position % 8)) & 1);
            bit_position++;
        end
        return value;
    endfunction

    // One coded row against its raw samples; the reason of a mismatch or ""
    function automatic string check_row(int length, longint raw);
        int start;
        int k;
        int sample;
        start = bit_position;
        k = take(`LV_CMP_K_W);
        sample = take(8);
        if (sample != peek(raw)) return "first sample differs";
        for (int i = 1; i < 16; i++) begin
            int ones;
            int u;
            ones = 0;
            while (ones < `LV_CMP_ESC_ONES && take(1) == 1) ones++;
            if (ones == `LV_CMP_ESC_ONES) u = take(`LV_CMP_ESC_BITS);
            else u = (ones << k) | take(k);
            sample += (u % 2 == 0) ? u / 2 : -(u + 1) / 2;
            if (sample < 0 || sample > 255) return "sample out of range";
            if (sample != peek(raw + i)) return $sformatf("sample %0d differs", i);
        end
        if (bit_position - start != length)
            return $sformatf("code of %0d bits, header says %0d", bit_position - start, length);
        return "";
    endfunction

    // ------------------------------------------------------------------------
    // One picture: every tile row of both planes
    // ------------------------------------------------------------------------
    function automatic void check_picture(listed_t picture);
        longint pitch, header_pitch;
        longint raw[2], comp[2], hdr[2];
        int     rows[2];
        int     bad;
        string  first;
        pitch = (picture.width + 3) / 4 * 256;
        header_pitch = (4 * picture.width + 127) / 128 * 128;
        rows[0] = 4 * picture.height;
        rows[1] = 2 * picture.height;
        raw[0] = picture.base;
        raw[1] = raw[0] + page_up(rows[0] * pitch);
        comp[0] = raw[1] + page_up(rows[1] * pitch);
        comp[1] = comp[0] + page_up(rows[0] * pitch);
        hdr[0] = comp[1] + page_up(rows[1] * pitch);
        hdr[1] = hdr[0] + page_up(rows[0] * header_pitch);
        bad = 0;
        first = "";
        for (int plane = 0; plane < 2; plane++) begin
            for (int row = 0; row < rows[plane]; row++) begin
                int offset;
                offset = 0;
                for (int x = 0; x < picture.width; x++) begin
                    int     header[4];
                    longint tile;
                    bit     coded;
                    string  reason;
                    if (x % `LV_SEG_TILES == 0) offset = 0;
                    tile = raw[plane] + row * pitch + 64 * x;
                    coded = 1'b0;
                    reason = "";
                    for (int r = 0; r < 4; r++) begin
                        header[r] = peek(hdr[plane] + row * header_pitch + 4 * x + r);
                        if (header[r] != 0) coded = 1'b1;
                    end
                    slot_address = comp[plane] + row * pitch + 256 * (x / `LV_SEG_TILES) + offset;
                    bit_position = 0;
                    if (coded) coded_tiles++;
                    else raw_tiles++;
                    if (!coded) begin
                        for (int b = 0; b < 64 && reason == ""; b++)
                            if (peek(slot_address + b) != peek(tile + b))
                                reason = $sformatf("raw byte %0d differs", b);
                        offset += 64;
                    end else begin
                        int total;
                        total = 0;
                        for (int r = 0; r < 4; r++) begin
                            if (header[r] < `LV_CMP_ROW_MIN_BITS ||
                                header[r] > `LV_CMP_ROW_MAX_BITS)
                                reason = $sformatf("header byte %0d is %0d", r, header[r]);
                            total += header[r];
                        end
                        for (int r = 0; r < 4 && reason == ""; r++) begin
                            reason = check_row(header[r], tile + 16 * r);
                            if (reason != "") reason = $sformatf("row %0d: %s", r, reason);
                        end
                        offset += (total + 7) / 8;
                    end
                    if (offset > `LV_SEG_BYTES && reason == "") reason = "segment past its slot";
                    if (reason != "") begin
                        if (bad == 0)
                            first = $sformatf("%s tile (%0d, %0d): %s", plane ? "CbCr" : "luma",
                                              x, row, reason);
                        bad++;
                    end
                end
            end
        end
        checked++;
        if (bad != 0) begin
            bad_pictures++;
            u_top.fail($sformatf("compressed copy of ctx %0d picture %0d: %0d bad tiles, first %s",
                                 picture.ctx, picture.number, bad, first));
        end else u_top.pass();
    endfunction

    always @(posedge clk) begin
        if (awvalid && awready && awid[IW-1:2] == `LV_WID_SCHED) begin
            foreach (listed[n]) begin
                if (longint'(awaddr) == listed[n].status) begin
                    check_picture(listed[n]);
                    listed.delete(n);
                    break;
                end
            end
        end
    end

    final
        $display("copy check: %0d compressed copies checked, %0d bad, %0d coded and %0d raw tiles",
                 checked, bad_pictures, coded_tiles, raw_tiles);

endmodule
