#!/usr/bin/env python3
# ============================================================================
# scen_memory.py : RWS and memory-path corner scenarios
# ============================================================================
"""Top-level scenarios on reference-window synchronization and on damaged
pictures whose partner engine is fenced on them. Expected status entries come
from the transaction-level model, pictures from ffmpeg, and the RWS stall
counter from the eligibility rule of the L2 model.

python3 dv/model/scen_memory.py --scenario NAME --out DIR
"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import host        # noqa: E402
import l2model     # noqa: E402
import scenarios   # noqa: E402

D = host.D
ALL = scenarios.ALL
errf = scenarios.errf
prepare = scenarios.prepare
THRESH_MAX = (1 << (D["RWS_THRESH_MBS"][0] + 1)) - 1


def references(pic):
    slots = {entry["slot"] for entry in pic.dpb}
    conceal = getattr(pic, "conceal", None)
    if conceal is not None and conceal < len(pic.dpb):
        slots.add(pic.dpb[conceal]["slot"])
    return slots


def pairs_of(job):
    """The sync pairs of a job queued at once and not rejected, with the
    RWS eligibility of each."""
    out = []
    for first in range(0, len(job.pictures) - 1, 2):
        a, b = job.pictures[first], job.pictures[first + 1]
        eligible = l2model.rws_eligible(True, 1, 1, 1, references(a), references(b),
                                        a.slot, b.slot)
        out.append((first, eligible))
    return out


def stall_rws(bench, low, high):
    bench.commands.append("RANGE %04x %08x %08x %08x" % (D["R_PERF_STALL_RWS"], ALL, low, high))


def clear_counters(bench):
    bench.write(D["R_PERF_CTRL"], (1 << D["PC_ENABLE"]) | (1 << D["PC_CLEAR"]))


def compressed_references(bench):
    # The references are read through the decompressor, but only the raw
    # planes are compared: the compressed copies are checked in top_rc.
    bench.write(D["R_CTRL"], (1 << D["CTRL_ENABLE"]) | (1 << D["CTRL_L2_EN"])
                | (1 << D["CTRL_RC_EN"]))


def rws_setup(bench, threshold):
    bench.place()
    bench.global_setup(l2=True, rws=True)
    bench.write(D["R_RWS_THRESH"], threshold)
    bench.read(D["R_RWS_THRESH"], threshold)


# ----------------------------------------------------------------------------
# Scenarios
# ----------------------------------------------------------------------------
def rws_dependent(bench):
    # p_cabac in sync pairs (0,1) and (2,3): the second picture of each pair
    # reads the first one's output, so RWS never applies. Two asynchronous
    # RWS contexts then share the engines. At a threshold of zero any
    # applied RWS would block within a few MBs, so the stall counter must
    # stay at zero throughout.
    dependent = bench.add_job("p_cabac", 0, sync=True)
    first = bench.add_job("p_cavlc", 1)
    second = bench.add_job("odd_80x48", 2)
    for job in bench.jobs:
        job.rws = True
        prepare(job)
    for number, eligible in pairs_of(dependent):
        if eligible:
            raise SystemExit("p_cabac pair %d is not dependent" % number)
    rws_setup(bench, 0)
    clear_counters(bench)
    bench.commands.append("REFMARK")
    bench.produce(dependent)
    bench.wait(dependent)
    stall_rws(bench, 0, 0)
    bench.produce(first)
    bench.produce(second)
    bench.wait(first)
    bench.wait(second)
    stall_rws(bench, 0, 0)
    bench.commands.append("REFCHECK 1")
    bench.counters()


def drop_partner(job, first):
    """Take the first picture of a sync pair out of the second one's DPB, so
    RWS applies to a pair of P pictures that both read references. The
    second picture then predicts from other pictures than the encoder's,
    so it and every later picture are only required to be written."""
    a, b = job.pictures[first], job.pictures[first + 1]
    conceal = b.dpb[b.conceal]["slot"] if b.conceal < len(b.dpb) else None
    b.dpb = [entry for entry in b.dpb if entry["slot"] != a.slot]
    if not b.dpb:
        raise SystemExit("picture %d reads only its partner" % b.number)
    slots = [entry["slot"] for entry in b.dpb]
    b.conceal = slots.index(conceal) if conceal in slots else len(b.dpb) - 1
    for pic in job.pictures[first + 1:]:
        job.outcomes[pic.number] = {"any_result": True, "flags": 0, "flags_mask": 0,
                                    "loose": True}
        pic.check = "written"


def rws_thresh(bench):
    # idr_cabac in sync pairs: (2,3) pairs a P picture with the next IDR,
    # which reads nothing, so RWS applies to it. At a threshold of zero the
    # P picture's engine is blocked whenever it leads, until the IDR's
    # engine stalls on its records or ends. A second context decodes the
    # same stream at the largest threshold, where no gap of a 15-MB picture
    # can block.
    # p_cabac in a third context, at threshold zero too, has its pair (2,3)
    # made eligible by dropping picture 2 from picture 3's DPB, so both
    # engines of that pair read references.
    low = bench.add_job("idr_cabac", 0, sync=True)
    high = bench.add_job("idr_cabac", 1, sync=True)
    both = bench.add_job("p_cabac", 2, sync=True)
    for job in bench.jobs:
        job.rws = True
        prepare(job)
    drop_partner(both, 2)
    if [eligible for _, eligible in pairs_of(low)] != [False, True, False]:
        raise SystemExit("idr_cabac pairs changed")
    if [eligible for _, eligible in pairs_of(both)] != [False, True]:
        raise SystemExit("p_cabac pair (2,3) is not eligible")
    rws_setup(bench, 0)
    bench.write(D["R_RWS_THRESH"], ALL)
    bench.read(D["R_RWS_THRESH"], THRESH_MAX)
    bench.write(D["R_RWS_THRESH"], 0)
    clear_counters(bench)
    bench.produce(low)
    bench.wait(low)
    stall_rws(bench, 1, ALL)
    clear_counters(bench)
    bench.produce(both)
    bench.wait(both)
    stall_rws(bench, 1, ALL)
    bench.write(D["R_RWS_THRESH"], THRESH_MAX)
    clear_counters(bench)
    bench.produce(high)
    bench.wait(high)
    stall_rws(bench, 0, 0)
    bench.commands.append("PERF")


def truncated(job, number, fraction):
    scenarios.truncate_slice(job.pictures[number], 0, fraction)
    job.outcomes[number] = {"result": D["RESULT_CONCEALED"], "flags": 0,
                            "flags_mask": ALL & ~errf("OVERRUN", "ENTROPY"),
                            "anyof": errf("OVERRUN", "ENTROPY")}


def trunc_mid_mb(bench):
    # CABAC slices cut inside their data, so the arithmetic decoder runs
    # past the NAL unit within an MB: at 80x48 and QP 26 an MB takes about
    # 140 bytes, and no cut below lands on a slice end. The next pictures
    # read the concealed one on the other engine, report ERRF_REF_ERROR,
    # and the pictures from the next IDR must match ffmpeg. The L2 and
    # recompression are on.
    plans = [("idr_cabac", 1, 0.31, False), ("idr_cabac", 1, 0.77, True),
             ("p_cabac", 2, 0.5, False), ("idr_cabac", 0, 0.93, False)]
    for ctx, (case, number, fraction, sync) in enumerate(plans):
        job = bench.add_job(case, ctx, sync=sync)
        prepare(job)
        truncated(job, number, fraction)
        bench.notes.append("ctx %d: %s picture %d cut at %.2f of its slice" % (
            ctx, case, number, fraction))
    bench.place()
    bench.global_setup(l2=True)
    compressed_references(bench)
    for job in bench.jobs:
        bench.produce(job)
    for job in bench.jobs:
        bench.wait(job)
    bench.counters()


def dropped(job, number, slices):
    pic = job.pictures[number]
    pic.bitstream = b"".join(s["nal"] for i, s in enumerate(pic.slices) if i not in slices)
    job.outcomes[number] = {"result": D["RESULT_CONCEALED"], "flags": errf("MISSING_MB")}


def missing_fence(bench):
    # idr_slices has three slices per picture, and each P picture reads the
    # one before it. A picture with missing slices is concealed on one
    # engine while the next picture, on the other engine, is fenced on its
    # rows; concealment must still publish every row for that picture to
    # finish. The middle, the last, and the first and last slices go
    # missing, in asynchronous and synchronous contexts, with the L2 and
    # recompression on.
    plans = [(1, {1}, False), (1, {2}, False), (4, {0, 2}, True), (2, {1}, True)]
    for ctx, (number, slices, sync) in enumerate(plans):
        job = bench.add_job("idr_slices", ctx, sync=sync)
        prepare(job)
        dropped(job, number, slices)
        bench.notes.append("ctx %d: picture %d without slices %s" % (
            ctx, number, sorted(slices)))
    bench.place()
    bench.global_setup(l2=True)
    compressed_references(bench)
    for job in bench.jobs:
        bench.produce(job)
    for job in bench.jobs:
        bench.wait(job)
    bench.counters()
    # The second picture of a sync pair starts with the first and reads its
    # rows, so the fence stall counter must have counted a wait. Which pair
    # waited is not observed.
    bench.commands.append("RANGE %04x %08x %08x %08x" % (D["R_PERF_STALL_FENCE"], ALL, 1, ALL))


def ref_bandwidth(bench):
    # p_cabac decoded asynchronously on both REs twice, first with the L2 and
    # recompression off, then with both on. The reference bytes per pixel
    # must fall by at least a quarter; both runs have the same MBs, so the
    # byte counts are compared. Only the raw planes are compared here, the
    # compressed copies in top_rc.
    bypassed = bench.add_job("p_cabac", 0)
    cached = bench.add_job("p_cabac", 1)
    for job in bench.jobs:
        prepare(job)
    bench.place()
    bench.global_setup(bypass=True)
    clear_counters(bench)
    bench.commands.append("REFMARK")
    bench.produce(bypassed)
    bench.wait(bypassed)
    bench.commands.append("REFCHECK 0")
    bench.commands.append("SAVE %04x" % D["R_PERF_REF_BYTES_LO"])
    bench.write(D["R_CTRL"], (1 << D["CTRL_ENABLE"]) | (1 << D["CTRL_L2_EN"])
                | (1 << D["CTRL_RC_EN"]))
    clear_counters(bench)
    bench.commands.append("REFMARK")
    bench.produce(cached)
    bench.wait(cached)
    bench.commands.append("REFCHECK 1")
    bench.commands.append("RATIO %04x 3 4" % D["R_PERF_REF_BYTES_LO"])
    bench.commands.append("PERF")


def ref_axi_error(bench, resp=(2, 2)):
    # Every read of picture 1's buffer gets an error response, raw and
    # compressed, in an asynchronous and a synchronous context with the L2
    # and recompression on. Picture 2 reads picture 1 as its first
    # reference, so it must report ERRF_AXI. Picture 1 itself and every
    # picture before it must match ffmpeg.
    jobs = [bench.add_job("p_cavlc", 0), bench.add_job("p_cabac", 1, sync=True)]
    for job in jobs:
        prepare(job)
        job.outcomes[2] = {"result": D["RESULT_DECODED"], "flags": errf("AXI"),
                           "flags_mask": errf("AXI")}
        for pic in job.pictures[2:]:
            pic.check = "written"
            if pic.number > 2:
                job.outcomes[pic.number] = {"any_result": True, "flags": 0, "flags_mask": 0,
                                            "loose": True}
    bench.place()
    for job, code in zip(jobs, resp):
        pic = job.pictures[1]
        bench.commands.append("DRAMERR %010x %010x 1 0 %d" % (
            pic.base, pic.base + job.layout.size - 1, code))
    bench.global_setup(l2=True)
    compressed_references(bench)
    for job in jobs:
        bench.produce(job)
    for job in jobs:
        bench.wait(job)
    bench.counters()


def ref_axi_decerr(bench):
    # The same with DECERR in the first context and EXOKAY in the second.
    # The engine must take both as error responses, and DECERR not as the
    # cancellation of its own abort.
    ref_axi_error(bench, resp=(3, 1))


def reset_l2(bench):
    # Resets in mid-decode with the L2 and recompression on: at admission,
    # during entropy decoding, and with P pictures reading references. Lines
    # and fills of the abandoned pictures meet the full decode that follows
    # into the same buffers.
    job = bench.add_job("p_cabac", 0)
    prepare(job)
    bench.place()
    for cycles in (900, 5000, 45000):
        bench.global_setup(l2=True)
        compressed_references(bench)
        bench.produce_unchecked(job, len(job.pictures))
        bench.commands.append("IDLE %d" % cycles)
        bench.reset(20, 0)
    bench.global_setup(l2=True)
    compressed_references(bench)
    bench.produce(job)
    bench.wait(job)


def garbage_ref(bench):
    # Once picture 1 has been written with its compressed copy, its
    # compressed sections and size headers are overwritten with random
    # bytes. Picture 2 reads picture 1 as its first reference, so it must
    # report ERRF_DECOMP, and every read must stay in the buffers. A second
    # context damages the size headers only, with intact slots.
    jobs = [bench.add_job("p_cabac", 0), bench.add_job("p_cavlc", 1)]
    for job in jobs:
        prepare(job)
        job.outcomes[2] = {"any_result": True, "flags": errf("DECOMP"),
                           "flags_mask": errf("DECOMP")}
        for pic in job.pictures[2:]:
            pic.check = "written"
            if pic.number > 2:
                job.outcomes[pic.number] = {"any_result": True, "flags": 0, "flags_mask": 0,
                                            "loose": True}
    bench.place()
    bench.global_setup(l2=True)
    compressed_references(bench)
    for job in jobs:
        bench.produce(job, 2)
    for job in jobs:
        bench.wait(job)
    for number, job in enumerate(jobs):
        layout = job.layout
        base = job.pictures[1].base
        first = "comp_luma" if number == 0 else "hdr_luma"
        start = base + layout.offset[first]
        end = base + layout.offset["motion"]
        bench.commands.append("MEMRAND %010x %x %d" % (start, end - start, 17 + number))
    for job in jobs:
        bench.produce(job)
    for job in jobs:
        bench.wait(job)
    bench.counters()


SCENARIOS = {
    "garbage_ref": garbage_ref,
    "reset_l2": reset_l2,
    "ref_axi_error": ref_axi_error,
    "ref_axi_decerr": ref_axi_decerr,
    "ref_bandwidth": ref_bandwidth,
    "rws_dependent": rws_dependent,
    "rws_thresh": rws_thresh,
    "trunc_mid_mb": trunc_mid_mb,
    "missing_fence": missing_fence,
}


def main():
    return scenarios.scenario_main(__doc__, SCENARIOS)


if __name__ == "__main__":
    sys.exit(main())
