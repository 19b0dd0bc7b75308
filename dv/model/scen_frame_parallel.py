#!/usr/bin/env python3
# ============================================================================
# scen_frame_parallel.py : frame-parallel scheduling scenarios
# ============================================================================
"""Scenarios on the scheduling cases of the design review: record rings shared
by both REs, RE aborts, reused output buffers and slots, decode tag reuse and
synchronous pairs. Expected status entries come from the transaction-level
model and expected pictures from ffmpeg.

python3 dv/model/scen_frame_parallel.py --scenario NAME --out DIR [--edge]
"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import host        # noqa: E402
import scenarios   # noqa: E402

D = host.D
ALL = scenarios.ALL
errf = scenarios.errf
prepare = scenarios.prepare


def start(bench, ring_bytes=host.RING_BYTES, wd_limit=None):
    bench.place()
    bench.global_setup(wd_limit=wd_limit, ring_bytes=ring_bytes)


def finish_all(bench):
    for job in bench.jobs:
        bench.produce(job)
    for job in bench.jobs:
        bench.wait(job)
    bench.counters()


# ----------------------------------------------------------------------------
# Slot and buffer assignment
# ----------------------------------------------------------------------------
def reassign_slots(job, memory, new_base):
    """Give each picture the lowest slot that no entry of its own DPB holds,
    so a slot freed by the sliding window is written by the very next
    picture while the picture before it may still read it. With new_base
    every picture gets a buffer of its own (the slot moves to a new base),
    otherwise a slot keeps its buffer."""
    slot_of = {}
    base_of_slot = {}
    for pic in job.pictures:
        held = set(slot_of[entry["slot"]] for entry in pic.dpb)
        free = [s for s in range(D["NUM_SLOTS"]) if s not in held]
        old = pic.slot
        pic.slot = free[0]
        slot_of[old] = pic.slot
        if new_base or pic.slot not in base_of_slot:
            base_of_slot[pic.slot] = memory.alloc(job.layout.size, D["BUF_BASE_ALIGN"])
        pic.base = base_of_slot[pic.slot]
        for entry in pic.dpb:
            entry["slot"] = slot_of[entry["slot"]]


def skip_overwritten(job):
    """Compare only the last picture written into each buffer."""
    last = {}
    for pic in job.pictures:
        last[pic.base] = pic.number
    for pic in job.pictures:
        if last[pic.base] != pic.number:
            pic.check = "skip"


def same_slot(job, memory):
    """Every picture of an all-IDR job writes one slot and buffer."""
    base = memory.alloc(job.layout.size, D["BUF_BASE_ALIGN"])
    for pic in job.pictures:
        if pic.dpb:
            raise SystemExit("%s picture %d has references" % (job.case, pic.number))
        pic.slot = 0
        pic.base = base


# ----------------------------------------------------------------------------
# Scenarios
# ----------------------------------------------------------------------------
def ring_order(bench):
    # The 7,680x32 I picture holds far more records than its 4,096-byte ring,
    # so its ED is free only once its RE is within one ring of the end, which
    # leaves about 50 MBs still to read. The 32x32 pictures are queued once
    # 896 MBs have been written back, and one of them placed on that ED starts
    # on the other RE while the first RE is still reading. A status ring of
    # two entries keeps at most two 32x32 pictures in flight, so that picture
    # does not queue behind many others.
    large = bench.add_job("max_width", 0)
    small = bench.add_job("ref3_small", 1)
    large.pictures = large.pictures[:1]
    small.stat_entries = 2
    for job in bench.jobs:
        prepare(job)
    start(bench, ring_bytes=D["RING_MIN_BYTES"])
    bench.produce(large)
    bench.poll(D["R_PERF_MBS"], 0x380, 0x380, cycles=3000000)
    bench.produce(small)
    bench.wait(small)
    bench.wait(large)
    bench.counters()


def abort_drain(bench):
    # qp18_cavlc P pictures hold several times the 4,096-byte ring in records.
    # At a read latency of 2,000 cycles the RE counts about 2,100 cycles per
    # MB against the ED's 720, so a limit of 1,200 expires the RE part way
    # while the ED, stalled on the full ring, still has records to write. The
    # ED must then finish within its own budget, without ERRF_WD_ED.
    big = bench.add_job("qp18_cavlc", 0)
    after = bench.add_job("p_cavlc", 1)
    intra = bench.add_job("i_cavlc", 2)
    for job in bench.jobs:
        prepare(job)
    start(bench, ring_bytes=D["RING_MIN_BYTES"])
    bench.produce(big, 2)
    bench.wait(big)

    bench.commands.append("DRAM latency 2000")
    bench.write(D["R_WD_LIMIT"], 1200)
    big.outcomes[2] = {"result": D["RESULT_TIMEOUT"], "flags": 0,
                       "flags_mask": ALL & ~errf("WD_RE", "MISSING_MB"),
                       "anyof": errf("WD_RE")}
    big.pictures[2].check = "written"
    bench.produce(big)
    bench.wait(big)

    bench.commands.append("DRAM latency 200")
    bench.write(D["R_WD_LIMIT"], D["WD_LIMIT_RESET"])
    for job in (after, intra):
        bench.produce(job)
    for job in (after, intra):
        bench.wait(job)
    bench.counters()


def same_output_pair(bench):
    # all-IDR streams: each picture frees the buffer of the one before it
    for ctx, case in enumerate(("i_cabac", "i_cavlc", "qp18")):
        job = bench.add_job(case, ctx)
        prepare(job)
        same_slot(job, bench.memory)
        skip_overwritten(job)
    start(bench)
    finish_all(bench)


def buffer_reuse(bench):
    # the sliding window frees a reference that the previous picture still
    # reads, and the next picture writes its buffer in place
    for ctx, case in enumerate(("ref3_small", "ref1_small", "p_cabac")):
        job = bench.add_job(case, ctx)
        prepare(job)
        reassign_slots(job, bench.memory, new_base=False)
        skip_overwritten(job)
    prepare(bench.add_job("i_cabac", 3))
    same_slot(bench.jobs[-1], bench.memory)
    skip_overwritten(bench.jobs[-1])
    start(bench)
    finish_all(bench)


def slot_reuse(bench):
    # as buffer_reuse, but every picture gets a fresh buffer, so the slot a
    # queued picture reads is moved to a new base by the next admission
    for ctx, case in enumerate(("ref3_small", "ref1_small", "p_cabac", "p_cavlc")):
        job = bench.add_job(case, ctx)
        prepare(job)
        reassign_slots(job, bench.memory, new_base=True)

    # idr_cabac: picture 1 is cut short and concealed, picture 2 reads it and
    # must report ERRF_REF_ERROR, and picture 4, after the IDR, is given
    # picture 1's slot while picture 2 may still be decoding
    job = bench.add_job("idr_cabac", 4)
    prepare(job)
    scenarios.truncate_slice(job.pictures[1], 0, 0.5)
    job.outcomes[1] = {"result": D["RESULT_CONCEALED"], "flags": 0,
                       "flags_mask": ALL & ~errf("OVERRUN", "ENTROPY"),
                       "anyof": errf("OVERRUN", "ENTROPY")}
    reassign_slots(job, bench.memory, new_base=True)
    if job.pictures[4].slot != job.pictures[1].slot:
        raise SystemExit("idr_cabac picture 4 does not take picture 1's slot")
    start(bench)
    finish_all(bench)


def async_tags(bench):
    # 20 pictures with three references each, beside a second context, keep
    # more than 16 decode tags cycling while references stay live
    prepare(bench.add_job("ref3_small", 0))
    prepare(bench.add_job("p_cavlc", 1))
    job = bench.add_job("ref3_small", 2)
    prepare(job)
    reassign_slots(job, bench.memory, new_base=True)
    start(bench)
    finish_all(bench)


def sync_pairs(bench):
    # ctx 0: five pictures in pairs, the last one alone
    # ctx 1: three IDRs, the second rejected, so the first goes alone
    # ctx 2: IPPP on two alternating buffers, so every pair is held apart
    # ctx 3: an async context between them in the global order
    pairs = bench.add_job("p_cabac", 0, sync=True)
    rejected = bench.add_job("i_cavlc", 1, sync=True)
    alternate = bench.add_job("ref1_small", 2, sync=True)
    mixed = bench.add_job("ref3_small", 3)
    for job in bench.jobs:
        prepare(job)
    scenarios.set_word(rejected.pictures[1], D["D_MAGIC"], 0x1234_5678)
    reassign_slots(alternate, bench.memory, new_base=False)
    skip_overwritten(alternate)
    if len(set(p.base for p in alternate.pictures)) != 2:
        raise SystemExit("ref1_small does not alternate between two buffers")
    start(bench)
    finish_all(bench)


def held_writer_fence(bench):
    # One reference: each picture writes in place the slot that the picture
    # before it still reads, so the later picture is held on the other RE
    # while the earlier one runs, and the earlier one must not be fenced on it.
    for ctx, case in enumerate(("ref1_small", "p_cavlc")):
        job = bench.add_job(case, ctx)
        prepare(job)
        reassign_slots(job, bench.memory, new_base=False)
        skip_overwritten(job)
    start(bench)
    finish_all(bench)


def hold_progress(bench):
    # The IDR of the second group writes the slot of the last P picture of
    # the first, so it is held while that picture runs on the other RE, and
    # the P picture after it is fenced on it. The previous picture of the
    # held RE has left full progress behind, which must not release the
    # fence.
    for ctx in range(2):
        job = bench.add_job("idr_cabac", ctx)
        prepare(job)
        last, idr = job.pictures[2], job.pictures[3]
        old = idr.slot
        idr.slot = last.slot
        idr.base = last.base
        for pic in job.pictures[4:]:
            for entry in pic.dpb:
                if entry["slot"] == old:
                    entry["slot"] = idr.slot
        skip_overwritten(job)
    start(bench)
    finish_all(bench)


def abort_ref(bench):
    # All-P_Skip pictures at 80 cycles per MB: the RE alone runs out. The
    # second aborted picture is admitted while the first is still running,
    # reads it through its fence only once the fill is done, and reports
    # ERRF_REF_ERROR besides its own timeout.
    job = bench.add_job("qp51", 0)
    prepare(job)
    start(bench)
    bench.produce(job, 1)
    bench.wait(job)
    bench.write(D["R_WD_LIMIT"], 80)
    for pic in job.pictures[1:]:
        job.outcomes[pic.number] = {"result": D["RESULT_TIMEOUT"], "flags": errf("WD_RE"),
                                    "flags_mask": ALL & ~errf("MISSING_MB")}
        pic.check = "written"
    bench.produce(job)
    bench.wait(job)
    bench.counters()


SCENARIOS = {
    "ring_order": ring_order,
    "abort_drain": abort_drain,
    "same_output_pair": same_output_pair,
    "buffer_reuse": buffer_reuse,
    "slot_reuse": slot_reuse,
    "async_tags": async_tags,
    "sync_pairs": sync_pairs,
    "held_writer_fence": held_writer_fence,
    "hold_progress": hold_progress,
    "abort_ref": abort_ref,
}


def main():
    return scenarios.scenario_main(__doc__, SCENARIOS)


if __name__ == "__main__":
    sys.exit(main())
