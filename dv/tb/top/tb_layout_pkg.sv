// ============================================================================
// tb_layout_pkg.sv : picture buffer sections for the testbench monitors
// ============================================================================
package tb_layout_pkg;

    // Sections of a picture buffer in address order
    localparam int RAW_LUMA = 0;
    localparam int RAW_CHROMA = 1;
    localparam int CMP_LUMA = 2;
    localparam int CMP_CHROMA = 3;
    localparam int HDR_LUMA = 4;
    localparam int HDR_CHROMA = 5;
    localparam int MOTION = 6;
    localparam int SECTIONS = 7;

    // Picture buffers, the lines of kind B of the test's layout.txt
    typedef struct {
        longint base;
        longint size;
        int     width;
        int     height;
    } buffer_t;

    function automatic bit read_buffers(output buffer_t buffers[$]);
        string out_dir;
        string kind;
        longint base;
        longint size;
        int a;
        int b;
        int fd;
        buffers = {};
        if (!$value$plusargs("out_dir=%s", out_dir)) out_dir = ".";
        fd = $fopen({out_dir, "/layout.txt"}, "r");
        if (fd == 0) return 1'b0;
        while ($fscanf(fd, "%s %h %h %d %d", kind, base, size, a, b) == 5)
            if (kind == "B") buffers.push_back('{base, size, a, b});
        $fclose(fd);
        return 1'b1;
    endfunction

    function automatic longint round_up(longint value, longint unit);
        return (value + unit - 1) / unit * unit;
    endfunction

    function automatic longint tile_pitch(int width);
        return longint'((width + 3) / 4) * 256;
    endfunction

    function automatic longint header_pitch(int width);
        return round_up(4 * width, 128);
    endfunction

    // Size of a section, rounded to 4 KB
    function automatic longint section_size(int section, int width, int height);
        case (section)
            RAW_LUMA, CMP_LUMA:     return round_up(4 * height * tile_pitch(width), 4096);
            RAW_CHROMA, CMP_CHROMA: return round_up(2 * height * tile_pitch(width), 4096);
            HDR_LUMA:               return round_up(4 * height * header_pitch(width), 4096);
            HDR_CHROMA:             return round_up(2 * height * header_pitch(width), 4096);
            MOTION:                 return round_up(128 * width * height, 4096);
            default:                return 0;
        endcase
    endfunction

    // Luma tile row that progress must pass before a byte at this offset of
    // the section is read
    function automatic longint release_row(int section, int width, longint offset);
        case (section)
            RAW_LUMA, CMP_LUMA:     return offset / tile_pitch(width);
            RAW_CHROMA, CMP_CHROMA: return 2 * (offset / tile_pitch(width)) + 1;
            HDR_LUMA:               return offset / header_pitch(width);
            HDR_CHROMA:             return 2 * (offset / header_pitch(width)) + 1;
            MOTION:                 return 4 * (offset / 128 / width) + 3;
            default:                return -1;
        endcase
    endfunction

    function automatic string section_name(int section);
        case (section)
            RAW_LUMA:   return "raw luma";
            RAW_CHROMA: return "raw CbCr";
            CMP_LUMA:   return "compressed luma";
            CMP_CHROMA: return "compressed CbCr";
            HDR_LUMA:   return "luma size headers";
            HDR_CHROMA: return "CbCr size headers";
            MOTION:     return "motion";
            default:    return "no section";
        endcase
    endfunction

    // Tile row of a plane, header row or MB row of a byte at this offset of
    // the section
    function automatic longint plane_row(int section, int width, longint offset);
        case (section)
            RAW_LUMA, RAW_CHROMA, CMP_LUMA, CMP_CHROMA: return offset / tile_pitch(width);
            HDR_LUMA, HDR_CHROMA:                       return offset / header_pitch(width);
            MOTION:                                     return offset / 128 / width;
            default:                                    return -1;
        endcase
    endfunction

    // Tile column, or MB column for motion records. A compressed slot is
    // taken as stored raw, so tile j of segment s lies at 64j and is column
    // 4s + j, as in the raw planes.
    function automatic longint column(int section, int width, longint offset);
        case (section)
            RAW_LUMA, RAW_CHROMA, CMP_LUMA, CMP_CHROMA:
                return (offset % tile_pitch(width)) / 64;
            HDR_LUMA, HDR_CHROMA: return (offset % header_pitch(width)) / 4;
            MOTION:               return (offset / 128) % width;
            default:              return -1;
        endcase
    endfunction

    // MB whose samples, header or motion record hold the byte, -1 for padding
    function automatic int mb_of(int section, int width, int height, longint offset);
        longint x;
        longint y;
        x = column(section, width, offset);
        y = plane_row(section, width, offset);
        case (section)
            RAW_LUMA, CMP_LUMA, HDR_LUMA:       y = y / 4;
            RAW_CHROMA, CMP_CHROMA, HDR_CHROMA: y = y / 2;
            default: ;
        endcase
        if (x < 0 || x >= width || y >= height) return -1;
        return int'(y * width + x);
    endfunction

    function automatic string describe(int section, int width, longint offset);
        if (section == MOTION)
            return $sformatf("motion record of MB %0d byte %0d", offset / 128, offset % 128);
        if (section == CMP_LUMA || section == CMP_CHROMA)
            return $sformatf("%s row %0d slot %0d byte %0d", section_name(section),
                             plane_row(section, width, offset),
                             (offset % tile_pitch(width)) / 256, offset % 256);
        return $sformatf("%s row %0d column %0d", section_name(section),
                         plane_row(section, width, offset), column(section, width, offset));
    endfunction

endpackage
