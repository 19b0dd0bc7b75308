#!/usr/bin/env python3
# ============================================================================
# ffmpeg_check.py : cross-check of the entropy models with ffmpeg
# ============================================================================
"""Wraps model slice data into an H.264 stream (SPS, PPS, slice headers) and
has ffmpeg decode it. The check passes when ffmpeg reports no error and its
per-MB type and QP (-debug mb_type+qp) agree with the model's MBs.

Usage: ffmpeg_check.py cabac|cavlc [--seed N] [--pictures N] [--profile P] [--keep DIR]
"""

import argparse
import os
import random
import re
import subprocess
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "cabac"))
sys.path.insert(0, os.path.join(HERE, "..", "cavlc"))

import h264_bits  # noqa: E402
import h264_mb as m  # noqa: E402


def expected_chars(mb):
    """(type char, segmentation char or None) as ffmpeg's debug output prints."""
    if mb.kind == m.KIND_I_PCM:
        return "P", None
    if mb.kind == m.KIND_I_16X16:
        return "I", " "
    if mb.kind == m.KIND_I_NXN:
        return "i", " "
    if mb.kind == m.KIND_P_SKIP:
        return "S", " "
    if mb.kind == m.KIND_B_SKIP:
        return "d", None
    if mb.kind == m.KIND_B_DIRECT:
        return "D", None
    seg = {m.PART_16X16: " ", m.PART_16X8: "-", m.PART_8X16: "|", m.PART_8X8: "+"}[mb.part]
    if mb.part == m.PART_8X8:
        # ffmpeg marks every B_8x8 MB as using both lists
        return (">" if mb.kind == m.KIND_P else None), seg
    else:
        preds = mb.preds[:1 if mb.part == m.PART_16X16 else 2]
    l0 = any(m.uses(p, 0) for p in preds)
    l1 = any(m.uses(p, 1) for p in preds)
    return (">" if not l1 else "<" if not l0 else "X"), seg


def build(entropy, seed, pictures, profile, width, height):
    rng = random.Random(seed)
    cabac = entropy == "cabac"
    if cabac:
        import cabac_model as model
    else:
        import cavlc_model as model
    gen = m.Gen(rng, entropy, profile)
    t8x8 = rng.randint(0, 1) if pictures > 1 else 1
    d8x8 = rng.randint(0, 1)
    stream = bytearray(h264_bits.sps(width, height, d8x8) + h264_bits.pps(int(cabac), t8x8, 0))
    expect = []
    refs = 0
    frame_num = 0
    for p in range(pictures):
        ptype = m.SLICE_I if p == 0 else rng.choice([m.SLICE_P, m.SLICE_P, m.SLICE_B])
        idr = p == 0
        ref_idc = 0 if ptype == m.SLICE_B else 1
        pic = m.Picture(width, height, 0)
        total = width * height
        cuts = sorted(rng.sample(range(1, total), min(rng.randint(0, 2), total - 1)))
        bounds = [0] + cuts + [total]
        mbs_pic = []
        for s in range(len(bounds) - 1):
            stype = m.SLICE_I if ptype == m.SLICE_I else rng.choice([ptype, ptype, ptype, m.SLICE_I])
            top_qp = 30 if profile == "pcm" else 45
            sp = {"type": stype, "first": bounds[s], "qp": rng.randint(10, top_qp),
                  "idc": rng.randint(0, 2), "nref0": rng.randint(0, max(refs - 1, 0)),
                  "nref1": rng.randint(0, max(refs - 1, 0)), "dspatial": rng.randint(0, 1),
                  "t8x8": t8x8, "d8x8": d8x8, "cip": 0}
            mbs = m.gen_slice_mbs(gen, pic, sp, bounds[s + 1] - bounds[s])
            hdr = h264_bits.slice_header(sp, frame_num, 2 * p, idr, ref_idc, cabac)
            if cabac:
                data = model.encode_slice(pic, sp, mbs)[0]
                rbsp = hdr.tobytes() + data
            else:
                rbsp = model.encode_slice(pic, sp, mbs, prefix=hdr.bits)[0]
            stream += h264_bits.nal(5 if idr else 1, ref_idc, rbsp)
            mbs_pic += mbs
        expect.append(mbs_pic)
        if ref_idc:
            refs = min(refs + 1, 4)
            frame_num = (frame_num + 1) % 16
    return bytes(stream), expect


