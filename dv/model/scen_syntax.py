#!/usr/bin/env python3
# ============================================================================
# scen_syntax.py : co-located, redundant slice and cut slice scenarios
# ============================================================================
"""Top-level scenarios on bitstream syntax: temporal direct with a co-located
picture that reads a dropped reference, redundant slices, and CABAC slices cut
inside dense residual. Expected status entries come from the
transaction-level model and pictures from ffmpeg.

python3 dv/model/scen_syntax.py --scenario NAME --out DIR [--edge]
"""

import argparse
import hashlib
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import h264        # noqa: E402
import host        # noqa: E402
import scenarios   # noqa: E402

D = host.D
ALL = scenarios.ALL
errf = scenarios.errf
prepare = scenarios.prepare
MEM_WORD = host.MEM_WORD


# ----------------------------------------------------------------------------
# Streams of SYNTAX_MANIFEST
# ----------------------------------------------------------------------------
def case_files(case):
    """Stream bytes and reference frames of a case, checked against the
    manifest's digests."""
    import gen_syntax
    info = gen_syntax.read_manifest()[case]
    out = []
    for suffix in (".264", ".yuv"):
        with open(os.path.join(gen_syntax.CASES_DIR, case + suffix), "rb") as handle:
            data = handle.read()
        if hashlib.sha256(data).hexdigest() != info["files"][case + suffix][1]:
            raise SystemExit("%s%s does not match SYNTAX_MANIFEST" % (case, suffix))
        out.append(data)
    data, raw = out
    size = info["width"] * info["height"] * 3 // 2
    frames = [raw[i:i + size] for i in range(0, len(raw), size)]
    return info, data, frames


def add_job(bench, case, ctx, stream=None):
    """A job of a case; stream, when given, is planned in place of the
    committed stream."""
    info, data, frames = case_files(case)
    job = host.Job(case, frames, info["width"], info["height"], ctx=ctx)
    host.plan(job, stream if stream is not None else data, bench.memory)
    if len(job.pictures) != len(frames):
        raise SystemExit("%s: %d pictures but %d reference frames" % (
            case, len(job.pictures), len(frames)))
    bench.jobs.append(job)
    bench.produced[ctx] = 0
    bench.collected[ctx] = 0
    prepare(job)
    return job


def slice_units(data):
    """(header, NAL unit with start code) of every slice of a stream."""
    sps_table, pps_table = {}, {}
    out = []
    for _, _, payload in h264.split_annexb(data):
        kind = payload[0] & 31
        if kind == 7:
            sps = h264.parse_sps(h264.unescape(payload[1:]))
            sps_table[sps["sps_id"]] = sps
        elif kind == 8:
            pps = h264.parse_pps(h264.unescape(payload[1:]), sps_table)
            pps_table[pps["pps_id"]] = pps
        elif kind in (1, 5):
            header = h264.parse_slice_header(payload, sps_table, pps_table)
            out.append((header, b"\x00\x00\x00\x01" + payload))
    return out


def compare_mbs(bench, job, pic, frame, mbs):
    """Compare only the listed MBs of a picture with the frame."""
    number = bench.picture_ids
    bench.picture_ids += 1
    layout = job.layout
    words = {}
    for offset, data in layout.tile_rows(frame):
        luma = offset < layout.offset["chroma"]
        section = layout.offset["luma" if luma else "chroma"]
        row = (offset - section) // layout.pitch
        mb_y = row // 4 if luma else row // 2
        for mb in mbs:
            if mb // layout.width_mbs != mb_y:
                continue
            start = 64 * (mb % layout.width_mbs)
            for index in range(start, start + 64):
                address = pic.base + offset + index
                base = address // MEM_WORD * MEM_WORD
                word, mask = words.setdefault(base, (bytearray(MEM_WORD), [0]))
                word[address - base] = data[index]
                mask[0] |= 1 << (address - base)
    bench.expect.append((number, words))
    bench.commands.append("PIC %d" % number)
    bench.notes.append("check %d: ctx %d picture %d MBs %s" % (number, job.ctx, pic.number,
                                                              sorted(mbs)))


# ----------------------------------------------------------------------------
# Temporal direct with a dropped reference of the co-located picture
# ----------------------------------------------------------------------------
COLOCATED_CASES = ("col_direct_last", "col_direct_last_ref", "col_direct_bottom_ref",
                   "col_direct_first_ref")


