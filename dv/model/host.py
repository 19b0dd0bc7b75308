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
import picbuf        # noqa: E402
import rcmodel       # noqa: E402
import tlm           # noqa: E402

D = defs.load()

# ----------------------------------------------------------------------------
# Host choices
# ----------------------------------------------------------------------------
BS_ALIGN = 256
MEM_WORD = 32
RING_BYTES = 1 << 16
MARK_UNUSED, MARK_SHORT, MARK_LONG = D["MARK_UNUSED"], D["MARK_SHORT"], D["MARK_LONG"]
align = picbuf.align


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

    geometry = put_field(put_field(0, D["DG_WIDTH"], sps["width_mbs"]),
                         D["DG_HEIGHT"], sps["height_mbs"])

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
# Jobs: one stream of one context placed in memory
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
        self.stat_entries = ring_entries
        self.slot_base = slot_base
        self.pictures = []
        self.outcomes = {}


def plan(job, data, memory):
    """Walk the stream, give every picture a slot, POC, DPB and descriptor."""
    pictures = read_stream(data)
    if not pictures:
        raise SystemExit("no pictures in the stream")
    sps = pictures[0].sps
    layout = picbuf.Layout(sps["width_mbs"], sps["height_mbs"])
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

        # DPB before this picture, in marking order; the concealment
        # reference is the latest short-term entry, else the latest entry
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
            raise SystemExit("picture %d: no free slot" % number)
        pic.slot = free[0]
        if pic.slot not in slot_bases:
            slot_bases[pic.slot] = memory.alloc(layout.size, D["BUF_BASE_ALIGN"])
        pic.base = slot_bases[pic.slot]

        pic.scaling = h264.final_scaling(pic.sps, pic.pps)
        pic.scaling_nonflat = any(v != 16 for lst in pic.scaling for v in lst)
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
    return job


def finish(job, memory):
    """Bitstreams, descriptors and rings, after any mutation of the job."""
    for pic in job.pictures:
        pic.bs_addr = memory.alloc(max(len(pic.bitstream), 1), BS_ALIGN)
        memory.write(pic.bs_addr, pic.bitstream)
        pic.descriptor = bytearray(build_descriptor(pic))
        if getattr(pic, "patch", None):
            pic.patch(pic)
    ring = job.ring_entries
    job.desc_base = memory.alloc(ring * D["DESC_BYTES"], ring * D["DESC_BYTES"])
    job.stat_base = memory.alloc(job.stat_entries * D["STATUS_BYTES"],
                                 job.stat_entries * D["STATUS_BYTES"])
    if len(job.pictures) > ring:
        raise SystemExit("more pictures than descriptor ring entries")
    for index, pic in enumerate(job.pictures):
        pic.desc_index = index
        pic.desc_addr = job.desc_base + index * D["DESC_BYTES"]
        memory.write(pic.desc_addr, pic.descriptor)


def ctx_reg(ctx, name):
    return D["R_CTX_BASE"] + ctx * D["R_CTX_STRIDE"] + D["RC_" + name]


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
        if gen_streams.frame_md5s(raw, width, height) != digests:
            raise SystemExit("%s: decoded frames do not match the manifest MD5s" % name)
    return [raw[i:i + size] for i in range(0, len(raw), size)]