def run(entropy, seed, pictures, profile, width, height, keep=None):
    stream, expect = build(entropy, seed, pictures, profile, width, height)
    tmp = keep or tempfile.mkdtemp()
    path = os.path.join(tmp, "%s_%d.264" % (entropy, seed))
    with open(path, "wb") as f:
        f.write(stream)
    err = subprocess.run(["ffmpeg", "-hide_banner", "-v", "error", "-i", path, "-f", "null", "-"],
                         capture_output=True, text=True)
    problems = []
    if err.returncode != 0 or err.stderr.strip():
        problems.append("ffmpeg errors: " + err.stderr.strip()[:2000])
    # ffprobe decodes in its own thread, so the debug rows are not interleaved
    dbg = subprocess.run(["ffprobe", "-hide_banner", "-threads", "1", "-v", "repeat+debug",
                          "-debug", "mb_type+qp", "-show_entries", "frame=pict_type", "-of", "csv",
                          "-i", path], capture_output=True, text=True)
    frames = []
    rows = None
    row_re = re.compile(r"^\[h264 @ [^\]]*\]\s+(\d+) ((?:[ \d]\d\S..){%d})" % width)
    for line in dbg.stderr.splitlines():
        if "New frame, type:" in line:
            rows = []
            frames.append(rows)
            continue
        hit = row_re.match(line)
        if hit and rows is not None and int(hit.group(1)) == 16 * len(rows) and len(rows) < height:
            rows.append(hit.group(2))
    # the stream probe decodes the first pictures once more before the real run
    frames = frames[-len(expect):]
    checked = 0
    if len(frames) != len(expect):
        problems.append("ffmpeg printed %d frames, %d expected" % (len(frames), len(expect)))
    for fi, (rows, mbs) in enumerate(zip(frames, expect)):
        for mb in mbs:
            y, x = divmod(mb.addr, width)
            if y >= len(rows):
                problems.append("frame %d: row %d missing" % (fi, y))
                break
            cell = rows[y][5 * x:5 * x + 5]
            qp, tch, sch = cell[0:2], cell[2], cell[3]
            want_t, want_s = expected_chars(mb)
            if want_t is not None and tch != want_t:
                problems.append("frame %d MB %d: type %r, model %r" % (fi, mb.addr, tch, want_t))
            if want_s is not None and sch != want_s:
                problems.append("frame %d MB %d: partition %r, model %r" % (fi, mb.addr, sch, want_s))
            if mb.kind != m.KIND_I_PCM and qp.strip() != str(mb.qp):
                problems.append("frame %d MB %d: QP %s, model %d" % (fi, mb.addr, qp, mb.qp))
            checked += 1
    return problems, checked, len(stream)


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("entropy", choices=["cabac", "cavlc"])
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--seeds", type=int, default=1)
    ap.add_argument("--pictures", type=int, default=6)
    ap.add_argument("--profile", default="gentle")
    ap.add_argument("--width", type=int, default=5)
    ap.add_argument("--height", type=int, default=4)
    ap.add_argument("--keep")
    a = ap.parse_args()
    bad = 0
    for seed in range(a.seed, a.seed + a.seeds):
        problems, checked, size = run(a.entropy, seed, a.pictures, a.profile, a.width, a.height, a.keep)
        print("seed %d: %d bytes, %d MBs compared, %d problems" % (seed, size, checked, len(problems)))
        for p in problems[:10]:
            print("  " + p)
        bad += bool(problems) or checked == 0
    print("FFMPEG CHECK %s" % ("FAILED" if bad else "PASSED"))
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
