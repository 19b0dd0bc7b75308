#!/usr/bin/env python3
# ============================================================================
# scen_rec_cover.py : error record cover and lost slice records
# ============================================================================
"""Top-level scenarios on how far an error record covers concealed MBs, with
record writes lost on the ring (interface specification, sections 7.2, 7.7
and 9.1). The streams are small CABAC IDR pictures of I_PCM MBs, written here
with the CABAC model of the slice testbenches, so that an intact MB is its
own PCM samples and a concealed MB is 128 (DC_NONE). The expected status
entries come from the transaction-level model with the counts and flags that
the specification gives for each record sequence.

python3 dv/model/scen_rec_cover.py --scenario NAME --out DIR [--edge]
"""

import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "tb", "entropy_common"))
sys.path.insert(0, os.path.join(HERE, "..", "tb", "cabac"))
import cabac_model      # noqa: E402
import h264_bits        # noqa: E402
import h264_mb          # noqa: E402
import host             # noqa: E402
import scen_slice_hdr   # noqa: E402
import scenarios        # noqa: E402

D = host.D
tlm_field = host.tlm.field
ALL = scenarios.ALL
errf = scenarios.errf
prepare = scenarios.prepare

SLVERR = 2
NAL_IDR = 5
SLICE_QP = 26
# mb_qp_delta of the illegal MB, one past the top of -26 to 25
BAD_QP_DELTA = 26
SAMPLE_SEED = 17
RING_BYTES = 8192
BEAT_BYTES = 32
WD_LIMIT = 1000

# Record lengths in words (section 7.2): an I slice record has no weight
# words, and an I_PCM MB record is its three fixed words and 48 sample words
PIC_WORDS = 46
SLICE_WORDS = 5
PCM_WORDS = 51
ERR_WORDS = 1

# Words left on the ring where a lost write was to land. None of them is a
# pad word, an error record or an end-of-picture word, and each fails its
# header check as one word: an MB type of length 378, type 13, a slice type
# of length 2 and type 15.
OLDER_WORDS = [0x3BD4_77C4_E67F_67EB, 0xDC08_6F3C_4D3F_4652,
               0x2010_5A5A_0000_0000, 0xF0E1_D2C3_B4A5_9687]
LENGTHS = {D["REC_PIC"]: (PIC_WORDS, PIC_WORDS), D["REC_SLICE"]: (5, 37),
           D["REC_MB"]: (D["MB_FIXED_WORDS"], D["REC_MAX_MB_WORDS"]),
           D["REC_ERR"]: (1, 1), D["REC_EOP"]: (1, 1)}


def skipped_as_one_word(word):
    kind = tlm_field(word, D["REC_TYPE"])
    if kind == D["REC_PAD"]:
        return False
    if kind not in LENGTHS:
        return True
    low, high = LENGTHS[kind]
    return not low <= tlm_field(word, D["REC_LEN"]) <= high


# ----------------------------------------------------------------------------
# Stream writer
# ----------------------------------------------------------------------------
def pcm_mb(rng, addr):
    mb = h264_mb.MB(addr, h264_mb.SLICE_I)
    mb.kind = h264_mb.KIND_I_PCM
    mb.pcm = [rng.randint(1, 255) for _ in range(384)]
    mb.qp = SLICE_QP
    mb.cbf_ldc = 1
    mb.cbf_l = [1] * 16
    mb.cbf_cdc = [1, 1]
    mb.cbf_cac = [[1] * 4, [1] * 4]
    mb.mbtype = mb.intra_code()
    return mb


def bad_mb(addr):
    """Intra 16x16 MB, DC prediction and one luma DC level, whose
    mb_qp_delta lies outside its range."""
    mb = h264_mb.MB(addr, h264_mb.SLICE_I)
    mb.kind = h264_mb.KIND_I_16X16
    mb.i16mode = 2
    mb.cmode = 0
    mb.qpd = BAD_QP_DELTA
    mb.qp = SLICE_QP
    mb.blocks[(h264_mb.CAT_LUMA_DC, 0)] = [1] + [0] * 15
    mb.cbf_ldc = 1
    mb.mbtype = mb.intra_code()
    return mb


def slice_nal(model_pic, first, mbs, frame_num):
    sp = {"type": h264_mb.SLICE_I, "first": first, "qp": SLICE_QP, "idc": 0, "nref0": 0,
          "nref1": 0, "dspatial": 0, "t8x8": 0, "d8x8": 1, "cip": 0}
    header = h264_bits.slice_header(sp, frame_num, 0, True, 3, True)
    data = cabac_model.encode_slice(model_pic, sp, mbs)[0]
    return h264_bits.nal(NAL_IDR, 3, header.tobytes() + data)


