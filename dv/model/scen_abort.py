#!/usr/bin/env python3
# ============================================================================
# scen_abort.py : record loss, abort fill and watchdog scenarios
# ============================================================================
"""Top-level scenarios in which records are lost on the ring or a picture is
aborted by its watchdog, followed by intact pictures that must decode.
Expected status entries come from the transaction-level model and pictures
from ffmpeg.

python3 dv/model/scen_abort.py --scenario NAME --out DIR [--edge]
"""

import copy
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import host        # noqa: E402
import scenarios   # noqa: E402

D = host.D
ALL = scenarios.ALL
errf = scenarios.errf
prepare = scenarios.prepare

SLVERR = 2


# ----------------------------------------------------------------------------
# Jobs of the abort stream cases
# ----------------------------------------------------------------------------
def read_abort_manifest():
    import gen_streams
    cases = {}
    with open(os.path.join(gen_streams.CASES_DIR, "ABORT_MANIFEST")) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            name, width, height, frames = line.split()[:4]
            cases[name] = {"width": int(width), "height": int(height), "frames": int(frames)}
    return cases


def add_job(bench, case, ctx):
    """Bench.add_job for a case of the abort manifest."""
    import gen_streams
    info = read_abort_manifest()[case]
    with open(os.path.join(gen_streams.CASES_DIR, case + ".264"), "rb") as handle:
        data = handle.read()
    frames = host.reference_frames(case, info["width"], info["height"])
    job = host.Job(case, frames, info["width"], info["height"], ctx=ctx)
    host.plan(job, data, bench.memory)
    if len(job.pictures) != len(frames):
        raise SystemExit("%s: %d pictures but %d reference frames" % (
            case, len(job.pictures), len(frames)))
    bench.jobs.append(job)
    bench.produced[ctx] = 0
    bench.collected[ctx] = 0
    prepare(job)
    return job


def ring_errors(bench, write, percent, count, span=None):
    """Error responses on the record rings, reads or writes."""
    for base in bench.ring_bases:
        high = base + (span or bench.ring_bytes) - 1
        bench.commands.append("DRAMERRN %010x %010x %d %d %d %d %d" % (
            base, high, 0 if write else 1, 1 if write else 0, SLVERR, percent, count))


# ----------------------------------------------------------------------------
# Scenarios
# ----------------------------------------------------------------------------
WR_LOST_LATENCY = 20
OLDER_BYTES_SEED = 5


def lose_picture_record(bench, job, older, wd_limit=1000):
    """The write burst of ED 0 at ring offset 0, which carries the first
    picture record, answers SLVERR and its data is dropped, so the ring keeps
    the older bytes that older(base) writes there. The picture must
    be concealed by DC prediction, mid-gray, and the intact pictures after it
    must then decode exactly on the same engines."""
    # A short memory latency keeps the RE of the damaged picture inside its
    # budget, so that it ends by the record checks and not by its watchdog.
    bench.commands.append("DRAM latency %d" % WR_LOST_LATENCY)
    bench.commands.append("DRAM wlatency %d" % WR_LOST_LATENCY)
    bench.place()
    bench.global_setup(wd_limit=wd_limit)
    base = bench.ring_bases[0]
    bench.commands += older(base)
    bench.commands.append("DRAMERRN %010x %010x 0 1 %d 100 1" % (base, base + 255, SLVERR))
    job.outcomes[0] = {"result": D["RESULT_CONCEALED"],
                       "flags": errf("AXI", "RECORD", "MISSING_MB"), "all_concealed": True}
    job.pictures[0].check = "gray"
    bench.produce(job, 1)
    bench.wait(job)
    bench.commands.append("DRAMCLR")
    bench.produce(job)
    bench.wait(job)
    bench.counters()


def rec_wr_lost(bench):
    job = bench.add_job("i_cabac", 0)
    prepare(job)
    lose_picture_record(bench, job, lambda base: [
        "MEMRAND %010x %x %d" % (base, 256, OLDER_BYTES_SEED)])
    bench.notes.append("record write of ED 0 at ring offset 0 lost")


# ----------------------------------------------------------------------------
# Older record words at the place of a lost picture record
# ----------------------------------------------------------------------------
def record_word(kind, length, **fields):
    word = host.put_field(0, D["REC_TYPE"], D["REC_" + kind])
    word = host.put_field(word, D["REC_LEN"], length)
    for name, value in fields.items():
        word = host.put_field(word, D[name], value)
    return word