# ----------------------------------------------------------------------------
# Bench: memory image, command script and expectations of one test
# ----------------------------------------------------------------------------
class Bench:
    def __init__(self, edge=False, num_ed=None):
        self.memory = Memory()
        self.commands = []
        self.expect = []
        self.jobs = []
        self.edge = edge
        self.num_ed = num_ed or (1 if edge else D["MAX_ED"])
        self.model = tlm.Model(num_ctx=16 if edge else D["MAX_CTX"],
                               max_width_mbs=120 if edge else D["MAX_WIDTH_MBS"],
                               max_height_mbs=68 if edge else D["MAX_HEIGHT_MBS"],
                               num_re=1 if edge else D["MAX_RE"])
        self.picture_ids = 0
        self.rc = False
        self.bypass = False
        self.produced = {}
        self.collected = {}
        self.notes = []

    # setup
    def add_job(self, case, ctx, sync=False, slot_base=0):
        import gen_streams
        cases = gen_streams.read_manifest()
        info = cases[case]
        with open(os.path.join(gen_streams.CASES_DIR, case + ".264"), "rb") as handle:
            data = handle.read()
        frames = reference_frames(case, info["width"], info["height"])
        job = Job(case, frames, info["width"], info["height"], ctx=ctx, sync=sync,
                  slot_base=slot_base)
        plan(job, data, self.memory)
        if len(job.pictures) != len(frames):
            raise SystemExit("%s: %d pictures but %d reference frames" % (
                case, len(job.pictures), len(frames)))
        self.jobs.append(job)
        self.produced[ctx] = 0
        self.collected[ctx] = 0
        return job

    def place(self):
        """Lay out bitstreams and rings of every job, after mutations."""
        for job in self.jobs:
            finish(job, self.memory)
            self.model.configure(job.ctx, enable=True, sync=job.sync, entries=job.ring_entries)

    def write(self, offset, value):
        self.commands.append("W %04x %08x" % (offset, value & 0xFFFF_FFFF))

    def read(self, offset, value, mask=0xFFFF_FFFF):
        self.commands.append("R %04x %08x %08x" % (offset, value & 0xFFFF_FFFF, mask))

    def global_setup(self, wd_limit=None, irq=False, ring_bytes=RING_BYTES, rc=False, l2=False,
                     rws=False, bypass=False):
        if not hasattr(self, "ring_bases"):
            self.ring_bytes = ring_bytes
            self.ring_bases = [self.memory.alloc(ring_bytes, ring_bytes)
                               for _ in range(self.num_ed)]
        for ring, base in enumerate(self.ring_bases):
            offset = D["R_RING0_BASE_LO"] + ring * D["R_RING_STRIDE"]
            self.write(offset, base)
            self.write(offset + 4, base >> 32)
            self.write(offset + 8, ring_bytes)
        if wd_limit is not None:
            self.write(D["R_WD_LIMIT"], wd_limit)
        if irq:
            self.write(D["R_CTX_PENDING_EN"], sum(1 << job.ctx for job in self.jobs))
            self.write(D["R_IRQ_ENABLE"], 1 << D["IRQ_CTX"])
            self.commands.append("MODE irq")
        for job in self.jobs:
            ctrl = (1 << D["CC_ENABLE"]) | ((1 << D["CC_SYNC"]) if job.sync else 0)
            if getattr(job, "rws", False):
                ctrl |= 1 << D["CC_RWS_EN"]
            self.write(ctx_reg(job.ctx, "DESC_BASE_LO"), job.desc_base)
            self.write(ctx_reg(job.ctx, "DESC_BASE_HI"), job.desc_base >> 32)
            self.write(ctx_reg(job.ctx, "DESC_SIZE"), job.ring_entries)
            self.write(ctx_reg(job.ctx, "STAT_BASE_LO"), job.stat_base)
            self.write(ctx_reg(job.ctx, "STAT_BASE_HI"), job.stat_base >> 32)
            self.write(ctx_reg(job.ctx, "STAT_SIZE"), job.stat_entries)
            self.write(ctx_reg(job.ctx, "CTRL"), ctrl)
        # The full build runs with the L2 and recompression on unless the
        # scenario asks for bypass. rc also compares the compressed copy.
        self.rc = rc and not self.edge
        self.bypass = bypass or self.edge
        ctrl = 1 << D["CTRL_ENABLE"]
        if self.rc or not self.bypass:
            ctrl |= (1 << D["CTRL_L2_EN"]) | (1 << D["CTRL_RC_EN"])
        if l2 and not self.edge:
            ctrl |= 1 << D["CTRL_L2_EN"]
        if rws and not self.edge:
            ctrl |= 1 << D["CTRL_RWS_EN"]
        self.write(D["R_CTRL"], ctrl)

    def poll(self, offset, value, mask=0xFFFF_FFFF, cycles=200000):
        self.commands.append("POLL %04x %08x %08x %d" % (offset, value & 0xFFFF_FFFF, mask,
                                                        cycles))

    def counters(self):
        """Status and MB counters against the model; every admitted MB is
        written back once, decoded or concealed."""
        statuses = self.model_statuses
        mbs = 0
        for job in self.jobs:
            for pic in job.pictures:
                status = self.status_of(job, pic)
                if status.result not in (D["RESULT_REJECTED"], D["RESULT_FLUSHED"]):
                    mbs += pic.mbs
        self.read(D["R_PERF_PICS"], len(statuses))
        self.read(D["R_PERF_MBS"], mbs)
        self.commands.append("PERF")

    def reset(self, cycles=20, access=0):
        """Reset the design: the model starts again with an empty buffer table."""
        self.commands.append("RESET %d %d" % (cycles, access))
        self.model = tlm.Model(num_ctx=self.model.contexts.__len__(),
                               max_width_mbs=self.model.max_width,
                               max_height_mbs=self.model.max_height, num_re=self.model.num_re)
        for job in self.jobs:
            self.model.configure(job.ctx, enable=True, sync=job.sync, entries=job.ring_entries)
            self.produced[job.ctx] = 0
            self.collected[job.ctx] = 0
        self.model_statuses = []

    def produce_unchecked(self, job, count):
        """Ring the doorbell without any expectation, before a reset."""
        self.write(ctx_reg(job.ctx, "DESC_PROD"), count)

    # traffic
    def produce(self, job, count=None):
        """Queue the job's next pictures and ring its doorbell."""
        start = self.produced[job.ctx]
        end = len(job.pictures) if count is None else start + count
        for pic in job.pictures[start:end]:
            desc = tlm.Descriptor.from_bytes(pic.descriptor,
                                             axi_error=getattr(pic, "desc_axi_error", False))
            self.model.queue(job.ctx, desc, job.outcomes.get(pic.number))
        self.produced[job.ctx] = end
        self.write(ctx_reg(job.ctx, "DESC_PROD"), end)

    def wait(self, job):
        """Collect every status owed so far and compare the pictures."""
        self.model_statuses = self.model.run()
        owed = self.produced[job.ctx]
        self.commands.append("WAIT %d %d" % (job.ctx, owed))
        for pic in job.pictures[self.collected[job.ctx]:owed]:
            status = self.status_of(job, pic)
            check = getattr(pic, "check", None)
            if check == "gray":
                self.compare(job, pic, job.layout.gray_frame())
            elif check == "written":
                self.compare(job, pic, job.frames[pic.display], values=False)
            elif check == "values":
                self.compare(job, pic, job.frames[pic.display])
            elif check is None and status.clean:
                self.compare(job, pic, job.frames[pic.display])
        self.collected[job.ctx] = owed

    def status_of(self, job, pic):
        for status in self.model_statuses:
            if status.ctx == job.ctx and status.seq == pic.desc_index:
                return status
        raise SystemExit("no status predicted for ctx %d picture %d" % (job.ctx, pic.number))

    def compare(self, job, pic, frame, values=True):
        number = self.picture_ids
        self.picture_ids += 1
        runs = job.layout.tile_rows(frame)
        if values and self.rc and pic.check is None:
            compressed, size = rcmodel.picture_copy(job.layout, runs)
            runs = runs + compressed
            self.notes.append("check %d: compressed copy %d bytes" % (number, size))
        words = {}
        for offset, data in runs:
            address = pic.base + offset
            for index, byte in enumerate(data):
                base = (address + index) // MEM_WORD * MEM_WORD
                word, mask = words.setdefault(base, (bytearray(MEM_WORD), [0]))
                word[address + index - base] = byte
                mask[0] |= 1 << (address + index - base)
        self.expect.append((number, words))
        self.commands.append(("PIC %d" if values else "PICW %d") % number)
        self.notes.append("check %d: ctx %d picture %d %s" % (
            number, job.ctx, pic.number, "values" if values else "written"))

    def regions(self):
        """Writable (W) and readable (R) ranges, and padding that is never
        written (N). Reads are allowed on whole 32-byte words."""
        out = []
        for job in self.jobs:
            out.append((job.desc_base, job.desc_base + job.ring_entries * D["DESC_BYTES"] - 1, "R"))
            for pic in job.pictures:
                length = struct.unpack_from("<I", pic.descriptor, D["D_BS_LEN"])[0]
                start = pic.bs_addr - pic.bs_addr % MEM_WORD
                out.append((start, align(pic.bs_addr + max(length, 1), MEM_WORD) - 1, "R"))
            for base in sorted(set(p.base for p in job.pictures)):
                out.append((base, base + job.layout.size - 1, "R"))
        for base in getattr(self, "ring_bases", []):
            out.append((base, base + self.ring_bytes - 1, "R"))
        for base in getattr(self, "ring_bases", []):
            out.append((base, base + self.ring_bytes - 1, "W"))
        for job in self.jobs:
            out.append((job.stat_base, job.stat_base + job.stat_entries * D["STATUS_BYTES"] - 1,
                        "W"))
            layout = job.layout
            used = 64 * layout.width_mbs
            for base in sorted(set(p.base for p in job.pictures)):
                out.append((base, base + layout.size - 1, "W"))
                if used == layout.pitch:
                    continue
                for section, rows in (("luma", layout.luma_rows),
                                      ("chroma", layout.chroma_rows)):
                    for row in range(rows):
                        start = base + layout.offset[section] + row * layout.pitch
                        out.append((start + used, start + layout.pitch - 1, "N"))
        return out

    def layout(self):
        """Status rings (S), record rings of each ED (E) and picture buffers
        with their size in MBs (B), for the write ID and progress checks."""
        lines = []
        for job in self.jobs:
            lines.append("S %010x %x 0 0" % (job.stat_base, job.stat_entries * D["STATUS_BYTES"]))
        # A test that moves the rings lists each ED's rings in turn
        for index, base in enumerate(getattr(self, "ring_bases", [])):
            lines.append("E %010x %x %d 0" % (base, self.ring_bytes, index % self.num_ed))
        for job in self.jobs:
            for base in sorted(set(p.base for p in job.pictures)):
                lines.append("B %010x %x %d %d" % (base, job.layout.size, job.layout.width_mbs,
                                                  job.layout.height_mbs))
        return lines

    # output
    def save(self, out):
        os.makedirs(out, exist_ok=True)
        write_words(os.path.join(out, "mem.hex"), self.memory.words())
        with open(os.path.join(out, "cmd.txt"), "w") as handle:
            for line in self.commands:
                handle.write(line + "\n")
            handle.write("END\n")
        with open(os.path.join(out, "expect.hex"), "w") as handle:
            for number, words in self.expect:
                for address in sorted(words):
                    word, mask = words[address]
                    handle.write("%d %010x %s %08x\n" % (number, address,
                                                         bytes(word)[::-1].hex(), mask[0]))
        with open(os.path.join(out, "status.hex"), "w") as handle:
            for entry in getattr(self, "model_statuses", []):
                fields = ["%d" % entry.ctx, "%d" % entry.seq]
                for value, mask in zip(entry.words, entry.masks):
                    fields.append("%08x %08x" % (value & 0xFFFF_FFFF, mask))
                fields.append("%d %08x %d %d" % (entry.total, entry.anyof, entry.width,
                                                 entry.height))
                handle.write(" ".join(fields) + "\n")
        with open(os.path.join(out, "regions.txt"), "w") as handle:
            for low, high, kind in self.regions():
                handle.write("%s %010x %010x\n" % (kind, low, high))
        with open(os.path.join(out, "layout.txt"), "w") as handle:
            for line in self.layout():
                handle.write(line + "\n")
        for name, lines in getattr(self, "extra_files", {}).items():
            with open(os.path.join(out, name), "w") as handle:
                handle.write("".join(line + "\n" for line in lines))
        with open(os.path.join(out, "pictures.txt"), "w") as handle:
            for job in self.jobs:
                for pic in job.pictures:
                    handle.write("ctx %d %s %d types=%s poc=%d display=%d slot=%d base=%010x "
                                 "dpb=%d slices=%d mbs=%d size=%dx%d\n" % (
                                     job.ctx, job.case, pic.number,
                                     "".join("PBI"[t] for t in pic.types), pic.poc,
                                     pic.display, pic.slot, pic.base, len(pic.dpb),
                                     len(pic.slices), pic.mbs, pic.width_mbs, pic.height_mbs))
            for status in getattr(self, "model_statuses", []):
                handle.write("expect %r\n" % status)
            for note in self.notes:
                handle.write(note + "\n")


def main():
    import scenarios
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--scenario", required=True, help="one of: " + ", ".join(
        sorted(scenarios.SCENARIOS)))
    parser.add_argument("--out", required=True)
    parser.add_argument("--edge", action="store_true")
    args = parser.parse_args()
    bench = Bench(edge=args.edge)
    scenarios.SCENARIOS[args.scenario](bench)
    bench.save(args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
