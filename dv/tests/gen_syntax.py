#!/usr/bin/env python3
# ============================================================================
# gen_syntax.py : streams of the bitstream syntax tests
# ============================================================================
"""Writes the streams of the syntax tests into dv/tests/cases/ with ffmpeg's
decoded frames, and lists them in SYNTAX_MANIFEST. The one-MB and two-MB
streams come from the project's slice writer on samples of p_cavlc, and the
dense CABAC stream from ffmpeg's libx264. Before a stream is kept, ffmpeg's
frames are checked against the standard where the test relies on them.

Run it from anywhere: python3 dv/tests/gen_syntax.py [--check]
--check writes into a scratch folder and compares with the committed files.
"""

import argparse
import hashlib
import os
import shutil
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "model"))

import bslice_enc    # noqa: E402
import gen_streams   # noqa: E402
import h264          # noqa: E402

CASES_DIR = gen_streams.CASES_DIR
MANIFEST = "SYNTAX_MANIFEST"
SOURCE = ("p_cavlc", 80, 48)

# Colocated cases: quadrants coded B_Direct_8x8, and whether the B picture
# is a reference read by a P picture after it
COLOCATED = {
    "col_direct_last":       ({3}, False),
    "col_direct_last_ref":   ({3}, True),
    "col_direct_bottom_ref": ({2, 3}, True),
    "col_direct_first_ref":  ({0}, True),
}

# QP 6 noise, I P P three times, one slice per MB and no deblocking. The
# medium preset codes the I pictures in 4x4 and 8x8 blocks, and the
# ultrafast preset, which analyses no intra partitions, in 16x16 blocks with
# their DC block; CABAC is set over the preset.
DENSE_CABAC = {
    "trunc_dense_cabac": "medium",
    "trunc_i16_cabac":   "ultrafast",
}
DENSE_OPTIONS = ["-c:v", "libx264", "-threads", "1", "-flags", "+bitexact",
                 "-fflags", "+bitexact", "-pix_fmt", "yuv420p", "-coder", "1", "-qp", "6",
                 "-bf", "0", "-refs", "1", "-g", "3", "-keyint_min", "3", "-sc_threshold", "0",
                 "-x264-params", "slice-max-mbs=1:no-deblock=1"]


# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
def crops(width, height):
    """Frames of the source case cut to width x height at its centre."""
    name, source_width, source_height = SOURCE
    frames = bslice_enc.read_frames(os.path.join(CASES_DIR, name + ".yuv"), source_width,
                                    source_height)
    left = (source_width - width) // 32 * 16
    top = (source_height - height) // 32 * 16
    out = []
    for luma, cb, cr in frames:
        planes = []
        for plane, scale in ((luma, 1), (cb, 2), (cr, 2)):
            rows = [plane[(top // scale + row) * (source_width // scale) + left // scale:]
                    [:width // scale] for row in range(height // scale)]
            planes.append(b"".join(rows))
        out.append(tuple(planes))
    return out


# ----------------------------------------------------------------------------
# Checks of ffmpeg's frames against the standard
# ----------------------------------------------------------------------------
def luma(frame, width, height, x, y):
    x = min(max(x, 0), width - 1)
    y = min(max(y, 0), height - 1)
    return frame[y * width + x]


def check_direct_quadrant(raw):
    """Quadrant 3 of the B picture by clause 8.4.1.2.3: list 0 entry 0 is P1
    (tb 1, td 2), so DistScaleFactor is 128 and the co-located vector
    (8, -16) gives mvL0 (4, -8) and mvL1 (-4, 8), both whole samples. The
    prediction is the rounded mean of P1 and P2 at those offsets."""
    size = 16 * 16 * 3 // 2
    frames = [raw[i:i + size] for i in range(0, len(raw), size)]
    p1, b3, p2 = frames[1], frames[2], frames[3]
    scale = (16384 + 1) // 2
    factor = (1 * scale + 32) >> 6
    col = bslice_enc.COL_BOTTOM
    mv0 = [(factor * c + 128) >> 8 for c in col]
    mv1 = [m - c for m, c in zip(mv0, col)]
    if any(v % 4 for v in mv0 + mv1):
        raise SystemExit("direct vectors are not whole samples")
    bad = 0
    for y in range(8, 16):
        for x in range(8, 16):
            first = luma(p1, 16, 16, x + mv0[0] // 4, y + mv0[1] // 4)
            second = luma(p2, 16, 16, x + mv1[0] // 4, y + mv1[1] // 4)
            if b3[y * 16 + x] != (first + second + 1) >> 1:
                bad += 1
    if bad:
        raise SystemExit("ffmpeg's direct quadrant differs from the standard in %d samples" % bad)


def slices_of(data):
    out = []
    sps_table, pps_table = {}, {}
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
            header["nal"] = payload
            out.append(header)
    return out


# ----------------------------------------------------------------------------
# Cases
# ----------------------------------------------------------------------------
def write(folder, name, data):
    stream = os.path.join(folder, name + ".264")
    with open(stream, "wb") as handle:
        handle.write(data)
    raw = gen_streams.decode(stream)
    with open(os.path.join(folder, name + ".yuv"), "wb") as handle:
        handle.write(raw)
    return raw


def make(folder):
    """{case: (width, height, frames)} of every case written."""
    cases = {}
    small = crops(16, 16)
    for name, (direct, reference) in sorted(COLOCATED.items()):
        raw = write(folder, name, bslice_enc.colocated_stream(small, direct, reference))
        if 3 in direct:
            check_direct_quadrant(raw)
        cases[name] = (16, 16, len(raw) // 384)

    # ffmpeg's stream parser starts a new picture at a slice whose first MB
    # is not past the one before, so a redundant slice would arrive as a
    # picture of its own. The frames are therefore those of the stream
    # without its redundant slices, which is what a decoder that skips them
    # decodes.
    wide = crops(32, 16)
    data = bslice_enc.redundant_stream(wide)
    primary = bslice_enc.redundant_stream(wide, False)
    counts = [s["redundant_pic_cnt"] for s in slices_of(data)]
    if counts.count(0) == len(counts):
        raise SystemExit("no redundant slice written")
    kept = [s for s in slices_of(data) if s["redundant_pic_cnt"] == 0]
    if [s["nal"] for s in kept] != [s["nal"] for s in slices_of(primary)]:
        raise SystemExit("the primary slices differ between the two streams")
    raw = write(folder, "redundant", primary)
    with open(os.path.join(folder, "redundant.264"), "wb") as handle:
        handle.write(data)
    cases["redundant"] = (32, 16, len(raw) // 768)

    for name, preset in sorted(DENSE_CABAC.items()):
        stream = os.path.join(folder, name + ".264")
        gen_streams.run(["ffmpeg", "-hide_banner", "-nostdin", "-y", "-f", "lavfi", "-i",
                         gen_streams.src("noise", 80, 48), "-frames:v", "9", "-preset", preset] +
                        DENSE_OPTIONS + ["-f", "h264", stream])
        raw = gen_streams.decode(stream)
        with open(os.path.join(folder, name + ".yuv"), "wb") as handle:
            handle.write(raw)
        cases[name] = (80, 48, len(raw) // 5760)
    return cases


def manifest_lines(folder, cases):
    lines = ["# Generated by dv/tests/gen_syntax.py; do not edit by hand.",
             "# Decoder: " + gen_streams.ffmpeg_version(),
             "# The col_ and redundant streams are written by dv/model/bslice_enc.py,",
             "# the trunc_ streams by ffmpeg's libx264. Frames are ffmpeg's decoded output",
             "# in display order from its C code paths, raw yuv420p, for redundant that",
             "# of the stream without its redundant slices.",
             "# case width height frames file bytes sha256"]
    for name in sorted(cases):
        width, height, frames = cases[name]
        for suffix in (".264", ".yuv"):
            path = os.path.join(folder, name + suffix)
            with open(path, "rb") as handle:
                digest = hashlib.sha256(handle.read()).hexdigest()
            lines.append("%s %d %d %d %s %d %s" % (name, width, height, frames, name + suffix,
                                                   os.path.getsize(path), digest))
    return lines


def read_manifest():
    """{case: {width, height, frames, files: {file: (bytes, sha256)}}}"""
    cases = {}
    with open(os.path.join(CASES_DIR, MANIFEST)) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            name, width, height, frames, fname, size, digest = line.split()
            case = cases.setdefault(name, {"width": int(width), "height": int(height),
                                           "frames": int(frames), "files": {}})
            case["files"][fname] = (int(size), digest)
    return cases


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--check", action="store_true",
                        help="write into a scratch folder and compare")
    args = parser.parse_args()
    if args.check:
        scratch = tempfile.mkdtemp()
        try:
            lines = manifest_lines(scratch, make(scratch))
            with open(os.path.join(CASES_DIR, MANIFEST)) as handle:
                committed = handle.read().splitlines()
            differ = sorted(set(lines[1:]) ^ set(committed[1:]))
            for line in differ:
                print("DIFFERS " + line)
            return 1 if differ else 0
        finally:
            shutil.rmtree(scratch)
    lines = manifest_lines(CASES_DIR, make(CASES_DIR))
    with open(os.path.join(CASES_DIR, MANIFEST), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines[7:]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