ERR_WORD = record_word("ERR", 1, ERR_MB_ADDR=0, ERR_CODE=errf("ENTROPY"))

# Words of the lost 256-byte block from ring offset 0. Words not listed stay
# zero, as the ring has not been written before.
OLDER_WORDS = {
    # error type, length 407 instead of 1, other bits as found
    "err_long": [0x4CBF_C017_0B7A_BB8C],
    # a well-formed error record from MB 0, but before any slice record
    "err_word": [ERR_WORD],
    # end of an older picture: tag 9, no MB records, ERRF_OVERRUN
    "eop_word": [record_word("EOP", 1, EOP_TAG=9, EOP_MB_COUNT=0,
                             EOP_FLAGS=errf("OVERRUN"))],
    # An I slice word of length 3 instead of 5, then error records in the
    # other 31 words of the block, so that one follows it whatever length the
    # reader takes.
    "slice_word": [record_word("SLICE", 3, SLC_FIRST_MB=0, SLC_TYPE=D["SLICE_I"])] +
                  [ERR_WORD] * 31,
}

# Stream and R_WD_LIMIT of each build. The CABAC pictures of the edge stream
# take about 2,000 ED cycles per MB, so they run at the reset limit.
OLDER_CASES = {False: ("intra_1x1", 1000), True: ("odd_48x32", D["WD_LIMIT_RESET"])}


def rec_wr_older(placement):
    # The RE has the picture's parameters only from its picture record, so
    # when the word at its place fails the checks no MB can be reconstructed
    # and every MB is concealed. No word of the block is an error record
    # that follows a slice record, so none covers an MB and ERRF_MISSING_MB
    # is set. Flags that no error of the picture raises, among them the
    # ERRF_ENTROPY and ERRF_OVERRUN of the older words, must stay clear.
    def scenario(bench):
        case, wd_limit = OLDER_CASES[bench.edge]
        job = bench.add_job(case, 0)

        # The P pictures of the edge stream reference its IDR, so the IDR is
        # queued again, intact, after its damaged copy.
        if not job.pictures[1].slices[0]["idr"]:
            job.pictures.insert(1, copy.copy(job.pictures[0]))
            for number, pic in enumerate(job.pictures):
                pic.number = number
        prepare(job)

        words = OLDER_WORDS[placement]
        lose_picture_record(bench, job, lambda base: [
            "MEMWORD %010x %016x" % (base + 8 * index, word)
            for index, word in enumerate(words)], wd_limit)
        bench.notes.append("record write of ED 0 at ring offset 0 lost, older words %s" %
                           " ".join("%016x" % word for word in words))
    return scenario


def wd_zero_small(bench):
    # A zero limit aborts the first 1x2 picture at once. The second loses its
    # picture record to a read error under a limit of 1,000 cycles per MB, and
    # may end by the record rule or by its watchdog. Each must report within
    # the stall bound, and the intact pictures after them must decode.
    job = add_job(bench, "abort_1x2_cabac", 0)
    bench.place()
    bench.global_setup(wd_limit=0)
    watchdog = errf("WD_ED", "WD_RE")
    job.outcomes[0] = {"result": D["RESULT_TIMEOUT"], "flags": errf("WD_RE"),
                       "flags_mask": ALL & ~(errf("WD_ED", "MISSING_MB")),
                       "all_concealed": True}
    job.pictures[0].check = "gray"
    bench.produce(job, 1)
    bench.wait(job)

    bench.write(D["R_WD_LIMIT"], 1000)
    ring_errors(bench, write=False, percent=100, count=1)
    open_flags = errf("RECORD", "MISSING_MB") | watchdog
    job.outcomes[1] = {"result": D["RESULT_CONCEALED"], "flags": errf("AXI"),
                       "flags_mask": ALL & ~open_flags, "any_result": True, "loose": True}
    job.pictures[1].check = "written"
    bench.produce(job, 1)
    bench.wait(job)
    bench.commands.append("DRAMCLR")

    bench.write(D["R_WD_LIMIT"], D["WD_LIMIT_RESET"])
    bench.produce(job)
    bench.wait(job)
    bench.counters()
    bench.notes.append("limit 0, then a lost picture record under limit 1000")