def col_quadrant(bench):
    # P2's top half reads I0 and its bottom half P1, and I0 has left the DPB
    # before the B picture, whose list 0 is [P1]. Only a direct quadrant
    # whose co-located block reads I0 may report ERRF_COLOCATED: quadrants
    # 2 and 3 must decode clean and match ffmpeg, quadrant 0 must flag. The
    # P picture after a reference B picture reports ERRF_REF_ERROR exactly
    # when the B picture carried a flag.
    for ctx, case in enumerate(COLOCATED_CASES):
        job = add_job(bench, case, ctx)
        bipred = [pic for pic in job.pictures if 1 in pic.types]
        if len(bipred) != 1 or bipred[0].dpb[0]["poc"] == 0 or len(bipred[0].dpb) != 2:
            raise SystemExit("%s: the B picture's DPB still holds I0" % case)
        if case == "col_direct_first_ref":
            flagged = bipred[0]
            job.outcomes[flagged.number] = {"result": D["RESULT_DECODED"],
                                            "flags": errf("COLOCATED")}
            for pic in job.pictures[flagged.number:]:
                pic.check = "written"
    scenarios.run_all(bench)


# ----------------------------------------------------------------------------
# Redundant slices
# ----------------------------------------------------------------------------
def redundant(bench):
    # Every redundant slice must be skipped without a flag, including those
    # whose first_mb_in_slice is past the picture, at an MB already decoded
    # or ahead of the picture's primary slice, because the Lobby-VDEC
    # Interface Specification skips such a slice before its checks count.
    # Each picture reads the one before, so a false flag also shows as
    # ERRF_REF_ERROR on the next picture.
    _, data, _ = case_files("redundant")
    units = slice_units(data)
    primary = [nal for header, nal in units if header["redundant_pic_cnt"] == 0]
    skipped = [header for header, _ in units if header["redundant_pic_cnt"]]
    if not skipped:
        raise SystemExit("redundant: no redundant slice in the stream")
    prefix = data[:data.index(primary[0])]
    job = add_job(bench, "redundant", 0, prefix + b"".join(primary))
    for pic in job.pictures:
        key = (pic.slices[0]["frame_num"], pic.slices[0]["poc_lsb"])
        pic.bitstream = b"".join(nal for header, nal in units
                                 if (header["frame_num"], header["poc_lsb"]) == key)
        if not pic.pps["redundant_pic_cnt_present"]:
            raise SystemExit("redundant: DF_REDUNDANT_CNT would be clear")
    for header in skipped:
        bench.notes.append("redundant slice: frame_num %d first MB %d count %d" % (
            header["frame_num"], header["first_mb"], header["redundant_pic_cnt"]))
    scenarios.run_all(bench)


# ----------------------------------------------------------------------------
# CABAC slices cut inside dense residual
# ----------------------------------------------------------------------------
TRUNC_CASES = ("trunc_dense_cabac", "trunc_i16_cabac")
SWEEP_CONTEXTS = 4
TRUNC_SEED = 41
SLICES = 15
CUT_EVERY = 3
TAIL = 16


def cut_point(nal, header_bits, position):
    """A byte count inside the slice data. Positions below one half cut one
    to TAIL bytes off the end, and the others cut at a fraction of the data.
    The count is moved back off a trailing zero byte and an emulation
    prevention byte."""
    end = len(nal)
    while nal[end - 1] == 0:
        end -= 1
    low = 5 + (header_bits + 7) // 8 + 4
    if position < 0.5:
        cut = end - 1 - int(2 * position * TAIL)
    else:
        cut = low + int((2 * position - 1) * (end - low - TAIL))
    while nal[cut - 1] == 0 or (nal[cut - 1] == 3 and nal[cut - 3:cut - 1] == b"\x00\x00"):
        cut -= 1
    return max(cut, low)


