#!/usr/bin/env python3
# ============================================================================
# scen_slice_hdr.py : slices dropped for a failed header or removed
# ============================================================================
"""Top-level scenarios in which the middle slice of a picture fails a slice
header check or is missing from the bitstream. Expected status entries come
from the transaction-level model with the counts taken from the stream's slice
layout, and expected pictures from ffmpeg.

python3 dv/model/scen_slice_hdr.py --scenario NAME --out DIR [--edge]
"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import h264        # noqa: E402
import host        # noqa: E402
import scenarios   # noqa: E402

D = host.D
ALL = scenarios.ALL
errf = scenarios.errf
prepare = scenarios.prepare

CASE = "idr_slices"


# ----------------------------------------------------------------------------
# Stream edits
# ----------------------------------------------------------------------------
def flip_frame_num(slc, sps):
    """The slice NAL unit with the top bit of frame_num inverted."""
    nal = slc["nal"]
    prefix, payload = nal[:5], nal[5:]
    rbsp = bytearray(h264.unescape(payload))
    if h264.escape(bytes(rbsp)) != payload:
        raise SystemExit("slice NAL unit does not re-escape to itself")

    reader = h264.BitReader(bytes(rbsp))
    reader.ue()
    reader.ue()
    reader.ue()
    width = sps["log2_max_frame_num"]
    if reader.u(width) != slc["frame_num"]:
        raise SystemExit("frame_num not found where the header puts it")

    position = reader.pos - width
    rbsp[position >> 3] ^= 0x80 >> (position & 7)
    return prefix + h264.escape(bytes(rbsp))


def slice_mbs(pic, index):
    first = pic.slices[index]["first_mb"]
    last = pic.slices[index + 1]["first_mb"] if index + 1 < len(pic.slices) else pic.mbs
    return range(first, last)


# ----------------------------------------------------------------------------
# Exact counts and error map
# ----------------------------------------------------------------------------
def pin_counts(bench, job, pic, concealed):
    # The model leaves the split of a concealed picture open. Here every MB
    # outside the dropped slice comes from an intact slice, so the split and
    # the error map follow from the slice layout and are compared in full.
    status = bench.status_of(job, pic)
    rows = 0
    for mb in concealed:
        rows |= 1 << (mb // pic.width_mbs)
    status.words[D["ST_WORD_DECODED"]] = pic.mbs - len(concealed)
    status.words[D["ST_WORD_CONCEALED"]] = len(concealed)
    status.masks[D["ST_WORD_DECODED"]] = ALL
    status.masks[D["ST_WORD_CONCEALED"]] = ALL
    for word in range(10):
        status.words[D["ST_WORD_MAP0"] + word] = (rows >> (32 * word)) & ALL
        status.masks[D["ST_WORD_MAP0"] + word] = ALL


# ----------------------------------------------------------------------------
# Lone error record against a missing slice
# ----------------------------------------------------------------------------
def slice_hdr_lone(bench):
    # idr_slices has 7x5 MBs per picture in three CAVLC slices starting at MBs
    # 0, 14 and 21, and two groups of I P P. Slice 1 (row 2) of picture 0
    # (concealed by DC) or picture 1 (concealed by copy of the IDR) is damaged
    # in one of two ways:
    #
    #   ctx 0, 1  the top bit of frame_num is inverted in the RBSP and the
    #             unit escaped again, so frame_num differs from D_FRAME_NUM
    #             and the header fails with ERRF_SLICE_HDR. first_mb_in_slice
    #             is intact, so the lone error record names MB 14, the next
    #             expected MB, and covers the slice: ERRF_MISSING_MB clear
    #   ctx 2, 3  the slice NAL unit is left out: ERRF_MISSING_MB alone
    #   ctx 4, 5  as ctx 0 and 1 on slice 0 (rows 0 and 1), so the lone error
    #             record follows the picture record and not a slice
    #
    # Every flag and both counts are compared. The damaged picture conceals
    # exactly the MBs of the damaged slice (MBs 14 to 20: 28 decoded, 7
    # concealed and map row 2; MBs 0 to 13: 21, 14 and rows 0 and 1). The
    # pictures that reference it report ERRF_REF_ERROR as the model predicts,
    # and the second group must match ffmpeg. Only the cycle words are open.
    plans = ((0, 0, "header", 1), (1, 1, "header", 1), (2, 1, "missing", 1),
             (3, 0, "missing", 1), (4, 0, "header", 0), (5, 1, "header", 0))
    damaged = []
    for ctx, number, kind, index in plans:
        job = bench.add_job(CASE, ctx)
        prepare(job)
        pic = job.pictures[number]
        if [s["first_mb"] for s in pic.slices] != [0, 14, 21] or pic.mbs != 35:
            raise SystemExit("%s picture %d changed" % (CASE, number))

        units = [s["nal"] for s in pic.slices]
        if kind == "header":
            units[index] = flip_frame_num(pic.slices[index], pic.sps)
            flags = errf("SLICE_HDR")
        else:
            del units[index]
            flags = errf("MISSING_MB")
        pic.bitstream = b"".join(units)

        job.outcomes[number] = {"result": D["RESULT_CONCEALED"], "flags": flags}
        damaged.append((job, pic, index))
        bench.notes.append("ctx %d: slice %d of picture %d %s" % (
            ctx, index, number, "frame_num flipped" if kind == "header" else "removed"))

    scenarios.run_all(bench)

    for job, pic, index in damaged:
        pin_counts(bench, job, pic, slice_mbs(pic, index))


SCENARIOS = {
    "slice_hdr_lone": slice_hdr_lone,
}


def main():
    return scenarios.scenario_main(__doc__, SCENARIOS)


if __name__ == "__main__":
    sys.exit(main())