class Slice:
    """One slice of a picture: its first MB, its MB count, where its data
    fails (index of the illegal MB within the slice) and whether its header
    fails (frame_num other than D_FRAME_NUM)."""

    def __init__(self, first, count, bad=None, header=False):
        self.first = first
        self.count = count
        self.bad = bad
        self.header = header

    @property
    def written(self):
        """MBs whose records the ED writes."""
        if self.header:
            return 0
        return self.count if self.bad is None else self.bad

    @property
    def error_addr(self):
        if self.header:
            return self.first
        if self.bad is not None:
            return self.first + self.bad
        return None


def picture_stream(rng, width, height, slices):
    """Intact and damaged slice NAL units of one picture, and the PCM
    samples of every MB that an intact slice carries."""
    model_pic = h264_mb.Picture(width, height)
    intact, damaged = [], []
    samples = {}
    for slc in slices:
        mbs = []
        for index in range(slc.count if slc.bad is None else slc.bad + 1):
            addr = slc.first + index
            mb = bad_mb(addr) if index == slc.bad else pcm_mb(rng, addr)
            if mb.pcm_mb:
                samples[addr] = mb.pcm
            model_pic.mbs[addr] = mb
            mbs.append(mb)
        unit = slice_nal(model_pic, slc.first, mbs, 0)
        intact.append(unit)
        damaged.append(slice_nal(model_pic, slc.first, mbs, 1) if slc.header else unit)
    return intact, damaged, samples


