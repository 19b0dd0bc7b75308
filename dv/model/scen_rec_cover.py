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
errf = scenarios.errf
prepare = scenarios.prepare

SLVERR = 2
NAL_IDR = 5
SLICE_QP = 26
# mb_qp_delta of the illegal MB, one past the top of -26 to 25
BAD_QP_DELTA = 26
SAMPLE_SEED = 17
BEAT_BYTES = 32
WD_LIMIT = 1000

# Record lengths in words (section 7.2): an I slice record has no weight
# words, and an I_PCM MB record is its three fixed words and 48 sample words
PIC_WORDS = 46
SLICE_WORDS = 5
PCM_WORDS = 51
ERR_WORDS = 1
# Picture record words 18 to 45 hold the scaling lists, all 16 when flat
FLAT_LIST_WORD = 18
FLAT_LIST = 0x1010_1010_1010_1010
BLOCK_BYTES = D["MEM_BLOCK_BYTES"]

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
    """Intact and damaged slice NAL units of one picture, and the I_PCM MBs
    of its slices by address."""
    model_pic = h264_mb.Picture(width, height)
    intact, damaged = [], []
    pcm = {}
    for slc in slices:
        mbs = []
        for index in range(slc.count if slc.bad is None else slc.bad + 1):
            addr = slc.first + index
            mb = bad_mb(addr) if index == slc.bad else pcm_mb(rng, addr)
            if mb.pcm_mb:
                pcm[addr] = mb
            model_pic.mbs[addr] = mb
            mbs.append(mb)
        unit = slice_nal(model_pic, slc.first, mbs, 0)
        intact.append(unit)
        damaged.append(slice_nal(model_pic, slc.first, mbs, 1) if slc.header else unit)
    return intact, damaged, pcm


