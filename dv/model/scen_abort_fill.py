#!/usr/bin/env python3
# ============================================================================
# scen_abort_fill.py : RE aborts that leave tile rows written in part
# ============================================================================
"""Top-level scenarios in which the RE watchdog stops an intact picture in
mid-picture, so that the abort fill must complete tile rows that the
write-back had written in part. Expected status entries come from the
transaction-level model.

python3 dv/model/scen_abort_fill.py --scenario NAME --out DIR [--edge]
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

# FILL requirement bits of the testbench
NEED_PART_ROW = 1
NEED_HELD = 2

RELEASE_MARGIN = 20000


# ----------------------------------------------------------------------------
# One intact picture aborted by its RE
# ----------------------------------------------------------------------------
def aborted_picture(bench, case, limit, memory, hold=None, need=NEED_PART_ROW):
    # Only the RE may run out: its ED must end within its own budget, so
    # every MB that the fill does not write is decoded from its records, and
    # the testbench requires the concealed MBs and error map rows to be
    # exactly those of the MBs whose tiles the fill wrote. ERRF_MISSING_MB
    # is left open.
    job = bench.add_job(case, 0)
    job.pictures = job.pictures[:1]
    prepare(job)
    for name, value in memory:
        bench.commands.append("DRAM %s %d" % (name, value))
    bench.place()
    bench.global_setup(wd_limit=limit)
    pic = job.pictures[0]
    budget = limit * pic.mbs
    if hold is not None:
        bench.commands.append("BHOLD %d %d 0" % (hold, 4 * budget + RELEASE_MARGIN))
    bench.commands.append("FILL %d" % need)
    job.outcomes[0] = {"result": D["RESULT_TIMEOUT"], "flags": errf("WD_RE"),
                       "flags_mask": ALL & ~errf("MISSING_MB"), "loose": True}
    pic.check = "written"
    bench.produce(job)
    bench.wait(job)
    bench.counters()
    bench.notes.append("limit %d, budget %d, memory %s%s" % (
        limit, budget, " ".join("%s %d" % item for item in memory),
        "" if hold is None else ", responses from luma tile row %d held" % hold))


# The record reads of the RE wait 1,500 cycles, so it counts about 620
# cycles per MB of slices_cavlc, while its ED needs about 240 and is slowed
# far less. At 400 cycles per MB the RE runs out in MB row 1 with four of the
# seven tiles of luma tile rows 7 to 10 written. Its last write before the
# fill comes more than 1,000 cycles before its earliest abort, so the
# testbench finds the fill start.
PART_ROW_LIMIT = 400
PART_ROW_MEMORY = [("latency", 1500), ("wlatency", 20)]

# The responses of every RE pixel write are held, so the write-back stops in
# MB row 1 with its bursts in flight unanswered, the first four MBs of row 0
# written in full, and the RE runs out while it waits for them.
HELD_LIMIT = 400
HELD_ROW = 0


def part_row(bench):
    # The IDR picture of slices_cavlc, 7x5 MBs of CAVLC in three slices
    aborted_picture(bench, "slices_cavlc", PART_ROW_LIMIT, PART_ROW_MEMORY)


def held(bench):
    aborted_picture(bench, "slices_cavlc", HELD_LIMIT, [], hold=HELD_ROW,
                    need=NEED_PART_ROW | NEED_HELD)


SCENARIOS = {
    "part_row": part_row,
    "held": held,
}


def main():
    return scenarios.scenario_main(__doc__, SCENARIOS)


if __name__ == "__main__":
    sys.exit(main())
