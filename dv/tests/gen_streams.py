#!/usr/bin/env python3
# ============================================================================
# gen_streams.py : encode test streams and decode reference frames
# ============================================================================
"""Encodes the top-level test streams with ffmpeg's libx264 and decodes their
reference frames with ffmpeg's own decoder, into dv/tests/cases/.

Run it from anywhere: python3 dv/tests/gen_streams.py [--check] [case ...]
--check re-encodes into a scratch folder and compares with the committed files.
"""

import argparse
import hashlib
import os
import shutil
import subprocess
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
CASES_DIR = os.path.join(HERE, "cases")

# ----------------------------------------------------------------------------
# Case table
# ----------------------------------------------------------------------------
# Release-1 cases use I and P pictures only, with no 8x8 transform, no
# weighted prediction and flat scaling, so they need no later feature.
BASE_IP = ["-bf", "0", "-8x8dct", "0", "-weightp", "0", "-refs", "2"]
REF1_IP = ["-bf", "0", "-8x8dct", "0", "-weightp", "0", "-refs", "1"]
REF3_IP = ["-bf", "0", "-8x8dct", "0", "-weightp", "0", "-refs", "3"]
INTRA = ["-g", "1", "-bf", "0", "-8x8dct", "0"]
IDR3 = ["-g", "3", "-keyint_min", "3", "-sc_threshold", "0"]
IDR5 = ["-g", "5", "-keyint_min", "5", "-sc_threshold", "0"]
BFEAT = ["-bf", "2", "-b-pyramid", "normal", "-weightp", "2", "-8x8dct", "1", "-refs", "3"]
# B and weighted prediction cases, one feature stressed each
WEIGHTP = ["-bf", "0", "-weightp", "2", "-8x8dct", "1", "-refs", "2"]
WEIGHTB = ["-bf", "3", "-b-pyramid", "normal", "-weightb", "1", "-weightp", "2", "-8x8dct", "1",
           "-refs", "3"]