def expected_frame(width, height, samples, decoded):
    """yuv420p frame: PCM samples of the decoded MBs, 128 elsewhere."""
    luma_width = 16 * width
    luma = bytearray([128]) * (luma_width * 16 * height)
    cb = bytearray([128]) * (luma_width * 4 * height)
    cr = bytearray([128]) * (luma_width * 4 * height)
    for addr in decoded:
        pcm = samples[addr]
        x, y = addr % width, addr // width
        for row in range(16):
            start = (16 * y + row) * luma_width + 16 * x
            luma[start:start + 16] = bytes(pcm[16 * row:16 * row + 16])
        for plane, base in ((cb, 256), (cr, 320)):
            for row in range(8):
                start = (8 * y + row) * (luma_width // 2) + 8 * x
                plane[start:start + 8] = bytes(pcm[base + 8 * row:base + 8 * row + 8])
    return bytes(luma + cb + cr)


# ----------------------------------------------------------------------------
# Record layout on the ring (section 7.2)
# ----------------------------------------------------------------------------
def record_layout(slices):
    """[(kind, slice index, first word, words)] of the records that the ED
    writes for a picture, from ring offset 0."""
    out = []
    word = 0

    def put(kind, index, words):
        nonlocal word
        out.append((kind, index, word, words))
        word += words
    put("PIC", None, PIC_WORDS)
    for index, slc in enumerate(slices):
        if slc.header:
            put("ERR", index, ERR_WORDS)
            continue
        put("SLICE", index, SLICE_WORDS)
        for mb in range(slc.written):
            put("MB", index, PCM_WORDS)
        if slc.bad is not None:
            put("ERR", index, ERR_WORDS)
    put("EOP", None, 1)
    return out


def record_offset(slices, kind, index):
    for record in record_layout(slices):
        if record[0] == kind and record[1] == index:
            return 8 * record[2]
    raise SystemExit("no %s record of slice %s" % (kind, index))


# ----------------------------------------------------------------------------
# Pictures and rings
# ----------------------------------------------------------------------------
class Case:
    """One picture: its slices, the record whose write is lost as (kind,
    slice index) or None, the MBs that must be decoded and the flags."""

    def __init__(self, name, slices, lose, decoded, flags):
        self.name = name
        self.slices = slices
        self.lose = lose
        self.decoded = decoded
        self.flags = flags


def add_cases(bench, width, height, cases, ctx=0):
    rng = random.Random(SAMPLE_SEED)
    stream = h264_bits.sps(width, height, 1, 1) + h264_bits.pps(1, 0, 0)
    damaged = []
    frames = []
    for case in cases:
        intact, units, samples = picture_stream(rng, width, height, case.slices)
        stream += b"".join(intact)
        damaged.append(b"".join(units))
        frames.append(expected_frame(width, height, samples, case.decoded))
    job = host.Job("rec_cover", frames, 16 * width, 16 * height, ctx=ctx)
    host.plan(job, stream, bench.memory)
    if len(job.pictures) != len(cases):
        raise SystemExit("%d pictures planned for %d cases" % (len(job.pictures), len(cases)))
    bench.jobs.append(job)
    bench.produced[ctx] = 0
    bench.collected[ctx] = 0
    prepare(job)
    for pic, case, data in zip(job.pictures, cases, damaged):
        if pic.display != pic.number:
            raise SystemExit("picture %d is displayed as %d" % (pic.number, pic.display))
        pic.bitstream = data
        pic.check = "values"
        if case.flags:
            job.outcomes[pic.number] = {"result": D["RESULT_CONCEALED"], "flags": case.flags}
    return job


def ctrl_value(bench):
    value = 1 << D["CTRL_ENABLE"]
    if not bench.edge:
        value |= (1 << D["CTRL_L2_EN"]) | (1 << D["CTRL_RC_EN"])
    return value


def fresh_rings(bench, rings):
    """Once idle, stop admission and give every ED a ring of its own that
    no picture has written, so the next picture starts at ring offset 0."""
    idle = 1 << D["GS_IDLE"]
    bench.poll(D["R_STATUS"], idle, idle)
    bench.write(D["R_CTRL"], 0)
    bases = [bench.memory.alloc(RING_BYTES, RING_BYTES) for _ in range(bench.num_ed)]
    for ring, base in enumerate(bases):
        offset = D["R_RING0_BASE_LO"] + ring * D["R_RING_STRIDE"]
        bench.write(offset, base)
        bench.write(offset + 4, base >> 32)
        bench.write(offset + 8, RING_BYTES)
    bench.write(D["R_CTRL"], ctrl_value(bench))
    rings += bases
    return bases


def lose_write(bench, bases, offset):
    """The record write burst that carries ring offset offset answers
    SLVERR and stores nothing, so the older words of its beat stay."""
    if not all(skipped_as_one_word(word) for word in OLDER_WORDS):
        raise SystemExit("an older word would be taken as a record")
    start = offset - offset % BEAT_BYTES
    for base in bases:
        for index, word in enumerate(OLDER_WORDS):
            bench.commands.append("MEMWORD %010x %016x" % (base + start + 8 * index, word))
        bench.commands.append("DRAMERRN %010x %010x 0 1 %d 100 1" % (
            base + offset, base + offset + 7, SLVERR))


def run_cases(bench, job, cases):
    bench.place()
    bench.global_setup(wd_limit=WD_LIMIT, ring_bytes=RING_BYTES)
    rings = list(bench.ring_bases)
    bases = list(bench.ring_bases)
    for number, case in enumerate(cases):
        if number:
            bases = fresh_rings(bench, rings)
        if case.lose:
            kind, index = case.lose
            offset = record_offset(case.slices, kind, index)
            lose_write(bench, bases, offset)
            bench.notes.append("picture %d (%s): %s record of slice %d at ring offset 0x%x lost" % (
                number, case.name, kind, index, offset))
        bench.produce(job, 1)
        bench.wait(job)
        if case.lose:
            bench.commands.append("DRAMCLR")
    bench.counters()
    bench.ring_bases = rings


def pin_all(bench, job, cases):
    for pic, case in zip(job.pictures, cases):
        if case.flags:
            concealed = [mb for mb in range(pic.mbs) if mb not in case.decoded]
            scen_slice_hdr.pin_counts(bench, job, pic, concealed)


# ----------------------------------------------------------------------------
# Scenarios
# ----------------------------------------------------------------------------
def slice_lost(bench):
    # A slice of one MB whose data fails at MB 0, then a slice of the other
    # MBs whose slice record write is lost. The error record covers MB 0
    # alone, so every other MB is concealed without a cover.
    width, first = (4, 2) if bench.edge else (3, 1)
    height = 2
    slices = [Slice(0, first, bad=0), Slice(first, width * height - first)]
    flags = errf("ENTROPY", "RECORD", "AXI", "MISSING_MB")
    cases = [Case("slice_lost", slices, ("SLICE", 1), [], flags)]
    job = add_cases(bench, width, height, cases)
    run_cases(bench, job, cases)
    pin_all(bench, job, cases)


SCENARIOS = {
    "slice_lost": slice_lost,
}


def main():
    return scenarios.scenario_main(__doc__, SCENARIOS)


if __name__ == "__main__":
    sys.exit(main())
