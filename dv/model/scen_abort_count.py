#!/usr/bin/env python3
# ============================================================================
# scen_abort_count.py : status counts of pictures aborted during write-back
# ============================================================================
"""Top-level scenarios in which an intact picture is aborted by its RE
watchdog after its last MB record was taken and before its write-back ended.
Expected status entries come from the transaction-level model.

python3 dv/model/scen_abort_count.py --scenario NAME --out DIR [--edge]
"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import host        # noqa: E402
import scenarios   # noqa: E402

D = host.D
errf = scenarios.errf
prepare = scenarios.prepare

RELEASE_MARGIN = 20000


# ----------------------------------------------------------------------------
# One picture aborted while its write responses are held
# ----------------------------------------------------------------------------
def held_abort(bench, case, limit, row):
    # The memory holds the responses of every RE pixel write that progress
    # releases at luma tile row `row` or later, and answers the others at its
    # usual latency. The ED and its record writes are not held, so the RE
    # takes every MB record and then waits, counting, for the held responses
    # until its budget of limit times the MBs runs out. The release comes
    # after four budgets and a margin: the ED ends within its own budget and
    # the RE counts every cycle after that, so the abort is well before it.
    # The testbench checks at the ports that every RE write came before the
    # earliest abort, that the motion record of the last MB was written and
    # that progress stayed below the full picture until the release. The fill
    # follows the release, so the testbench knows
    # the MBs that it wrote, and how many depends on what the write-back had
    # issued at the abort. The model leaves the split of the counts open, and
    # the testbench requires them to match the filled MBs.
    job = bench.add_job(case, 0)
    job.pictures = job.pictures[:1]
    prepare(job)
    bench.place()
    bench.global_setup(wd_limit=limit)
    pic = job.pictures[0]
    budget = limit * pic.mbs
    bench.commands.append("BHOLD %d %d 1" % (row, 4 * budget + RELEASE_MARGIN))
    bench.commands.append("FILL 0")
    job.outcomes[0] = {"result": D["RESULT_TIMEOUT"], "flags": errf("WD_RE"), "loose": True}
    pic.check = "written"
    bench.produce(job)
    bench.wait(job)
    bench.counters()
    bench.notes.append("limit %d, budget %d, responses from luma tile row %d held" % (
        limit, budget, row))


def count_one_wide(bench):
    # The IDR picture of one_mb_wide, 1x4 MBs of CABAC in one slice. Its ED
    # needs about 2,000 cycles per MB, hence the higher limit.
    held_abort(bench, "one_mb_wide", 4096, 7)


def count_wide(bench):
    # The IDR picture of i_cavlc, 5x3 MBs of CAVLC in one slice
    held_abort(bench, "i_cavlc", 1000, 7)


SCENARIOS = {
    "count_one_wide": count_one_wide,
    "count_wide": count_wide,
}


def main():
    return scenarios.scenario_main(__doc__, SCENARIOS)


if __name__ == "__main__":
    sys.exit(main())