CQM_GROUP = 4
CQM_PERCENT = 40


def rec_rd_cqm(bench):
    # Groups of four I pictures, each with scaling lists of its own, in two
    # contexts one after the other. The record reads of the first three of a
    # group answer SLVERR at random, and the fourth is intact and must match
    # ffmpeg.
    jobs = [add_job(bench, "abort_cqm_2x1", 0), add_job(bench, "abort_cqm_2x1_b", 1)]
    bench.place()
    bench.global_setup()
    damage = errf("AXI", "RECORD", "MISSING_MB")
    for job in jobs:
        for start in range(0, len(job.pictures), CQM_GROUP):
            ring_errors(bench, write=False, percent=CQM_PERCENT, count=0)
            for pic in job.pictures[start:start + CQM_GROUP - 1]:
                job.outcomes[pic.number] = {"result": D["RESULT_CONCEALED"], "flags": 0,
                                            "flags_mask": ALL & ~damage, "any_result": True,
                                            "loose": True}
                pic.check = "written"
            bench.produce(job, CQM_GROUP - 1)
            bench.wait(job)
            bench.commands.append("DRAMCLR")
            bench.produce(job, 1)
            bench.wait(job)
    bench.counters()
    bench.notes.append("record reads fail at %d%% on three pictures of every %d" % (
        CQM_PERCENT, CQM_GROUP))


def abort_ids(bench):
    # A zero limit on a 2x2 I picture with the compressed copy on: the abort
    # fill writes every section of the buffer, each under its own requester
    job = bench.add_job("ref3_small", 0)
    job.pictures = job.pictures[:1]
    prepare(job)
    bench.place()
    bench.global_setup(wd_limit=0)
    job.outcomes[0] = {"result": D["RESULT_TIMEOUT"], "flags": errf("WD_RE"),
                       "flags_mask": ALL & ~(errf("WD_ED", "MISSING_MB")),
                       "all_concealed": True}
    job.pictures[0].check = "gray"
    bench.produce(job)
    bench.wait(job)
    bench.counters()


FENCED_RING_BYTES = 4096


def abort_fenced(bench, limit=16, latency=200):
    # An intact IDR, then P pictures that each reference the two before. At
    # 16 cycles per MB the RE of the first P picture runs out in mid-picture
    # while the other RE decodes the next, fenced on it, so the abort fill
    # runs while that RE reads the rows that progress has released.
    job = add_job(bench, "abort_skip_14x12", 0)
    bench.commands.append("DRAM latency %d" % latency)
    bench.commands.append("DRAM wlatency %d" % latency)
    bench.place()
    bench.global_setup(wd_limit=D["WD_LIMIT_RESET"], ring_bytes=FENCED_RING_BYTES)
    bench.produce(job, 1)
    bench.wait(job)
    bench.write(D["R_WD_LIMIT"], limit)
    open_flags = errf("WD_ED", "WD_RE", "MISSING_MB", "REF_ERROR")
    for pic in job.pictures[1:]:
        job.outcomes[pic.number] = {"result": D["RESULT_TIMEOUT"], "flags": 0,
                                    "flags_mask": ALL & ~open_flags, "any_result": True,
                                    "anyof": errf("WD_ED", "WD_RE", "REF_ERROR"),
                                    "loose": True}
        pic.check = "written"
    bench.produce(job)
    bench.wait(job)
    bench.counters()
    bench.notes.append("limit %d, latency %d, rings of %d bytes" % (limit, latency,
                                                                   FENCED_RING_BYTES))


SCENARIOS = {
    "rec_wr_lost": rec_wr_lost,
    "rec_wr_err_long": rec_wr_older("err_long"),
    "rec_wr_err_word": rec_wr_older("err_word"),
    "rec_wr_eop_word": rec_wr_older("eop_word"),
    "rec_wr_slice_word": rec_wr_older("slice_word"),
    "wd_zero_small": wd_zero_small,
    "rec_rd_cqm": rec_rd_cqm,
    "abort_ids": abort_ids,
    "abort_fenced": abort_fenced,
}


def main():
    return scenarios.scenario_main(__doc__, SCENARIOS)


if __name__ == "__main__":
    sys.exit(main())