PYRAMID = ["-bf", "3", "-b-pyramid", "normal", "-weightp", "0", "-8x8dct", "1", "-refs", "4"]
BFLAT = ["-bf", "2", "-b-pyramid", "none", "-weightp", "0", "-8x8dct", "1", "-refs", "2"]
BREF4 = ["-bf", "2", "-b-pyramid", "none", "-weightp", "0", "-8x8dct", "1", "-refs", "4"]
CQM8 = ["-bf", "2", "-b-pyramid", "normal", "-weightp", "0", "-8x8dct", "1", "-refs", "3"]
CQM8_LISTS = ("cqm4iy=6,12,18,24,12,18,24,30,18,24,30,36,24,30,36,42:cqm4pc=" +
              ",".join(str(10 + i) for i in range(16)) + ":cqm8=" +
              ",".join(str(8 + i % 8 + 2 * (i // 8)) for i in range(64)))


def src(kind, width, height):
    size = "size=%dx%d:rate=25" % (width, height)
    if kind == "testsrc":
        return "testsrc=" + size
    if kind == "testsrc2":
        return "testsrc2=" + size
    if kind == "mandelbrot":
        return "mandelbrot=" + size
    if kind == "noise":
        return "testsrc2=%s,noise=alls=40:allf=t+u:all_seed=7" % size
    if kind == "noise9":
        return "testsrc2=%s,noise=alls=30:allf=t+u:all_seed=9" % size
    # brightness ramps, so libx264 writes non-trivial weights
    if kind == "fadeout":
        return "testsrc2=%s,fade=t=out:st=0:d=0.36" % size
    if kind == "fadein":
        return "testsrc=%s,fade=t=in:st=0:d=0.4" % size
    if kind == "fadeslow":
        return "mandelbrot=%s,fade=t=out:st=0:d=1.0" % size
    raise ValueError(kind)


# name: (source, width, height, frames, qp, coder, extra options, reference)
# reference is "yuv" (raw 4:2:0 frames) or "md5" (one MD5 per frame)
CASES = {
    "i_cabac":      ("testsrc2",   80,   48, 3, 26, 1, INTRA, "yuv"),
    "i_cavlc":      ("mandelbrot", 80,   48, 3, 26, 0, INTRA, "yuv"),
    "p_cabac":      ("noise",      80,   48, 5, 26, 1, BASE_IP, "yuv"),
    "p_cavlc":      ("testsrc",    80,   48, 5, 26, 0, BASE_IP, "yuv"),
    "slices_cabac": ("noise",     112,   80, 3, 26, 1, BASE_IP + ["-x264-params", "slices=3"],
                     "yuv"),
    "slices_cavlc": ("mandelbrot", 112,  80, 3, 26, 0, BASE_IP + ["-x264-params", "slices=3"],
                     "yuv"),
    "qp10":         ("noise",      80,   48, 3, 10, 1, BASE_IP, "yuv"),
    "qp18":         ("noise",      80,   48, 3, 18, 1, INTRA, "yuv"),
    # I pictures at the lowest QPs, for the default watchdog limit. QP 0 is
    # lossless in libx264, outside the High profile.
    "iqp1":         ("noise",      80,   48, 2,  1, 1, INTRA, "yuv"),
    "iqp5":         ("noise",      80,   48, 2,  5, 1, INTRA, "yuv"),
    "iqp10":        ("noise",      80,   48, 2, 10, 1, INTRA, "yuv"),
    "iqp1_cavlc":   ("noise",      80,   48, 2,  1, 0, INTRA, "yuv"),
    "qp18_cavlc":   ("noise",      80,   48, 3, 18, 0, BASE_IP, "yuv"),
    "qp34":         ("testsrc",    80,   48, 3, 34, 1, BASE_IP, "yuv"),
    "qp51":         ("mandelbrot", 80,   48, 3, 51, 0, BASE_IP, "yuv"),
    "odd_48x32":    ("noise",      48,   32, 4, 26, 1, BASE_IP, "yuv"),
    "odd_80x48":    ("mandelbrot", 80,   48, 4, 28, 0, BASE_IP, "yuv"),
    "odd_112x80":   ("testsrc",   112,   80, 4, 24, 1, BASE_IP, "yuv"),
    "one_mb_wide":  ("noise",      16,   64, 4, 26, 1, BASE_IP, "yuv"),
    "idr_cabac":    ("noise",      80,   48, 6, 26, 1, BASE_IP + IDR3, "yuv"),
    "idr_slices":   ("testsrc",   112,   80, 6, 26, 1, BASE_IP + IDR3 +
                     ["-x264-params", "slices=3"], "yuv"),
    "idr_small":    ("noise",      64,   48, 6, 34, 1, BASE_IP + IDR3, "yuv"),
    "max_width":    ("testsrc2", 7680,   32, 2, 30, 1, BASE_IP, "md5"),
    "ref3_small":   ("testsrc2",   32,   32, 20, 30, 1, REF3_IP, "yuv"),
    "ref1_small":   ("testsrc",    32,   32, 8, 30, 0, REF1_IP, "yuv"),
    "intra_2x2":    ("testsrc2",   32,   32, 8, 26, 1, INTRA, "yuv"),
    "intra_1x1":    ("mandelbrot", 16,   16, 6, 26, 0, INTRA, "yuv"),
    "b_spatial_cabac":  ("noise",     80, 48, 7, 26, 1, BFEAT + ["-direct-pred", "spatial"],
                         "yuv"),
    "b_temporal_cabac": ("testsrc",   80, 48, 7, 26, 1, BFEAT + ["-direct-pred", "temporal"],
                         "yuv"),
    "b_spatial_cavlc":  ("mandelbrot", 80, 48, 7, 26, 0, BFEAT + ["-direct-pred", "spatial"],
                         "yuv"),
    "b_temporal_cavlc": ("noise",     80, 48, 7, 26, 0, BFEAT + ["-direct-pred", "temporal"],
                         "yuv"),
    "b_cqm_cabac":      ("noise",     80, 48, 7, 24, 1, BFEAT + ["-direct-pred", "spatial",
                                                                 "-x264-params", "cqm=jvt"],
                         "yuv"),
    "p_cqm_cabac":      ("noise",     80, 48, 5, 26, 1, BASE_IP + ["-x264-params", "cqm=jvt"],
                         "yuv"),
    "p_weightp_cabac":  ("fadeout",   64, 48, 8, 26, 1, WEIGHTP, "yuv"),
    "p_weightp_cavlc":  ("fadein",    80, 32, 8, 28, 0, WEIGHTP, "yuv"),
    "b_weightb_cabac":  ("fadeslow",   64, 48, 9, 26, 1, WEIGHTB + ["-direct-pred", "spatial"],
                         "yuv"),
    "b_weightb_cavlc":  ("fadeout",   80, 32, 9, 26, 0, WEIGHTB + ["-direct-pred", "temporal"],
                         "yuv"),
    "b_pyramid_cabac":  ("mandelbrot", 96, 32, 9, 26, 1, PYRAMID + ["-direct-pred", "temporal"],
                         "yuv"),
    "b_pyramid_cavlc":  ("noise9",    64, 32, 9, 26, 0, PYRAMID + ["-direct-pred", "spatial"],
                         "yuv"),
    "b_temporal_flat_cabac": ("noise9",  64, 48, 7, 26, 1, BFLAT + ["-direct-pred", "temporal"],
                              "yuv"),
    "b_temporal_flat_cavlc": ("testsrc", 64, 48, 7, 26, 0, BFLAT + ["-direct-pred", "temporal"],
                              "yuv"),
    "b_spatial_ref4_cabac":  ("testsrc2", 64, 48, 8, 24, 1, BREF4 + ["-direct-pred", "spatial"],
                              "yuv"),
    "b_spatial_ref4_cavlc":  ("noise9",  80, 32, 8, 26, 0, BREF4 + ["-direct-pred", "spatial"],
                              "yuv"),
    "b_cqm8x8_cabac":   ("noise9",    64, 48, 7, 24, 1, CQM8 + ["-direct-pred", "spatial",
                                                               "-x264-params", CQM8_LISTS],
                         "yuv"),
    "b_cqm8x8_cavlc":   ("testsrc2",  64, 48, 7, 22, 0, CQM8 + ["-direct-pred", "temporal",
                                                               "-x264-params", "cqm=jvt"],
                         "yuv"),
    # IBBP with an IDR every five pictures, for the corruption campaign
    "b_idr_cabac":      ("noise",     64, 48, 10, 26, 1, BFEAT + IDR5 + ["-direct-pred", "spatial"],
                         "yuv"),
    "b_idr_cavlc":      ("testsrc",   64, 48, 10, 26, 0, BFEAT + IDR5 +
                         ["-direct-pred", "temporal"], "yuv"),
    "b_idr_weightb_cabac": ("fadeslow", 64, 48, 10, 26, 1, WEIGHTB + IDR5 +
                            ["-direct-pred", "temporal"], "yuv"),
    "b_idr_weightb_cavlc": ("fadeout",  64, 48, 10, 26, 0, WEIGHTB + IDR5 +
                            ["-direct-pred", "spatial"], "yuv"),
    # I_PCM MBs, which libx264 never writes, from the slice testbenches' own
    # entropy models: entropy, seed and model profile in place of the options
    "pcm_cabac":        ("model",    128, 96, 1, 0, 1, ["cabac", 11, "pcm"], "yuv"),
    "pcm_cavlc":        ("model",    128, 96, 1, 0, 0, ["cavlc", 12, "pcm"], "yuv"),
    # Explicitly weighted B slices and far vectors, which libx264 never writes,
    # from the project's own CAVLC writer on frames that ffmpeg decoded: kind,
    # seed and source case in place of the options
    "b_explicit_noise":  ("bslice",  80, 48, 8, 0, 0, ["explicit", 11, "p_cabac"], "yuv"),
    "b_explicit_mandel": ("bslice",  80, 48, 8, 0, 0, ["explicit", 12, "odd_80x48"], "yuv"),
    "b_explicit_small":  ("bslice",  64, 48, 8, 0, 0, ["explicit", 13, "b_temporal_flat_cabac"],
                          "yuv"),
    "b_explicit_ref":    ("bslice", 112, 80, 9, 0, 0, ["explicit_ref", 14, "idr_slices"], "yuv"),
    "b_explicit_ref2":   ("bslice",  80, 48, 9, 0, 0, ["explicit_ref", 15, "odd_80x48"], "yuv"),
    "b_long_explicit":   ("bslice",  80, 48, 8, 0, 0, ["long_term_explicit", 16, "p_cavlc"],
                          "yuv"),
    "b_long_implicit":   ("bslice", 112, 80, 8, 0, 0, ["long_term_implicit", 17, "odd_112x80"],
                          "yuv"),
    "far_mv":            ("bslice",  80, 48, 4, 0, 0, ["far", 21, "p_cavlc"], "yuv"),
    "colfence":          ("bslice", 112, 80, 4, 0, 0, ["colfence", 31, "odd_112x80"], "yuv"),
    # b_temporal_flat_cavlc with its first P picture replaced by a copy of the
    # IDR picture (the number is the picture replaced)
    "col_concealed":     ("bslice",  64, 48, 7, 0, 0, ["repair", 1, "b_temporal_flat_cavlc"],
                          "yuv"),
}

COMMON = ["-c:v", "libx264", "-preset", "medium", "-threads", "1",
          "-flags", "+bitexact", "-fflags", "+bitexact", "-pix_fmt", "yuv420p"]


# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------
def run(cmd):
    result = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.PIPE)
    if result.returncode != 0:
        sys.stderr.write(result.stderr.decode(errors="replace"))
        raise SystemExit("command failed: " + " ".join(cmd))
    return result.stdout


def ffmpeg_version():
    return run(["ffmpeg", "-version"]).decode().splitlines()[0].strip()


def encode(name, folder):
    kind, width, height, frames, qp, coder, extra, _ = CASES[name]
    stream = os.path.join(folder, name + ".264")
    if kind == "model":
        return model_stream(name, stream)
    if kind == "bslice":
        return bslice_stream(name, stream)
    cmd = ["ffmpeg", "-hide_banner", "-nostdin", "-y", "-f", "lavfi",
           "-i", src(kind, width, height), "-frames:v", str(frames)] + COMMON
    cmd += ["-coder", str(coder), "-qp", str(qp)] + extra + ["-f", "h264", stream]
    run(cmd)
    return stream


def model_stream(name, stream):
    """SPS, PPS and random slices of the entropy model, checked with ffmpeg."""
    _, width, height, frames, _, _, (entropy, seed, profile), _ = CASES[name]
    sys.path.insert(0, os.path.join(HERE, "..", "tb", "entropy_common"))
    import ffmpeg_check
    scratch = tempfile.mkdtemp()
    try:
        problems, checked, _ = ffmpeg_check.run(entropy, seed, frames, profile, width // 16,
                                                height // 16, keep=scratch)
        if problems or not checked:
            raise SystemExit("%s: ffmpeg disagrees with the model: %s" % (name, problems[:3]))
        shutil.copy(os.path.join(scratch, "%s_%d.264" % (entropy, seed)), stream)
    finally:
        shutil.rmtree(scratch)
    return stream


def bslice_stream(name, stream):
    """Stream of the CAVLC writer; ffmpeg must decode it without a warning."""
    _, width, height, _, _, _, (kind, seed, source), _ = CASES[name]
    sys.path.insert(0, os.path.join(HERE, "..", "model"))
    import bslice_enc
    data = bslice_enc.KINDS[kind](seed, width, height, os.path.join(CASES_DIR, source + ".yuv"))
    with open(stream, "wb") as handle:
        handle.write(data)
    result = subprocess.run(["ffmpeg", "-hide_banner", "-nostdin", "-v", "warning",
                             "-err_detect", "+explode+bitstream+buffer+careful", "-threads", "1",
                             "-i", stream, "-f", "null", "-"],
                            stdout=subprocess.PIPE, stderr=subprocess.PIPE)
    if result.returncode != 0 or result.stderr.strip():
        raise SystemExit("%s: ffmpeg reports: %s" % (name, result.stderr.decode()[:300]))
    return stream


def decode(stream):
    """Reference frames in output order, as a list of yuv420p frame bytes."""
    # the C code paths only: the x86 weighted bi-prediction overflows 16 bits
    # for large weights and offsets that the standard allows
    raw = run(["ffmpeg", "-hide_banner", "-nostdin", "-cpuflags", "0", "-threads", "1", "-i", stream,
               "-f", "rawvideo", "-pix_fmt", "yuv420p", "-fps_mode", "passthrough", "-"])
    return raw


def frame_md5s(raw, width, height):
    size = width * height * 3 // 2
    if len(raw) % size:
        raise SystemExit("decoded size is not a whole number of frames")
    return [hashlib.md5(raw[i:i + size]).hexdigest() for i in range(0, len(raw), size)]


def make_case(name, folder):
    _, width, height, frames, _, _, _, ref = CASES[name]
    stream = encode(name, folder)
    raw = decode(stream)
    md5s = frame_md5s(raw, width, height)
    if len(md5s) != frames:
        raise SystemExit("%s: decoded %d frames, expected %d" % (name, len(md5s), frames))
    files = [name + ".264"]
    if ref == "yuv":
        with open(os.path.join(folder, name + ".yuv"), "wb") as handle:
            handle.write(raw)
        files.append(name + ".yuv")
    else:
        with open(os.path.join(folder, name + ".md5"), "w") as handle:
            for index, digest in enumerate(md5s):
                handle.write("%d %s\n" % (index, digest))
        files.append(name + ".md5")
    return files


def write_manifest(folder, entries, version):
    lines = [
        "# Generated by dv/tests/gen_streams.py; do not edit by hand.",
        "# Encoder and decoder: " + version,
        "# Streams are Annex B H.264 from libx264, except the pcm_ cases, which the",
        "# slice testbenches' entropy models write with a random QP per slice (qp 0",
        "# below), and the b_explicit_, far_mv, colfence and col_concealed cases,",
        "# which dv/model/bslice_enc.py writes on frames and streams of other cases",
        "# (qp 0 below). Reference frames are ffmpeg's decoded output in display order",
        "# from its C code paths (-cpuflags 0),",
        "# raw yuv420p (.yuv), or for the 7,680-wide case one MD5 per frame (.md5)",
        "# of the same raw frames.",
        "# case width height frames qp coder file bytes sha256",
    ]
    for name in sorted(entries):
        _, width, height, frames, qp, coder, _, _ = CASES[name]
        for fname in entries[name]:
            path = os.path.join(folder, fname)
            with open(path, "rb") as handle:
                digest = hashlib.sha256(handle.read()).hexdigest()
            lines.append("%s %d %d %d %d %d %s %d %s" % (
                name, width, height, frames, qp, coder, fname, os.path.getsize(path), digest))
    with open(os.path.join(folder, "MANIFEST"), "w") as handle:
        handle.write("\n".join(lines) + "\n")


def read_manifest(folder=CASES_DIR):
    """Case table from the manifest: name -> dict of fields and files."""
    cases = {}
    with open(os.path.join(folder, "MANIFEST")) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            name, width, height, frames, qp, coder, fname, size, digest = line.split()
            case = cases.setdefault(name, {"width": int(width), "height": int(height),
                                           "frames": int(frames), "qp": int(qp),
                                           "coder": int(coder), "files": {}})
            case["files"][fname] = (int(size), digest)
    return cases


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--check", action="store_true",
                        help="regenerate into a scratch folder and compare")
    parser.add_argument("cases", nargs="*")
    args = parser.parse_args()
    names = args.cases or sorted(CASES)
    version = ffmpeg_version()

    if args.check:
        scratch = tempfile.mkdtemp()
        try:
            committed = read_manifest()
            bad = 0
            for name in names:
                for fname in make_case(name, scratch):
                    with open(os.path.join(scratch, fname), "rb") as handle:
                        digest = hashlib.sha256(handle.read()).hexdigest()
                    if committed[name]["files"][fname][1] != digest:
                        print("DIFFERS %s" % fname)
                        bad += 1
            print("%d cases checked, %d files differ" % (len(names), bad))
            return 1 if bad else 0
        finally:
            shutil.rmtree(scratch)

    os.makedirs(CASES_DIR, exist_ok=True)
    entries = {}
    if args.cases and os.path.exists(os.path.join(CASES_DIR, "MANIFEST")):
        for name, case in read_manifest().items():
            entries[name] = list(case["files"])
    for name in names:
        entries[name] = make_case(name, CASES_DIR)
        print("%-18s %s" % (name, " ".join(entries[name])))
    write_manifest(CASES_DIR, entries, version)
    return 0


if __name__ == "__main__":
    sys.exit(main())
