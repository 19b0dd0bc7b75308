#!/usr/bin/env python3
# ============================================================================
# host.py : host driver model and testbench input writer
# ============================================================================
"""Host driver model of the decoder: reads an Annex B stream, tracks POC,
frame_num and reference marking, places buffers and rings in memory, builds
descriptors and writes the testbench inputs (memory image, command script,
expected pictures and expected status entries).

python3 dv/model/host.py --case NAME --out DIR [options]
"""

import argparse
import hashlib
import os
import struct
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(ROOT, "dv", "tests"))

import h264          # noqa: E402
import defs          # noqa: E402
import tlm           # noqa: E402

D = defs.load()

# ----------------------------------------------------------------------------
# Choices the specification leaves to the host, and provisional readings
# ----------------------------------------------------------------------------
# Each entry below is a reading of the specification that the interface
# document has not fixed yet. They are kept in one place so that the report
# and a later correction touch one line each.
GEOMETRY_IN_MBS = True        # descriptor geometry word counts MBs
RING_SIZE_IS_LOG2 = True      # record ring size register holds log2(bytes)
CTX_RING_SIZE_IS_ENTRIES = True
BS_ALIGN = 256
MEM_WORD = 32

MARK_UNUSED, MARK_SHORT, MARK_LONG = 0, 1, 2


# ----------------------------------------------------------------------------
# Picture buffer layout
# ----------------------------------------------------------------------------
def align(value, unit):
    return (value + unit - 1) // unit * unit


