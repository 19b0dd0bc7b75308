#!/usr/bin/env python3
# ============================================================================
# gen_case.py : encode the one-MB-slice stream of top_wd_short_slices
# ============================================================================
"""Writes dv/tests/cases/wd_short_slices.264 with ffmpeg's libx264 and its
frames decoded by ffmpeg, wd_short_slices.yuv. Every slice holds one MB, and
the P slices carry 16 active references and explicit weights, which gives
the largest slice headers libx264 writes. The committed files are this
script's output."""

import os
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
CASES = os.path.join(HERE, "..", "..", "tests", "cases")
NAME = "wd_short_slices"
WIDTH, HEIGHT, FRAMES = 80, 48, 6


def main():
    stream = os.path.join(CASES, NAME + ".264")
    frames = os.path.join(CASES, NAME + ".yuv")
    source = "testsrc2=size=%dx%d:rate=25,eq=brightness=0.02*t" % (WIDTH, HEIGHT)
    subprocess.run(["ffmpeg", "-loglevel", "error", "-y", "-f", "lavfi", "-i", source,
                    "-frames:v", str(FRAMES), "-c:v", "libx264", "-profile:v", "high",
                    "-pix_fmt", "yuv420p", "-bf", "0", "-refs", "16", "-weightp", "2",
                    "-qp", "30", "-x264-params", "slice-max-mbs=1:scenecut=0:keyint=100",
                    stream], check=True)
    subprocess.run(["ffmpeg", "-loglevel", "error", "-y", "-i", stream, "-f", "rawvideo",
                    "-pix_fmt", "yuv420p", frames], check=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