def expected_frame(width, height, pcm, decoded):
    """yuv420p frame: PCM samples of the decoded MBs, 128 elsewhere."""
    luma_width = 16 * width
    luma = bytearray([128]) * (luma_width * 16 * height)
    cb = bytearray([128]) * (luma_width * 4 * height)
    cr = bytearray([128]) * (luma_width * 4 * height)
    for addr in decoded:
        samples = pcm[addr].pcm
        x, y = addr % width, addr // width
        for row in range(16):
            start = (16 * y + row) * luma_width + 16 * x
            luma[start:start + 16] = bytes(samples[16 * row:16 * row + 16])
        for plane, base in ((cb, 256), (cr, 320)):
            for row in range(8):
                start = (8 * y + row) * (luma_width // 2) + 8 * x
                plane[start:start + 8] = bytes(samples[base + 8 * row:base + 8 * row + 8])
    return bytes(luma + cb + cr)


# ----------------------------------------------------------------------------
# Record words on the ring (sections 7.2 to 7.7)
# ----------------------------------------------------------------------------
def header(kind, length, **fields):
    word = host.put_field(0, D["REC_TYPE"], D["REC_" + kind])
    word = host.put_field(word, D["REC_LEN"], length)
    for name, value in fields.items():
        word = host.put_field(word, D[name], value)
    return word


def ring_words(slices, pcm):
    """[(record, word)] of every ring word that the ED writes for a picture
    from ring offset 0, a record being (kind, slice index or MB address).
    Words that depend on the decode tag are None. Scaling lists are flat."""
    out = []
    out += [(("PIC", None), None)] * FLAT_LIST_WORD
    out += [(("PIC", None), FLAT_LIST)] * (PIC_WORDS - FLAT_LIST_WORD)
    for index, slc in enumerate(slices):
        if slc.header:
            out.append((("ERR", index), header("ERR", ERR_WORDS, ERR_MB_ADDR=slc.first,
                                               ERR_CODE=errf("SLICE_HDR"))))
            continue
        word = header("SLICE", SLICE_WORDS, SLC_FIRST_MB=slc.first, SLC_TYPE=D["SLICE_I"],
                      SLC_DBK_IDC=1)
        out += [(("SLICE", index), word)] + [(("SLICE", index), 0)] * (SLICE_WORDS - 1)
        for addr in range(slc.first, slc.first + slc.written):
            words = [word for word, _ in h264_mb.mb_record(pcm[addr])]
            words[0] = host.put_field(words[0], D["REC_LEN"], len(words))
            if len(words) != PCM_WORDS:
                raise SystemExit("MB %d record of %d words" % (addr, len(words)))
            out += [(("MB", addr), word) for word in words]
        if slc.bad is not None:
            out.append((("ERR", index), header("ERR", ERR_WORDS, ERR_MB_ADDR=slc.error_addr,
                                               ERR_CODE=errf("ENTROPY"))))
    out.append((("EOP", None), None))
    while len(out) % (BEAT_BYTES // 8):
        out.append((("PAD", None), 0))
    return out


def record_offset(words, record):
    for index, (owner, _) in enumerate(words):
        if owner == record:
            return 8 * index
    raise SystemExit("no record %s" % (record,))


# ----------------------------------------------------------------------------
# Pictures and rings
# ----------------------------------------------------------------------------
class Case:
    """One picture: its slices, the records whose writes are lost, the MBs
    that must be decoded and the flags."""

    def __init__(self, name, slices, lose, decoded, flags):
        self.name = name
        self.slices = slices
        self.lose = lose
        self.decoded = list(decoded)
        self.flags = flags


def add_cases(bench, width, height, cases, ctx=0):
    rng = random.Random(SAMPLE_SEED)
    stream = h264_bits.sps(width, height, 1, 1) + h264_bits.pps(1, 0, 0)
    damaged = []
    frames = []
    for case in cases:
        intact, units, pcm = picture_stream(rng, width, height, case.slices)
        stream += b"".join(intact)
        damaged.append(b"".join(units))
        frames.append(expected_frame(width, height, pcm, case.decoded))
        case.words = ring_words(case.slices, pcm)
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


def check_older_words():
    if not all(skipped_as_one_word(word) for word in OLDER_WORDS):
        raise SystemExit("an older word would be taken as a record")


def lose_beat(bench, base, offset):
    """The record write burst that carries ring offset offset answers
    SLVERR and stores nothing, so the older words of its beat stay."""
    check_older_words()
    start = offset - offset % BEAT_BYTES
    for index, word in enumerate(OLDER_WORDS):
        bench.commands.append("MEMWORD %010x %016x" % (base + start + 8 * index, word))
    bench.commands.append("DRAMERRN %010x %010x 0 1 %d 100 1" % (
        base + offset, base + offset + 7, SLVERR))


def lose_records(bench, base, start, words, records):
    """Every record write burst that carries a word of the given records
    answers SLVERR and stores nothing. Older words stay in place of those
    records. How the ED groups beats into bursts depends on the memory's
    timing, so the rest of each 256-byte block that such a burst can reach
    already holds the words that the ED writes there. The picture's words
    start at ring word start."""
    check_older_words()
    lost = [index for index, (owner, _) in enumerate(words) if owner in records]
    if not lost or lost != list(range(lost[0], lost[-1] + 1)):
        raise SystemExit("lost records %s are not one run of words" % (records,))
    per_block = BLOCK_BYTES // 8
    first = start + lost[0]
    last = start + lost[-1]
    fill = []
    for position in range(max(first - first % per_block, start),
                          min(last - last % per_block + per_block, start + len(words))):
        index = position - start
        owner, word = words[index]
        if index in lost:
            word = OLDER_WORDS[(index - lost[0]) % len(OLDER_WORDS)]
        elif word is None:
            raise SystemExit("a lost burst could reach the decode tag of the %s record" %
                             owner[0])
        fill.append((8 * position, word))
    for offset, word in fill:
        bench.commands.append("MEMWORD %010x %016x" % (base + offset, word))
    bench.commands.append("DRAMERRN %010x %010x 0 1 %d 100 0" % (
        base + 8 * first, base + 8 * last + 7, SLVERR))
    return 8 * first, 8 * (last + 1)


def run_cases(bench, job, cases, lose=lose_records):
    # One picture is in flight at a time, so ED 0 takes each of them, as in
    # the other ring loss tests. Ring positions run on across pictures and
    # enables, so each picture starts where the one before ended.
    bench.place()
    bench.global_setup(wd_limit=WD_LIMIT)
    base = bench.ring_bases[0]
    start = 0
    for number, case in enumerate(cases):
        if case.lose:
            low, high = lose(bench, base, start, case.words, case.lose)
            bench.notes.append("picture %d (%s): writes of ring offsets 0x%x to 0x%x lost" % (
                number, case.name, low, high - 1))
        bench.produce(job, 1)
        bench.wait(job)
        if case.lose:
            bench.commands.append("DRAMCLR")
        start += len(case.words)
    if 8 * start > bench.ring_bytes:
        raise SystemExit("the pictures wrap the ring")
    bench.counters()
    for pic, case in zip(job.pictures, cases):
        if case.flags:
            concealed = [mb for mb in range(pic.mbs) if mb not in case.decoded]
            scen_slice_hdr.pin_counts(bench, job, pic, concealed)


# ----------------------------------------------------------------------------
# Scenarios
# ----------------------------------------------------------------------------
def slice_lost(bench):
    # A slice of MB 0 (full) or MBs 0 and 1 (edge) whose data fails at MB 0,
    # then a slice of the other MBs. Only the 32-byte burst at ring offset
    # 0x1A0, which holds words 0 to 3 of that slice's record, is lost. The
    # error record then covers MB 0 alone, and no other MB is covered.
    width, first = (4, 2) if bench.edge else (3, 1)
    height = 2
    slices = [Slice(0, first, bad=0), Slice(first, width * height - first)]
    flags = errf("ENTROPY", "RECORD", "AXI", "MISSING_MB")
    cases = [Case("slice_lost", slices, [("SLICE", 1)], [], flags)]
    job = add_cases(bench, width, height, cases)

    def lose(bench, base, start, words, records):
        offset = 8 * start + record_offset(words, records[0])
        lose_beat(bench, base, offset)
        return offset, offset + BEAT_BYTES
    run_cases(bench, job, cases, lose)


def cover(bench):
    # 4x2 MB pictures, one after the other. The records lost, and the
    # decoded MBs that the specification then gives:
    #
    #   1  MB 0 fails, slice 1 (MBs 1-3) record lost, slice 2 (4-7) intact:
    #      the error record covers MB 0 alone
    #   2  MB 0 fails, slice 1 (MBs 1-2) header fails and its lone error
    #      record is lost, slice 2 (3-7) intact
    #   3  slice 0 (MBs 0-1) header fails, slice 1 (2-4) record lost,
    #      slice 2 (5-7) intact: the lone error record covers MB 0 alone
    #   4  slice 1 (MBs 4-7) fails at MB 5, and its error record is the last
    #      record before the end of picture: it covers MBs 5 to 7
    #   5  slices 0 (MBs 0-1) and 1 (2-4) fail at MBs 1 and 3, slice 2 intact:
    #      each error record covers up to the next slice's first MB
    #   6  as 5 with the header of slice 1 failing: its lone error record
    #      ends the first cover and covers MBs 2 to 4
    #   7  as 5 with slice 1's record lost: the first error record covers
    #      MB 1 alone and MB 2 is uncovered
    #   8  slice 0 (MBs 0-4) fails at MB 4 and the records of MBs 2 and 3
    #      are lost: the error record names MB 4, past the expected MB 2,
    #      and covers MB 4 alone, so MBs 2 and 3 are uncovered
    #   9  slices 0 (MBs 0-3) and 1 (4-7) intact, slice 1's record lost:
    #      the MB records of MBs 4 to 7 follow no valid slice record
    #  10  as 9 with slice 0's record lost: the MB records of MBs 0 to 3
    #      follow the picture record
    #  11  one intact slice
    #
    # Every lost write also sets ERRF_AXI and ERRF_RECORD, and every MB that
    # is concealed without a cover ERRF_MISSING_MB.
    lost = errf("RECORD", "AXI", "MISSING_MB")
    cases = [
        Case("slice lost after an error", [Slice(0, 1, bad=0), Slice(1, 3), Slice(4, 4)],
             [("SLICE", 1)], range(4, 8), errf("ENTROPY") | lost),
        Case("lone error record lost", [Slice(0, 1, bad=0), Slice(1, 2, header=True),
                                        Slice(3, 5)],
             [("ERR", 1)], range(3, 8), errf("ENTROPY", "SLICE_HDR") | lost),
        Case("slice lost after a lone error record",
             [Slice(0, 2, header=True), Slice(2, 3), Slice(5, 3)],
             [("SLICE", 1)], range(5, 8), errf("SLICE_HDR") | lost),
        Case("error record before the end of picture", [Slice(0, 4), Slice(4, 4, bad=1)],
             [], range(0, 5), errf("ENTROPY")),
        Case("two slices in error", [Slice(0, 2, bad=1), Slice(2, 3, bad=1), Slice(5, 3)],
             [], [0, 2, 5, 6, 7], errf("ENTROPY")),
        Case("error record then a lone one",
             [Slice(0, 2, bad=1), Slice(2, 3, header=True), Slice(5, 3)],
             [], [0, 5, 6, 7], errf("ENTROPY", "SLICE_HDR")),
        Case("two slices in error, the second's record lost",
             [Slice(0, 2, bad=1), Slice(2, 3, bad=1), Slice(5, 3)],
             [("SLICE", 1)], [0, 5, 6, 7], errf("ENTROPY") | lost),
        Case("error record past the expected MB", [Slice(0, 5, bad=4), Slice(5, 3)],
             [("MB", 2), ("MB", 3)], [0, 1, 5, 6, 7], errf("ENTROPY") | lost),
        Case("MB records after a lost slice record", [Slice(0, 4), Slice(4, 4)],
             [("SLICE", 1)], range(0, 4), lost),
        Case("MB records before the first slice record", [Slice(0, 4), Slice(4, 4)],
             [("SLICE", 0)], range(4, 8), lost),
        Case("intact", [Slice(0, 8)], [], range(0, 8), 0),
    ]
    job = add_cases(bench, 4, 2, cases)
    run_cases(bench, job, cases)


SCENARIOS = {
    "slice_lost": slice_lost,
    "cover": cover,
}


def main():
    return scenarios.scenario_main(__doc__, SCENARIOS)


if __name__ == "__main__":
    sys.exit(main())