class Layout:
    """Sections of one picture buffer for a picture size in MBs."""

    def __init__(self, width_mbs, height_mbs):
        self.width_mbs = width_mbs
        self.height_mbs = height_mbs
        tiles = width_mbs
        self.row_bytes = align(tiles * D["TILE_BYTES"], D["TILE_ROW_ALIGN"])
        self.luma_rows = height_mbs * 4
        self.chroma_rows = height_mbs * 2
        self.luma_off = 0
        self.chroma_off = align(self.row_bytes * self.luma_rows, D["SECTION_ALIGN"])
        end = self.chroma_off + align(self.row_bytes * self.chroma_rows, D["SECTION_ALIGN"])
        segments = (tiles + D["SEG_TILES"] - 1) // D["SEG_TILES"]
        self.seg_row_bytes = segments * D["SEG_BYTES"]
        self.comp_off = end
        end += align(self.seg_row_bytes * (self.luma_rows + self.chroma_rows),
                      D["SECTION_ALIGN"])
        # one header of 8 bytes per tile, rows line aligned
        self.hdr_row_bytes = align(tiles * 8, D["HDR_ROW_ALIGN"])
        self.hdr_off = end
        end += align(self.hdr_row_bytes * (self.luma_rows + self.chroma_rows),
                     D["SECTION_ALIGN"])
        self.motion_off = end
        end += align(width_mbs * height_mbs * D["MOTION_MB_BYTES"], D["SECTION_ALIGN"])
        self.size = end

    def tiled(self, frame):
        """(offset, bytes) runs of the tiled planes of a yuv420p frame."""
        width = self.width_mbs * 16
        height = self.height_mbs * 16
        luma = frame[:width * height]
        cb = frame[width * height:width * height * 5 // 4]
        cr = frame[width * height * 5 // 4:]
        runs = []
        for trow in range(self.luma_rows):
            out = bytearray()
            for tile in range(self.width_mbs):
                for line in range(4):
                    start = (trow * 4 + line) * width + tile * 16
                    out += luma[start:start + 16]
            runs.append((self.luma_off + trow * self.row_bytes, bytes(out)))
        cwidth = width // 2
        for trow in range(self.chroma_rows):
            out = bytearray()
            for tile in range(self.width_mbs):
                for line in range(4):
                    start = (trow * 4 + line) * cwidth + tile * 8
                    for pair in range(8):
                        out.append(cb[start + pair])
                        out.append(cr[start + pair])
            runs.append((self.chroma_off + trow * self.row_bytes, bytes(out)))
        return runs


# ----------------------------------------------------------------------------
# Memory image
# ----------------------------------------------------------------------------
class Memory:
    def __init__(self):
        self.bytes = {}
        self.next_free = 0x1000_0000

    def alloc(self, size, alignment):
        base = align(self.next_free, alignment)
        self.next_free = base + size
        return base

    def write(self, address, data):
        for index, byte in enumerate(data):
            self.bytes[address + index] = byte

    def write32(self, address, value):
        self.write(address, struct.pack("<I", value & 0xFFFF_FFFF))

    def words(self):
        """{word address: 32 bytes} of every 32-byte word written."""
        out = {}
        for address, byte in self.bytes.items():
            base = address - address % MEM_WORD
            word = out.setdefault(base, bytearray(MEM_WORD))
            word[address - base] = byte
        return out


def write_words(path, words):
    with open(path, "w") as handle:
        for address in sorted(words):
            data = bytes(words[address])
            handle.write("%010x %s\n" % (address, data[::-1].hex()))


# ----------------------------------------------------------------------------
# Stream walk: pictures, POC and marking
# ----------------------------------------------------------------------------
class Picture:
    pass


def read_stream(data):
    """Pictures of a stream in decoding order, each with its slices."""
    sps_table = {}
    pps_table = {}
    pictures = []
    current = None
    for start, end, payload in h264.split_annexb(data):
        nal_type = payload[0] & 31
        if nal_type == 7:
            sps = h264.parse_sps(h264.unescape(payload[1:]))
            sps_table[sps["sps_id"]] = sps
        elif nal_type == 8:
            pps = h264.parse_pps(h264.unescape(payload[1:]), sps_table)
            pps_table[pps["pps_id"]] = pps
        elif nal_type in (1, 5):
            slc = h264.parse_slice_header(payload, sps_table, pps_table)
            slc["nal"] = b"\x00\x00\x00\x01" + payload
            if current is None or slc["first_mb"] == 0 or new_picture(current.slices[-1], slc):
                current = Picture()
                current.slices = []
                current.pps = pps_table[slc["pps_id"]]
                current.sps = sps_table[current.pps["sps_id"]]
                pictures.append(current)
            current.slices.append(slc)
    return pictures


def new_picture(prev, slc):
    keys = ("frame_num", "pps_id", "nal_ref_idc", "poc_lsb", "delta_poc_bottom", "idr",
            "idr_pic_id")
    return any(prev[key] != slc[key] for key in keys) or prev["delta_poc"] != slc["delta_poc"]


class Dpb:
    """Reference marking and POC state of one stream (frames only)."""

    def __init__(self):
        self.frames = []          # dicts: slot, mark, frame_num, lt_idx, poc
        self.max_lt_idx = None
        self.prev_poc_msb = 0
        self.prev_poc_lsb = 0
        self.prev_frame_num = 0
        self.prev_frame_num_offset = 0
        self.prev_had_mmco5 = False

    # picture order count
    def poc(self, sps, slc):
        max_frame_num = 1 << sps["log2_max_frame_num"]
        if sps["poc_type"] == 0:
            if slc["idr"]:
                self.prev_poc_msb = 0
                self.prev_poc_lsb = 0
            max_lsb = 1 << sps["log2_max_poc_lsb"]
            lsb = slc["poc_lsb"]
            if lsb < self.prev_poc_lsb and self.prev_poc_lsb - lsb >= max_lsb // 2:
                msb = self.prev_poc_msb + max_lsb
            elif lsb > self.prev_poc_lsb and lsb - self.prev_poc_lsb > max_lsb // 2:
                msb = self.prev_poc_msb - max_lsb
            else:
                msb = self.prev_poc_msb
            top = msb + lsb
            bottom = top + slc["delta_poc_bottom"]
            self.pending_msb = msb
            self.pending_lsb = lsb
            return top, bottom
        if slc["idr"]:
            offset = 0
        elif self.prev_frame_num > slc["frame_num"]:
            offset = self.prev_frame_num_offset + max_frame_num
        else:
            offset = self.prev_frame_num_offset
        self.pending_offset = offset
        if sps["poc_type"] == 1:
            cycle = sps["offset_for_ref_frame"]
            absolute = offset + slc["frame_num"] if cycle else 0
            if slc["nal_ref_idc"] == 0 and absolute > 0:
                absolute -= 1
            expected = 0
            if absolute > 0:
                count, within = divmod(absolute - 1, len(cycle))
                expected = count * sum(cycle) + sum(cycle[:within + 1])
            if slc["nal_ref_idc"] == 0:
                expected += sps["offset_for_non_ref_pic"]
            top = expected + slc["delta_poc"][0]
            bottom = top + sps["offset_for_top_to_bottom_field"] + slc["delta_poc"][1]
            return top, bottom
        if slc["idr"]:
            temp = 0
        elif slc["nal_ref_idc"] == 0:
            temp = 2 * (offset + slc["frame_num"]) - 1
        else:
            temp = 2 * (offset + slc["frame_num"])
        return temp, temp

    # marking after decoding
    def mark(self, sps, slc, slot, top, bottom):
        has_mmco5 = False
        max_frame_num = 1 << sps["log2_max_frame_num"]
        frame_num = slc["frame_num"]
        current = {"slot": slot, "mark": MARK_SHORT, "frame_num": frame_num, "lt_idx": 0,
                   "poc": min(top, bottom), "top": top, "bottom": bottom}
        if slc["nal_ref_idc"]:
            if slc["idr"]:
                self.frames = []
                if slc["long_term_reference"]:
                    current["mark"] = MARK_LONG
                    self.max_lt_idx = 0
                else:
                    self.max_lt_idx = None
            elif slc["mmco"] is not None:
                for op, args in slc["mmco"]:
                    if op == 1:
                        self.unmark_short(frame_num - args["diff"], frame_num, max_frame_num)
                    elif op == 2:
                        self.frames = [f for f in self.frames if not (
                            f["mark"] == MARK_LONG and f["lt_idx"] == args["long_term_pic_num"])]
                    elif op == 3:
                        target = self.find_short(frame_num - args["diff"], frame_num,
                                                 max_frame_num)
                        self.frames = [f for f in self.frames if not (
                            f["mark"] == MARK_LONG and
                            f["lt_idx"] == args["long_term_frame_idx"] and f is not target)]
                        if target is not None:
                            target["mark"] = MARK_LONG
                            target["lt_idx"] = args["long_term_frame_idx"]
                    elif op == 4:
                        limit = args["max_long_term_frame_idx_plus1"] - 1
                        self.max_lt_idx = None if limit < 0 else limit
                        self.frames = [f for f in self.frames if not (
                            f["mark"] == MARK_LONG and (limit < 0 or f["lt_idx"] > limit))]
                    elif op == 5:
                        self.frames = []
                        self.max_lt_idx = None
                        has_mmco5 = True
                    elif op == 6:
                        self.frames = [f for f in self.frames if not (
                            f["mark"] == MARK_LONG and f["lt_idx"] == args["long_term_frame_idx"])]
                        current["mark"] = MARK_LONG
                        current["lt_idx"] = args["long_term_frame_idx"]
            else:
                limit = max(sps["max_num_ref_frames"], 1)
                shorts = [f for f in self.frames if f["mark"] == MARK_SHORT]
                if len(self.frames) >= limit and shorts:
                    oldest = min(shorts, key=lambda f: self.wrap(f["frame_num"], frame_num,
                                                                  max_frame_num))
                    self.frames.remove(oldest)
            if has_mmco5:
                temp = min(top, bottom)
                current["top"] = top - temp
                current["bottom"] = bottom - temp
                current["poc"] = 0
                current["frame_num"] = 0
            self.frames.append(current)

        # state for the next picture
        if sps["poc_type"] == 0 and slc["nal_ref_idc"]:
            if has_mmco5:
                self.prev_poc_msb = 0
                self.prev_poc_lsb = current["top"]
            else:
                self.prev_poc_msb = self.pending_msb
                self.prev_poc_lsb = self.pending_lsb
        if sps["poc_type"] != 0:
            self.prev_frame_num_offset = 0 if has_mmco5 else self.pending_offset
        self.prev_frame_num = 0 if has_mmco5 else frame_num
        self.prev_had_mmco5 = has_mmco5
        return has_mmco5

    @staticmethod
    def wrap(value, current, max_frame_num):
        return value - max_frame_num if value > current else value

    def find_short(self, pic_num, current, max_frame_num):
        for frame in self.frames:
            if frame["mark"] == MARK_SHORT and \
                    self.wrap(frame["frame_num"], current, max_frame_num) == pic_num:
                return frame
        return None

    def unmark_short(self, pic_num, current, max_frame_num):
        target = self.find_short(pic_num, current, max_frame_num)
        if target is not None:
            self.frames.remove(target)


# ----------------------------------------------------------------------------
# Descriptors
# ----------------------------------------------------------------------------
def put_field(word, field, value):
    high, low = field
    width = high - low + 1
    return word | ((value & ((1 << width) - 1)) << low)


def bit(name):
    return (D["DF_" + name], D["DF_" + name])


def build_descriptor(pic):
    sps, pps, slc = pic.sps, pic.pps, pic.slices[0]
    desc = bytearray(D["DESC_BYTES"])

    def word(offset, value):
        struct.pack_into("<I", desc, offset, value & 0xFFFF_FFFF)

    flags = 0
    flags = put_field(flags, bit("IDR"), slc["idr"])
    flags = put_field(flags, bit("REFERENCE"), 1 if slc["nal_ref_idc"] else 0)
    flags = put_field(flags, bit("CABAC"), pps["cabac"])
    flags = put_field(flags, bit("T8X8_MODE"), pps["transform_8x8_mode"])
    flags = put_field(flags, bit("CIP"), pps["constrained_intra_pred"])
    flags = put_field(flags, bit("DIRECT_8X8"), sps["direct_8x8_inference"])
    flags = put_field(flags, bit("DBK_CTRL"), pps["deblocking_control_present"])
    flags = put_field(flags, bit("REDUNDANT_CNT"), pps["redundant_pic_cnt_present"])
    flags = put_field(flags, bit("WP_FLAG"), pps["weighted_pred"])
    flags = put_field(flags, D["DF_WBIPRED"], pps["weighted_bipred_idc"])
    flags = put_field(flags, bit("BOTTOM_POC"), pps["bottom_field_poc_present"])
    flags = put_field(flags, bit("DELTA_POC_ZERO"), sps["delta_pic_order_always_zero"])
    flags = put_field(flags, bit("FRAME_MBS_ONLY"), sps["frame_mbs_only"])
    flags = put_field(flags, bit("SCALING"), 1 if pic.scaling_nonflat else 0)

    if GEOMETRY_IN_MBS:
        geometry = put_field(put_field(0, D["DG_WIDTH"], sps["width_mbs"]),
                             D["DG_HEIGHT"], sps["height_mbs"])
    else:
        geometry = put_field(put_field(0, D["DG_WIDTH"], sps["width_mbs"] * 16),
                             D["DG_HEIGHT"], sps["height_mbs"] * 16)

    spsw = 0
    spsw = put_field(spsw, D["DS_LOG2_FN"], sps["log2_max_frame_num"] - 4)
    spsw = put_field(spsw, D["DS_POC_TYPE"], sps["poc_type"])
    spsw = put_field(spsw, D["DS_LOG2_POC"], max(sps["log2_max_poc_lsb"] - 4, 0))
    spsw = put_field(spsw, D["DS_CHROMA_FMT"], sps["chroma_format_idc"])
    spsw = put_field(spsw, D["DS_BIT_DEPTH_L"], sps["bit_depth_luma"] - 8)
    spsw = put_field(spsw, D["DS_BIT_DEPTH_C"], sps["bit_depth_chroma"] - 8)
    spsw = put_field(spsw, D["DS_NAL_REF_IDC"], slc["nal_ref_idc"])
    spsw = put_field(spsw, D["DS_NAL_TYPE"], slc["nal_type"])

    ppsw = 0
    ppsw = put_field(ppsw, D["DP_PPS_ID"], pps["pps_id"])
    ppsw = put_field(ppsw, D["DP_NREF0"], pps["nref0_default"])
    ppsw = put_field(ppsw, D["DP_NREF1"], pps["nref1_default"])
    ppsw = put_field(ppsw, D["DP_INIT_QP"], pps["init_qp"])

    qpofs = put_field(put_field(0, D["DQ_CQP_OFFSET"], pps["chroma_qp_offset"]),
                      D["DQ_CQP_OFFSET2"], pps["second_chroma_qp_offset"])

    word(D["D_MAGIC"], D["DESC_MAGIC_VALUE"])
    word(D["D_FLAGS"], flags)
    word(D["D_GEOMETRY"], geometry)
    word(D["D_SPS"], spsw)
    word(D["D_PPS"], ppsw)
    word(D["D_QPOFS"], qpofs)
    word(D["D_POC"], pic.poc)
    word(D["D_FRAME_NUM"], slc["frame_num"])
    word(D["D_OUT_SLOT"], pic.slot)
    word(D["D_OUT_BASE_LO"], pic.base)
    word(D["D_OUT_BASE_HI"], pic.base >> 32)
    word(D["D_CONCEAL"], pic.conceal)
    word(D["D_BS_ADDR_LO"], pic.bs_addr)
    word(D["D_BS_ADDR_HI"], pic.bs_addr >> 32)
    word(D["D_BS_LEN"], len(pic.bitstream))
    word(D["D_NUM_DPB"], len(pic.dpb))
    for index, entry in enumerate(pic.dpb):
        entry_word = put_field(0, D["DE_SLOT"], entry["slot"])
        entry_word = put_field(entry_word, D["DE_MARK"], entry["mark"])
        idx = entry["lt_idx"] if entry["mark"] == MARK_LONG else entry["frame_num"]
        entry_word = put_field(entry_word, D["DE_FRAME_IDX"], idx)
        word(D["D_DPB0"] + D["D_DPB_STRIDE"] * index, entry_word)
        word(D["D_DPB0"] + D["D_DPB_STRIDE"] * index + 4, entry["poc"])
    offset = D["D_SCALING"]
    for values in pic.scaling:
        desc[offset:offset + len(values)] = bytes(values)
        offset += len(values)
    return desc


# ----------------------------------------------------------------------------
# Job: a stream placed in memory with its commands
# ----------------------------------------------------------------------------
class Job:
    def __init__(self, case, frames, width, height, ctx=0, ring_entries=64, sync=False,
                 slot_base=0):
        self.case = case
        self.ctx = ctx
        self.sync = sync
        self.width = width
        self.height = height
        self.frames = frames
        self.ring_entries = ring_entries
        self.slot_base = slot_base
        self.pictures = []


def plan(job, data, memory, mutate=None):
    """Walk the stream, give every picture a slot, POC, DPB and descriptor."""
    pictures = read_stream(data)
    if not pictures:
        raise SystemExit("no pictures in the stream")
    sps = pictures[0].sps
    layout = Layout(sps["width_mbs"], sps["height_mbs"])
    job.layout = layout
    dpb = Dpb()
    slot_bases = {}
    period = 0
    for number, pic in enumerate(pictures):
        slc = pic.slices[0]
        pic.number = number
        pic.width_mbs = pic.sps["width_mbs"]
        pic.height_mbs = pic.sps["height_mbs"]
        top, bottom = dpb.poc(pic.sps, slc)
        pic.poc = min(top, bottom)
        pic.types = sorted(set(s["slice_type"] for s in pic.slices))
        if slc["idr"]:
            period += 1
        pic.period = period

        # DPB before this picture, in marking order
        pic.dpb = [dict(frame) for frame in dpb.frames] if not slc["idr"] else []
        pic.conceal = D["DC_NONE"]
        shorts = [i for i, f in enumerate(pic.dpb) if f["mark"] == MARK_SHORT]
        if shorts:
            pic.conceal = shorts[-1]
        elif pic.dpb:
            pic.conceal = len(pic.dpb) - 1

        # output slot: lowest slot not in the DPB and not written in this job
        used = set(f["slot"] for f in dpb.frames)
        used |= set(p.slot for p in job.pictures)
        free = [s for s in range(job.slot_base, D["NUM_SLOTS"]) if s not in used]
        if not free:
            raise SystemExit("picture %d: no free slot; split the job" % number)
        pic.slot = free[0]
        if pic.slot not in slot_bases:
            slot_bases[pic.slot] = memory.alloc(layout.size, D["BUF_BASE_ALIGN"])
        pic.base = slot_bases[pic.slot]

        scaling = h264.final_scaling(pic.sps, pic.pps)
        pic.scaling = scaling
        pic.scaling_nonflat = any(v != 16 for lst in scaling for v in lst)

        pic.bitstream = b"".join(s["nal"] for s in pic.slices)
        pic.mbs = pic.width_mbs * pic.height_mbs
        pic.mmco5 = dpb.mark(pic.sps, slc, pic.slot, top, bottom)
        if pic.mmco5:
            period += 1
        job.pictures.append(pic)

    # display order within each IDR period gives the reference frame
    order = sorted(job.pictures, key=lambda p: (p.period, p.poc, p.number))
    for display, pic in enumerate(order):
        pic.display = display

    if mutate:
        mutate(job, memory)

    for pic in job.pictures:
        pic.bs_addr = memory.alloc(max(len(pic.bitstream), 1), BS_ALIGN)
        memory.write(pic.bs_addr, pic.bitstream)
        pic.descriptor = build_descriptor(pic) if not hasattr(pic, "descriptor") else \
            pic.descriptor
    return job


def place_rings(job, memory):
    """Descriptor and status rings of the job's context."""
    job.desc_base = memory.alloc(job.ring_entries * D["DESC_BYTES"],
                                 job.ring_entries * D["DESC_BYTES"])
    job.stat_base = memory.alloc(job.ring_entries * D["STATUS_BYTES"],
                                 job.ring_entries * D["STATUS_BYTES"])
    for index, pic in enumerate(job.pictures):
        if index >= job.ring_entries:
            raise SystemExit("more pictures than descriptor ring entries")
        pic.desc_index = index
        memory.write(job.desc_base + index * D["DESC_BYTES"], pic.descriptor)


def ctx_reg(ctx, name):
    return D["R_CTX_BASE"] + ctx * D["R_CTX_STRIDE"] + D["RC_" + name]


def global_setup(memory, num_rings=4, ring_log2=16, wd_limit=None):
    """Register writes of the global block and the record rings."""
    writes = []
    for ring in range(num_rings):
        size = 1 << ring_log2
        base = memory.alloc(size, size)
        offset = D["R_RING0_BASE_LO"] + ring * D["R_RING_STRIDE"]
        writes.append((offset, base & 0xFFFF_FFFF))
        writes.append((offset + 4, base >> 32))
        writes.append((offset + 8, ring_log2 if RING_SIZE_IS_LOG2 else size))
    if wd_limit is not None:
        writes.append((D["R_WD_LIMIT"], wd_limit))
    writes.append((D["R_IRQ_ENABLE"], (1 << D["IRQ_CTX"]) | (1 << D["IRQ_ERROR"])))
    return writes


def ctx_setup(job):
    size = job.ring_entries if CTX_RING_SIZE_IS_ENTRIES else job.ring_entries * D["DESC_BYTES"]
    ssize = job.ring_entries if CTX_RING_SIZE_IS_ENTRIES else \
        job.ring_entries * D["STATUS_BYTES"]
    ctrl = (1 << D["CC_ENABLE"]) | ((1 << D["CC_SYNC"]) if job.sync else 0)
    return [
        (ctx_reg(job.ctx, "DESC_BASE_LO"), job.desc_base & 0xFFFF_FFFF),
        (ctx_reg(job.ctx, "DESC_BASE_HI"), job.desc_base >> 32),
        (ctx_reg(job.ctx, "DESC_SIZE"), size),
        (ctx_reg(job.ctx, "STAT_BASE_LO"), job.stat_base & 0xFFFF_FFFF),
        (ctx_reg(job.ctx, "STAT_BASE_HI"), job.stat_base >> 32),
        (ctx_reg(job.ctx, "STAT_SIZE"), ssize),
        (ctx_reg(job.ctx, "CTRL"), ctrl),
    ]


# ----------------------------------------------------------------------------
# Reference frames
# ----------------------------------------------------------------------------
def reference_frames(name, width, height):
    """ffmpeg's frames of a case in display order; MD5-only cases are decoded
    again here and checked against the manifest's digests."""
    import gen_streams
    folder = gen_streams.CASES_DIR
    size = width * height * 3 // 2
    yuv = os.path.join(folder, name + ".yuv")
    if os.path.exists(yuv):
        with open(yuv, "rb") as handle:
            raw = handle.read()
    else:
        raw = gen_streams.decode(os.path.join(folder, name + ".264"))
        with open(os.path.join(folder, name + ".md5")) as handle:
            digests = [line.split()[1] for line in handle if line.strip()]
        got = gen_streams.frame_md5s(raw, width, height)
        if got != digests:
            raise SystemExit("%s: decoded frames do not match the manifest MD5s" % name)
    return [raw[i:i + size] for i in range(0, len(raw), size)]


def expected_words(job, pic):
    frame = job.frames[pic.display]
    words = {}
    for offset, data in job.layout.tiled(frame):
        for index in range(0, len(data), MEM_WORD):
            words[pic.base + offset + index] = data[index:index + MEM_WORD]
    return words


# ----------------------------------------------------------------------------
# Output files
# ----------------------------------------------------------------------------
def write_outputs(out, memory, writes, commands, pictures_expect, statuses):
    os.makedirs(out, exist_ok=True)
    write_words(os.path.join(out, "mem.hex"), memory.words())
    with open(os.path.join(out, "cmd.txt"), "w") as handle:
        for offset, value in writes:
            handle.write("W %04x %08x\n" % (offset, value & 0xFFFF_FFFF))
        for line in commands:
            handle.write(line + "\n")
        handle.write("END\n")
    with open(os.path.join(out, "expect.hex"), "w") as handle:
        for number, words in pictures_expect:
            for address in sorted(words):
                handle.write("%d %010x %s\n" % (number, address, bytes(words[address])[::-1].hex()))
    with open(os.path.join(out, "status.hex"), "w") as handle:
        for entry in statuses:
            fields = ["%d" % entry.ctx, "%d" % entry.seq]
            for value, mask in zip(entry.words, entry.masks):
                fields.append("%08x %08x" % (value & 0xFFFF_FFFF, mask))
            fields.append("%d %08x" % (entry.total, entry.anyof))
            handle.write(" ".join(fields) + "\n")


def build(args):
    import gen_streams
    cases = gen_streams.read_manifest()
    case = cases[args.case]
    stream_path = os.path.join(gen_streams.CASES_DIR, args.case + ".264")
    with open(stream_path, "rb") as handle:
        data = handle.read()
    frames = reference_frames(args.case, case["width"], case["height"])
    memory = Memory()
    writes = global_setup(memory, wd_limit=args.wd_limit)
    job = Job(args.case, frames, case["width"], case["height"], ctx=args.ctx, sync=args.sync)
    plan(job, data, memory)
    if len(job.pictures) != len(frames):
        raise SystemExit("%d pictures but %d reference frames" % (len(job.pictures), len(frames)))
    place_rings(job, memory)
    writes += ctx_setup(job)
    writes.append((D["R_CTRL"], 1 << D["CTRL_ENABLE"]))

    model = tlm.Model(num_ctx=D["MAX_CTX"])
    model.configure(job.ctx, enable=True, sync=job.sync, entries=job.ring_entries)
    for pic in job.pictures:
        model.queue(job.ctx, tlm.Descriptor.from_bytes(pic.descriptor))
    statuses = model.run()

    commands = ["W %04x %08x" % (ctx_reg(job.ctx, "DESC_PROD"), len(job.pictures)),
                "WAIT %d %d" % (job.ctx, len(job.pictures))]
    expect = []
    for pic in job.pictures:
        commands.append("PIC %d" % pic.number)
        expect.append((pic.number, expected_words(job, pic)))
    write_outputs(args.out, memory, writes, commands, expect, statuses)
    with open(os.path.join(args.out, "pictures.txt"), "w") as handle:
        for pic in job.pictures:
            handle.write("%d types=%s poc=%d display=%d slot=%d base=%010x dpb=%d slices=%d "
                         "mbs=%d\n" % (pic.number, "".join("PBI"[t] for t in pic.types),
                                       pic.poc, pic.display, pic.slot, pic.base, len(pic.dpb),
                                       len(pic.slices), pic.mbs))
    return job


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--case", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--ctx", type=int, default=0)
    parser.add_argument("--sync", action="store_true")
    parser.add_argument("--wd-limit", type=int, default=None)
    args = parser.parse_args()
    build(args)
    return 0


if __name__ == "__main__":
    sys.exit(main())
