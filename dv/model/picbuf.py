# ============================================================================
# picbuf.py : picture buffer layout and tiling
# ============================================================================
"""Picture buffer sections, size and tile addresses of the interface
specification, section 5."""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import defs  # noqa: E402

D = defs.load()


def align(value, unit):
    return (value + unit - 1) // unit * unit


class Layout:
    """Sections of one picture buffer for a picture of W x H MBs."""

    SECTIONS = ("luma", "chroma", "comp_luma", "comp_chroma", "hdr_luma", "hdr_chroma",
                "motion")

    def __init__(self, width_mbs, height_mbs):
        self.width_mbs = width_mbs
        self.height_mbs = height_mbs
        self.pitch = (width_mbs + D["SEG_TILES"] - 1) // D["SEG_TILES"] * D["SEG_BYTES"]
        self.hdr_pitch = align(D["CMP_HDR_BYTES"] * width_mbs, D["HDR_ROW_ALIGN"])
        self.luma_rows = 4 * height_mbs
        self.chroma_rows = 2 * height_mbs
        sizes = {
            "luma": self.luma_rows * self.pitch,
            "chroma": self.chroma_rows * self.pitch,
            "comp_luma": self.luma_rows * self.pitch,
            "comp_chroma": self.chroma_rows * self.pitch,
            "hdr_luma": self.luma_rows * self.hdr_pitch,
            "hdr_chroma": self.chroma_rows * self.hdr_pitch,
            "motion": D["MOTION_MB_BYTES"] * width_mbs * height_mbs,
        }
        self.offset = {}
        end = 0
        for name in self.SECTIONS:
            self.offset[name] = end
            end += align(sizes[name], D["SECTION_ALIGN"])
        self.size = end

    def tile_rows(self, frame):
        """(offset, bytes) of every raw tile row of a yuv420p frame, the
        padding past 64W left out."""
        width = self.width_mbs * 16
        height = self.height_mbs * 16
        luma = frame[:width * height]
        cb = frame[width * height:width * height * 5 // 4]
        cr = frame[width * height * 5 // 4:]
        runs = []
        for row in range(self.luma_rows):
            out = bytearray()
            for tile in range(self.width_mbs):
                for line in range(4):
                    start = (row * 4 + line) * width + tile * 16
                    out += luma[start:start + 16]
            runs.append((self.offset["luma"] + row * self.pitch, bytes(out)))
        chroma_width = width // 2
        for row in range(self.chroma_rows):
            out = bytearray()
            for tile in range(self.width_mbs):
                for line in range(4):
                    start = (row * 4 + line) * chroma_width + tile * 8
                    for pair in range(8):
                        out.append(cb[start + pair])
                        out.append(cr[start + pair])
            runs.append((self.offset["chroma"] + row * self.pitch, bytes(out)))
        return runs

    def gray_frame(self):
        width = self.width_mbs * 16
        height = self.height_mbs * 16
        return bytes([D["CMP_GRAY"]]) * (width * height * 3 // 2)


def buffer_size(width_mbs, height_mbs):
    return Layout(width_mbs, height_mbs).size
