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

endpackage