def trunc_sweep(bench):
    # Both streams are I P P three times, QP 6 noise with one slice per MB
    # (about 350 bytes) and the deblocking filter off, the first coded in
    # 4x4 and 8x8 blocks and the second in 16x16 blocks. Contexts 0 and 1
    # take the last byte off every slice. The final bin of an MB is the
    # sign of its last coded block, so on some slices it is the bin that
    # reads past the end. The other contexts cut one picture of each group,
    # every third slice of it, half of the cuts in the last bytes and half
    # spread over the rest. A cut picture must end RESULT_CONCEALED with
    # ERRF_OVERRUN and the cut MBs concealed, and the intact slices of a
    # picture whose references are intact must match ffmpeg. Later pictures
    # of a group with a cut report ERRF_REF_ERROR, and groups without a cut
    # must match ffmpeg.
    draw = random.Random(TRUNC_SEED)
    jobs = [add_job(bench, TRUNC_CASES[ctx % 2], ctx) for ctx in range(2 + SWEEP_CONTEXTS)]
    cuts = {}
    for ctx in range(2):
        for number in range(len(jobs[ctx].pictures)):
            cuts[(ctx, number)] = {index: 0.0 for index in range(SLICES)}
    plans = []
    for ctx in range(2, 2 + SWEEP_CONTEXTS):
        for group in range(3):
            number = 3 * group + (ctx + group) % 3
            phase = (ctx + 2 * group) % CUT_EVERY
            plans += [(ctx, number, index) for index in range(phase, SLICES, CUT_EVERY)]
    fractions = [(step + draw.random()) / len(plans) for step in range(len(plans))]
    draw.shuffle(fractions)
    for (ctx, number, index), fraction in zip(plans, fractions):
        cuts.setdefault((ctx, number), {})[index] = fraction

    for (ctx, number), chosen in sorted(cuts.items()):
        job = jobs[ctx]
        pic = job.pictures[number]
        units = []
        for index, slc in enumerate(pic.slices):
            nal = slc["nal"]
            if index in chosen:
                point = cut_point(nal, slc["header_bits"], chosen[index])
                bench.notes.append("ctx %d picture %d slice %d cut at byte %d of %d" % (
                    ctx, number, index, point, len(nal)))
                nal = nal[:point]
            units.append(nal)
        pic.bitstream = b"".join(units)
        job.outcomes[number] = {"result": D["RESULT_CONCEALED"], "flags": errf("OVERRUN")}
        group_end = number - number % 3 + 3
        for later in job.pictures[number:group_end]:
            later.check = "written"
        starts = [slc["first_mb"] for slc in pic.slices] + [pic.mbs]
        pic.intact = [mb for index in range(len(pic.slices)) if index not in chosen
                      for mb in range(starts[index], starts[index + 1])]
        pic.clean_refs = all((ctx, earlier) not in cuts
                             for earlier in range(number - number % 3, number))
    scenarios.run_all(bench, counters=False)

    # A slice holds one MB, so a cut conceals exactly the MBs of the cut
    # slices, and the split and error map are known
    for job in jobs:
        for pic in job.pictures:
            if getattr(pic, "intact", None) is None:
                continue
            status = bench.status_of(job, pic)
            lost = [mb for mb in range(pic.mbs) if mb not in pic.intact]
            rows = 0
            for mb in lost:
                rows |= 1 << (mb // job.layout.width_mbs)
            status.words[D["ST_WORD_DECODED"]] = len(pic.intact)
            status.words[D["ST_WORD_CONCEALED"]] = len(lost)
            for word in range(10):
                status.words[D["ST_WORD_MAP0"] + word] = (rows >> (32 * word)) & ALL
                status.masks[D["ST_WORD_MAP0"] + word] = ALL
            status.masks[D["ST_WORD_DECODED"]] = ALL
            status.masks[D["ST_WORD_CONCEALED"]] = ALL
            status.total = 0
            if pic.intact and pic.clean_refs:
                compare_mbs(bench, job, pic, job.frames[pic.display], pic.intact)
    bench.counters()


SCENARIOS = {
    "col_quadrant": col_quadrant,
    "redundant": redundant,
    "trunc_sweep": trunc_sweep,
}


def main():
    sys.path.insert(0, os.path.join(host.ROOT, "dv", "tests"))
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--scenario", required=True, choices=sorted(SCENARIOS))
    parser.add_argument("--out", required=True)
    parser.add_argument("--edge", action="store_true")
    args = parser.parse_args()
    bench = host.Bench(edge=args.edge)
    SCENARIOS[args.scenario](bench)
    bench.save(args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
